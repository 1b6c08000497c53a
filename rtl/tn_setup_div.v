// Setup slow-path divider: the quotient of one steep gradient, four bits per clock
//
// We run radix-2 SRT steps on a carry-save remainder, four of them chained per clock,
// each choosing its digit from -1, 0 and +1 by a four-bit estimate of the top of the
// remainder. The caller normalizes the divisor and places the numerator so that the
// remainder starts below it. The digits are converted on the fly into the quotient and
// the quotient less one, and the sign of the last remainder picks between the two.

module tn_setup_div (
    input wire clk,
    input wire rst_n,

    input wire        dq_start,
    input wire [51:0] dq_start_rem,
    input wire [ 4:0] dq_start_count,
    input wire [49:0] dq_divisor,

    output wire        dq_done,
    output wire [48:0] dq_quot
);

  localparam integer REM_W = 52;
  localparam integer QUOT_W = 49;
  localparam integer STEPS = 4;
  localparam integer SIGN_LOW = 26;

  localparam [1:0] ST_RUN = 2'd0;
  localparam [1:0] ST_LOW = 2'd1;
  localparam [1:0] ST_HIGH = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg [       1:0] dq_state_q;
  reg [       4:0] dq_count_q;
  reg [ REM_W-1:0] dq_sum_q;
  reg [ REM_W-1:0] dq_carry_q;
  reg [QUOT_W-1:0] dq_quot_q;
  reg [QUOT_W-1:0] dq_quot_m1_q;
  reg              dq_low_cy_q;

  assign dq_done = (dq_state_q == ST_DONE);
  assign dq_quot = dq_quot_q;

  //--------------------------------------------------------------------------
  // Four SRT steps
  //--------------------------------------------------------------------------

  wire    [REM_W-1:0] divisor_pos = {2'b00, dq_divisor};
  wire    [REM_W-1:0] divisor_neg = ~divisor_pos;

  reg     [REM_W-1:0] step_sum                          [0:STEPS];
  reg     [REM_W-1:0] step_carry                        [0:STEPS];
  reg     [STEPS-1:0] digit_pos;
  reg     [STEPS-1:0] digit_neg;
  reg     [      3:0] estimate;
  reg     [REM_W-1:0] twice_sum;
  reg     [REM_W-1:0] twice_carry;
  reg     [REM_W-1:0] addend;
  // its top bit would carry out of the remainder
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [REM_W-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             step;

  // The estimate is 2w to one fraction bit of the divisor's scale, from the top four bits
  // of sum and carry. Each half drops less than one half, so the estimate is low by less
  // than one, and +1 for 0 and up, 0 for -1/2 and -1 below keep |w| within the divisor.
  always @(*) begin
    step_sum[0]   = dq_sum_q;
    step_carry[0] = dq_carry_q;
    for (step = 0; step < STEPS; step = step + 1) begin
      estimate = step_sum[step][REM_W-1:REM_W-4] + step_carry[step][REM_W-1:REM_W-4];
      digit_pos[STEPS-1-step] = !estimate[3];
      digit_neg[STEPS-1-step] = estimate[3] && (estimate != 4'b1111);
      twice_sum = {step_sum[step][REM_W-2:0], 1'b0};
      twice_carry = {step_carry[step][REM_W-2:0], 1'b0};
      addend = digit_pos[STEPS-1-step] ? divisor_neg :
               digit_neg[STEPS-1-step] ? divisor_pos : {REM_W{1'b0}};
      majority = (twice_sum & twice_carry) | (twice_sum & addend) | (twice_carry & addend);
      step_sum[step+1] = twice_sum ^ twice_carry ^ addend;
      step_carry[step+1] = {majority[REM_W-2:0], digit_pos[STEPS-1-step]};
    end
  end

  // on-the-fly conversion of the clock's four digits
  wire [3:0] group = digit_pos - digit_neg;
  wire [3:0] group_m1 = group - 4'd1;
  wire group_nonneg = (digit_pos >= digit_neg);
  wire group_pos = (digit_pos > digit_neg);

  //--------------------------------------------------------------------------
  // Sign of the last remainder, in two halves
  //--------------------------------------------------------------------------

  wire [SIGN_LOW:0] sign_low = {1'b0, dq_sum_q[SIGN_LOW-1:0]} + {1'b0, dq_carry_q[SIGN_LOW-1:0]};
  wire [REM_W-SIGN_LOW-1:0] sign_high = dq_sum_q[REM_W-1:SIGN_LOW] +
      dq_carry_q[REM_W-1:SIGN_LOW] + {{(REM_W - SIGN_LOW - 1) {1'b0}}, dq_low_cy_q};
  wire rem_neg = sign_high[REM_W-SIGN_LOW-1];

  //--------------------------------------------------------------------------
  // Control
  //--------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_state_q <= ST_DONE;
      dq_count_q <= 5'd0;
    end else if (dq_start) begin
      dq_state_q <= ST_RUN;
      dq_count_q <= dq_start_count;
    end else begin
      case (dq_state_q)
        ST_RUN: begin
          dq_count_q <= dq_count_q - 5'd1;
          if (dq_count_q == 5'd0) begin
            dq_state_q <= ST_LOW;
          end
        end
        ST_LOW:  dq_state_q <= ST_HIGH;
        ST_HIGH: dq_state_q <= ST_DONE;
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (dq_start) begin
      dq_sum_q     <= dq_start_rem;
      dq_carry_q   <= {REM_W{1'b0}};
      dq_quot_q    <= {QUOT_W{1'b0}};
      dq_quot_m1_q <= {QUOT_W{1'b1}};
    end else begin
      case (dq_state_q)
        ST_RUN: begin
          dq_sum_q <= step_sum[STEPS];
          dq_carry_q <= step_carry[STEPS];
          dq_quot_q <= {group_nonneg ? dq_quot_q[QUOT_W-5:0] : dq_quot_m1_q[QUOT_W-5:0], group};
          dq_quot_m1_q <= {group_pos ? dq_quot_q[QUOT_W-5:0] : dq_quot_m1_q[QUOT_W-5:0], group_m1};
        end
        ST_LOW: dq_low_cy_q <= sign_low[SIGN_LOW];
        ST_HIGH: begin
          if (rem_neg) begin
            dq_quot_q <= dq_quot_m1_q;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
