// Setup slow-path divider: one exact, rounded gradient magnitude for a steep plane
//
// A steep gradient has a quotient too long for the reciprocal path, so we divide n * 2^24
// by a one bit per clock and round the quotient to nearest. Only the low 48 bits of the
// result are kept, which is all the plane needs. A result is held until the core takes
// it, and the next division can start in the same clock.

module tn_setup_div (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [46:0] start_n,
    input  wire [ 5:0] start_len,
    input  wire [43:0] start_area,
    input  wire [ 5:0] start_len_area,
    output wire        idle,

    input  wire        take,
    output wire        done,
    output reg  [47:0] quot
);

  localparam integer REM_W = 45;
  localparam integer LOW_W = 23;
  localparam integer HIGH_W = REM_W - LOW_W;
  localparam integer NUM_W = 71;
  localparam integer QUOT_W = 49;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg [       1:0] state_q;
  reg [      43:0] area_q;
  reg [ NUM_W-1:0] num_q;
  reg [       6:0] count_q;
  reg [ REM_W-2:0] rem_q;
  reg [QUOT_W-2:0] quot_q;

  assign idle = (state_q == ST_IDLE);
  assign done = (state_q == ST_DONE);

  // one restoring step: shift in the next numerator bit, subtract a when it fits
  wire [REM_W-1:0] shifted = {rem_q, num_q[NUM_W-1]};
  wire [REM_W-1:0] divisor = {1'b0, area_q};

  // The subtract is split in two halves with the upper one formed for both borrows, so the
  // step fits one clock.
  wire [LOW_W:0] diff_low = {1'b1, shifted[LOW_W-1:0]} - {1'b0, divisor[LOW_W-1:0]};
  wire [HIGH_W:0] diff_high_nb = {1'b1, shifted[REM_W-1:LOW_W]} - {1'b0, divisor[REM_W-1:LOW_W]};
  wire [HIGH_W:0] diff_high_b = {1'b1, shifted[REM_W-1:LOW_W]} + {1'b1, ~divisor[REM_W-1:LOW_W]};
  wire borrow_low = !diff_low[LOW_W];
  wire fits = borrow_low ? diff_high_b[HIGH_W] : diff_high_nb[HIGH_W];
  wire [REM_W-2:0] reduced = {
    borrow_low ? diff_high_b[HIGH_W-2:0] : diff_high_nb[HIGH_W-2:0], diff_low[LOW_W-1:0]
  };

  wire last_step = (count_q == 7'd0);
  wire [QUOT_W-1:0] quot_next = {quot_q, fits};
  wire [QUOT_W-2:0] rounded = quot_next[QUOT_W-1:1] + {{(QUOT_W - 2) {1'b0}}, quot_next[0]};
  wire load = start && (idle || (done && take));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (load) begin
      state_q <= ST_RUN;
    end else if ((state_q == ST_RUN) && last_step) begin
      state_q <= ST_DONE;
    end else if (done && take) begin
      state_q <= ST_IDLE;
    end
  end

  // The first bitlen(a) - 1 steps of n * 2^24 can never subtract, so the remainder starts
  // with those bits and the numerator with the rest, left-justified. The quotient then
  // takes bitlen(n) + 25 - bitlen(a) steps. Only steep gradients come here, where n has at
  // least six bits more than a, so the shifts never turn negative.
  wire [ 5:0] skip_shift = start_len + 6'd1 - start_len_area;
  wire [ 6:0] num_shift = 7'd46 - {1'b0, start_len} + {1'b0, start_len_area};
  // those bits are below a, so fewer than 44
  /* verilator lint_off UNUSEDSIGNAL */
  wire [46:0] rem_start = start_n >> skip_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (load) begin
      area_q  <= start_area;
      num_q   <= {start_n, 24'd0} << num_shift;
      count_q <= {1'b0, start_len} + 7'd24 - {1'b0, start_len_area};
      rem_q   <= rem_start[REM_W-2:0];
      quot_q  <= {(QUOT_W - 1) {1'b0}};
    end else if (state_q == ST_RUN) begin
      num_q   <= num_q << 1;
      count_q <= count_q - 7'd1;
      rem_q   <= fits ? reduced : shifted[REM_W-2:0];
      quot_q  <= quot_next[QUOT_W-2:0];
    end
  end

  // rounded result, (q + 1) / 2
  always @(posedge clk) begin
    if ((state_q == ST_RUN) && last_step) begin
      quot <= rounded;
    end
  end

endmodule
