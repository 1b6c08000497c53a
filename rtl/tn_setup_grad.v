// Setup gradient path: exact, rounded depth gradients and the plane's record fields
//
// Each gradient is the quotient n * 2^24 / a from a seeded reciprocal, one residual
// correction and a last residual that rounds it exactly, all on the multiplier lanes. A
// steep plane, whose quotient is too long for that, goes to one of two tn_setup_div pairs
// that take turns by window. The anchor depth is formed with the unrounded candidates and
// fixed up with adders once the last residual has decided the rounding.

module tn_setup_grad (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] pos,
    input wire       slot_tick,
    input wire       boundary,
    input wire       ph_valid2,
    input wire       ph_eof2,

    input wire [21:0] dx1_ph0,
    input wire [21:0] dy1_ph0,
    input wire [21:0] dx2_ph0,
    input wire [21:0] dy2_ph0,
    input wire [21:0] ex0_ph0,
    input wire [21:0] ey0_ph0,

    input wire [44:0] area_q,
    input wire [47:0] nx_q,
    input wire [47:0] ny_q,
    input wire [17:0] r1_raw_q,
    input wire [16:0] q1_raw_x_q,
    input wire [16:0] q1_raw_y_q,
    input wire [47:0] resid_x_q,
    input wire [47:0] resid_y_q,
    input wire [33:0] th_r1_x_q,
    input wire [33:0] th_r1_y_q,
    input wire [44:0] e0_q,
    input wire [44:0] e2_q,

    output wire [16:0] abn_mant,
    output reg  [16:0] mant_q,
    output reg  [16:0] r0_q,
    output wire [16:0] r1_ph1,
    output wire [16:0] r1_ph3,
    output reg  [16:0] nh_x_q,
    output reg  [16:0] nh_y_q,
    output reg  [16:0] q1m_x_q,
    output reg  [16:0] q1m_y_q,
    output wire [43:0] area_ph2,
    output wire [43:0] area_ph3,
    output reg  [63:0] ninit_x_q,
    output reg  [63:0] ninit_y_q,
    output reg         bias0_q,
    output reg         bias2_q,
    output reg  [47:0] gx_q,
    output reg  [47:0] gy_q,
    output reg  [47:0] r1x_q,
    output reg  [47:0] r1y_q,
    output wire [17:0] fix_x_op,
    output wire        fix_x_neg,
    output wire [17:0] fix_y_op,
    output wire        fix_y_neg,
    output reg  [44:0] e1_q,
    output wire        fix_on_x3,
    output wire        fix_on_y3,
    output wire        neg_x3,
    output wire        neg_y3,
    output wire        sd_ph0,
    output wire        sd_ph1,
    output wire        sd_ph5,
    output wire        dzero_ph5
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NPHASE = 6;
  localparam integer LAST_PHASE = NPHASE - 1;

  // Quotients up to 2^30 take the lane path, where the corrected estimate is within two
  // of the exact one. A larger exponent of the first estimate marks a steep plane.
  localparam signed [6:0] K_FAST = 7'sd13;

  reg            sd_ph    [0:LAST_PHASE];
  reg            dzero_ph [0:LAST_PHASE];
  integer        phase;

  //--------------------------------------------------------------------------
  // Magnitude unit, shared by D, Nx, Ny and both residuals
  //--------------------------------------------------------------------------

  reg     [47:0] abn_in;
  wire           abn_sign;
  wire    [46:0] abn_mag;
  wire    [ 5:0] abn_len;

  always @(*) begin
    case (pos)
      4'd6:    abn_in = {{3{area_q[44]}}, area_q};
      4'd8:    abn_in = nx_q;
      4'd4:    abn_in = ny_q;
      4'd10:   abn_in = resid_x_q;
      default: abn_in = resid_y_q;
    endcase
  end

  tn_setup_abn u_abn (
      .clk    (clk),
      .en     (slot_tick),
      .value  (abn_in),
      .sign_s1(abn_sign),
      .mag_s2 (abn_mag),
      .len_s3 (abn_len),
      .mant_s4(abn_mant)
  );

  //--------------------------------------------------------------------------
  // Slot-timed captures
  //--------------------------------------------------------------------------

  reg               bias1_q;
  wire              area_neg = area_q[44];
  wire              area_zero = (area_q == 45'd0);
  wire       [16:0] seed;

  reg        [43:0] area_ph                       [0:3];
  reg        [ 5:0] la_ph                         [0:3];
  reg               snx_ph                        [0:3];
  reg        [46:0] nmag_x_ph                     [0:2];
  reg signed [ 6:0] kx_ph                         [1:3];
  reg               nzx_ph                        [1:3];
  reg               sny_ph                        [1:3];
  reg        [46:0] nmag_y_ph                     [1:2];
  reg signed [ 6:0] ky_ph                         [1:3];
  reg               nzy_ph                        [1:3];
  reg        [16:0] r1_ph                         [1:3];
  reg        [31:0] q1x_ph                        [2:3];
  reg        [31:0] q1y_ph                        [2:3];
  reg               q1x_odd_ph                    [2:3];
  reg               q1y_odd_ph                    [2:3];
  reg        [ 5:0] nlen_x_ph                     [1:2];
  reg        [ 5:0] nlen_y_ph                     [1:2];
  reg               bias0_ph1;
  reg               bias1_ph1;
  reg               bias2_ph1;

  reg               rsign_x_q;
  reg               rsign_y_q;
  reg        [ 6:0] rshift_x_q;
  reg        [ 6:0] rshift_y_q;
  reg               rzero_x_q;
  reg               rzero_y_q;
  reg        [33:0] corr_x_q;
  reg        [33:0] corr_y_q;

  tn_setup_seed u_seed (
      .index(abn_mant[15:9]),
      .seed (seed)
  );

  // top-left rule: sign tests of the edge deltas before orientation
  function automatic top_left(input [21:0] ey, input [21:0] ex, input neg_area);
    reg ey_zero;
    reg ey_pos;
    reg ex_pos;
    reg ex_zero;
    begin
      ey_zero  = (ey == 22'd0);
      ey_pos   = !ey[21] && !ey_zero;
      ex_zero  = (ex == 22'd0);
      ex_pos   = !ex[21] && !ex_zero;
      top_left = neg_area ? (ey_pos || (ey_zero && ex[21])) : (ey[21] || (ey_zero && ex_pos));
    end
  endfunction

  // exponent of q1 relative to its 17-bit estimate
  function automatic signed [6:0] q1_exponent(input [5:0] len_n, input [5:0] len_a);
    begin
      q1_exponent = $signed({1'b0, len_n}) + 7'sd8 - $signed({1'b0, len_a});
    end
  endfunction

  wire [21:0] neg_dy2_ph0 = -dy2_ph0;
  wire [21:0] neg_dx2_ph0 = -dx2_ph0;

  always @(posedge clk) begin
    if (slot_tick) begin
      case (pos)
        4'd6: begin
          sd_ph[0]    <= area_neg;
          dzero_ph[0] <= area_zero;
          bias0_q     <= !top_left(ey0_ph0, ex0_ph0, area_neg);
          bias1_q     <= !top_left(neg_dy2_ph0, neg_dx2_ph0, area_neg);
          bias2_q     <= !top_left(dy1_ph0, dx1_ph0, area_neg);
        end
        4'd8: begin
          area_ph[0] <= abn_mag[43:0];
        end
        4'd9: begin
          la_ph[0]  <= abn_len;
          snx_ph[0] <= abn_sign;
        end
        4'd10: begin
          mant_q       <= abn_mant;
          r0_q         <= seed;
          nmag_x_ph[0] <= abn_mag;
        end
        4'd11: begin
          kx_ph[1]  <= q1_exponent(abn_len, la_ph[0]);
          nzx_ph[1] <= (abn_len == 6'd0);
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (slot_tick) begin
      case (pos)
        4'd0: nh_x_q <= abn_mant;
        4'd5: sny_ph[1] <= abn_sign;
        4'd6: nmag_y_ph[1] <= abn_mag;
        4'd7: begin
          ky_ph[1]  <= q1_exponent(abn_len, la_ph[1]);
          nzy_ph[1] <= (abn_len == 6'd0);
        end
        4'd8: nh_y_q <= abn_mant;
        4'd9: r1_ph[1] <= r1_raw_q[17] ? 17'h1FFFF : r1_raw_q[16:0];
        default: begin
        end
      endcase
    end
  end

  // numerator lengths for the divider
  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd11)) begin
      nlen_x_ph[1] <= abn_len;
    end
    if (slot_tick && (pos == 4'd7)) begin
      nlen_y_ph[1] <= abn_len;
    end
  end

  // q1 + 1, which lets q2 + 1 come out of the one adder; a shifted q1 has a zero LSB
  function automatic [31:0] q1_plus(input [16:0] raw, input signed [6:0] k);
    begin
      if (k <= 0) begin
        q1_plus = {15'd0, raw >> (-k)} + 32'd1;
      end else begin
        q1_plus = ({15'd0, raw} << k[3:0]) | 32'd1;
      end
    end
  endfunction

  function automatic q1_odd(input [16:0] raw, input signed [6:0] k);
    reg [6:0] right;
    begin
      right  = -k;
      q1_odd = (k <= 0) && (right < 7'd17) && raw[right[4:0]];
    end
  endfunction

  function automatic [16:0] q1_mant(input [16:0] raw, input signed [6:0] k);
    begin
      q1_mant = (k < 0) ? (raw >> (-k)) : raw;
    end
  endfunction

  function automatic [63:0] resid_init(input [46:0] n, input signed [6:0] k);
    reg [4:0] left;
    begin
      left       = (k < 0) ? 5'd24 : (k > 7'sd24) ? 5'd0 : 5'd24 - k[4:0];
      resid_init = {17'd0, n} << left;
    end
  endfunction

  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd3)) begin
      q1m_x_q       <= q1_mant(q1_raw_x_q, kx_ph[2]);
      q1x_ph[2]     <= q1_plus(q1_raw_x_q, kx_ph[2]);
      q1x_odd_ph[2] <= q1_odd(q1_raw_x_q, kx_ph[2]);
      ninit_x_q     <= resid_init(nmag_x_ph[2], kx_ph[2]);
    end
    if (slot_tick && (pos == 4'd4)) begin
      q1m_y_q       <= q1_mant(q1_raw_y_q, ky_ph[2]);
      q1y_ph[2]     <= q1_plus(q1_raw_y_q, ky_ph[2]);
      q1y_odd_ph[2] <= q1_odd(q1_raw_y_q, ky_ph[2]);
      ninit_y_q     <= resid_init(nmag_y_ph[2], ky_ph[2]);
    end
  end

  function automatic [3:0] k_positive(input signed [6:0] k);
    begin
      k_positive = (k < 0) ? 4'd0 : (k > 7'sd15) ? 4'd15 : k[3:0];
    end
  endfunction

  // The y residual's first pass meets the accumulator in slot 0 of the next window, so
  // r1y is taken at slot 0 rather than at the boundary that follows the x residual.
  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd0)) begin
      r1y_q <= resid_y_q << k_positive(ky_ph[3]);
    end
  end

  // correction shift: 33 + La - bitlen(r') - kpos, never negative for a live gradient
  function automatic [6:0] corr_shift(input [5:0] len_r, input signed [6:0] k, input [5:0] len_a);
    reg [4:0] kpos;
    begin
      kpos       = (k < 0) ? 5'd0 : k[4:0];
      corr_shift = 7'd33 + {1'b0, len_a} - {1'b0, len_r} - {2'b0, kpos};
    end
  endfunction

  function automatic [33:0] corr_value(input [33:0] product, input [6:0] shift, input zero);
    begin
      corr_value = (zero || (shift > 7'd33)) ? 34'd0 : (product >> shift);
    end
  endfunction

  always @(posedge clk) begin
    if (slot_tick) begin
      case (pos)
        4'd11: rsign_x_q <= abn_sign;
        4'd0:  rsign_y_q <= abn_sign;
        4'd1: begin
          rshift_x_q <= corr_shift(abn_len, kx_ph[3], la_ph[3]);
          rzero_x_q  <= (abn_len == 6'd0);
        end
        4'd2: begin
          rshift_y_q <= corr_shift(abn_len, ky_ph[3], la_ph[3]);
          rzero_y_q  <= (abn_len == 6'd0);
        end
        4'd7:  corr_x_q <= corr_value(th_r1_x_q, rshift_x_q, rzero_x_q);
        4'd8:  corr_y_q <= corr_value(th_r1_y_q, rshift_y_q, rzero_y_q);
        default: begin
        end
      endcase
    end
  end

  // banks that shift at the window boundary
  always @(posedge clk) begin
    if (boundary) begin
      area_ph[1]    <= area_ph[0];
      area_ph[2]    <= area_ph[1];
      area_ph[3]    <= area_ph[2];
      nlen_x_ph[2]  <= nlen_x_ph[1];
      nlen_y_ph[2]  <= nlen_y_ph[1];
      bias0_ph1     <= bias0_q;
      bias1_ph1     <= bias1_q;
      bias2_ph1     <= bias2_q;
      la_ph[1]      <= la_ph[0];
      la_ph[2]      <= la_ph[1];
      la_ph[3]      <= la_ph[2];
      snx_ph[1]     <= snx_ph[0];
      snx_ph[2]     <= snx_ph[1];
      snx_ph[3]     <= snx_ph[2];
      nmag_x_ph[1]  <= nmag_x_ph[0];
      nmag_x_ph[2]  <= nmag_x_ph[1];
      kx_ph[2]      <= kx_ph[1];
      kx_ph[3]      <= kx_ph[2];
      nzx_ph[2]     <= nzx_ph[1];
      nzx_ph[3]     <= nzx_ph[2];
      sny_ph[2]     <= sny_ph[1];
      sny_ph[3]     <= sny_ph[2];
      nmag_y_ph[2]  <= nmag_y_ph[1];
      ky_ph[2]      <= ky_ph[1];
      ky_ph[3]      <= ky_ph[2];
      nzy_ph[2]     <= nzy_ph[1];
      nzy_ph[3]     <= nzy_ph[2];
      r1_ph[2]      <= r1_ph[1];
      r1_ph[3]      <= r1_ph[2];
      q1x_ph[3]     <= q1x_ph[2];
      q1y_ph[3]     <= q1y_ph[2];
      q1x_odd_ph[3] <= q1x_odd_ph[2];
      q1y_odd_ph[3] <= q1y_odd_ph[2];
      r1x_q         <= resid_x_q << k_positive(kx_ph[2]);
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        sd_ph[phase]    <= sd_ph[phase-1];
        dzero_ph[phase] <= dzero_ph[phase-1];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Edge 1 from the doubled area: E1 = |D| - (E0 + b0) - (E2 + b2) - b1
  //--------------------------------------------------------------------------

  localparam integer E_W = 45;
  localparam integer E_LOW = 23;

  wire [E_W-1:0] e1_k = {{(E_W - 2) {1'b0}}, 2'd2} - {{(E_W - 2) {1'b0}}, bias0_ph1} -
                        {{(E_W - 2) {1'b0}}, bias1_ph1} - {{(E_W - 2) {1'b0}}, bias2_ph1};
  wire [E_W-1:0] e1_a = {1'b0, area_ph[1]};
  wire [E_W-1:0] e1_b = ~e0_q;
  wire [E_W-1:0] e1_c = ~e2_q;
  wire [E_W-1:0] e1_s1 = e1_a ^ e1_b ^ e1_c;
  wire [E_W-1:0] e1_c1 = {
    (e1_a[E_W-2:0] & e1_b[E_W-2:0]) | (e1_a[E_W-2:0] & e1_c[E_W-2:0]) |
                          (e1_b[E_W-2:0] & e1_c[E_W-2:0]),
    1'b0
  };
  wire [E_W-1:0] e1_s2 = e1_s1 ^ e1_c1 ^ e1_k;
  wire [E_W-1:0] e1_c2 = {
    (e1_s1[E_W-2:0] & e1_c1[E_W-2:0]) | (e1_s1[E_W-2:0] & e1_k[E_W-2:0]) |
                          (e1_c1[E_W-2:0] & e1_k[E_W-2:0]),
    1'b0
  };
  reg [E_W-1:0] e1_sum_q;
  reg [E_W-1:0] e1_carry_q;
  reg [E_LOW:0] e1_low_q;

  // E2 lands at slot 6 of the triangle's second window, and the sum resolves in two halves
  always @(posedge clk) begin
    if (slot_tick) begin
      case (pos)
        4'd6: begin
          e1_sum_q   <= e1_s2;
          e1_carry_q <= e1_c2;
        end
        4'd7: e1_low_q <= {1'b0, e1_sum_q[E_LOW-1:0]} + {1'b0, e1_carry_q[E_LOW-1:0]};
        4'd8:
        e1_q <= {
          e1_sum_q[E_W-1:E_LOW] + e1_carry_q[E_W-1:E_LOW] + {{(E_W - E_LOW - 1) {1'b0}}, e1_low_q[E_LOW]},
          e1_low_q[E_LOW-1:0]
        };
        default: begin
        end
      endcase
    end
  end

  //--------------------------------------------------------------------------
  // Steep planes go to the divider
  //--------------------------------------------------------------------------

  wire live2 = ph_valid2 && !ph_eof2 && !dzero_ph[2];
  wire steep_x2 = !nzx_ph[2] && (kx_ph[2] > K_FAST);
  wire steep_y2 = !nzy_ph[2] && (ky_ph[2] > K_FAST);
  reg  steep_x3;
  reg  steep_y3;

  always @(posedge clk) begin
    if (boundary) begin
      steep_x3 <= steep_x2;
      steep_y3 <= steep_y2;
    end
  end

  // Two dividers per gradient take turns by window. A division starts in the first clock
  // of its triangle's third window and is done by slot 7 of the fourth, 18 clocks for the
  // 63-bit quotient of the worst small sliver, while the next triangle starts the other.
  localparam integer NBANK = 2;

  reg div_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_bank_q <= 1'b0;
    end else if (boundary) begin
      div_bank_q <= !div_bank_q;
    end
  end

  wire             div_go = slot_tick && (pos == 4'd0) && live2;
  wire [NBANK-1:0] bank2 = {div_bank_q, !div_bank_q};
  wire [NBANK-1:0] div_x_start = bank2 & {NBANK{div_go && steep_x2}};
  wire [NBANK-1:0] div_y_start = bank2 & {NBANK{div_go && steep_y2}};
  // The schedule takes the quotient without a wait, and the checker asserts it is done.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NBANK-1:0] div_x_done;
  wire [NBANK-1:0] div_y_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     48:0] div_quot_x                                        [0:NBANK-1];
  wire [     48:0] div_quot_y                                        [0:NBANK-1];

  // The quotient n * 2^24 / a has bitlen(n) + 25 - bitlen(a) bits, which we round up to
  // whole clocks with leading zero digits. The divisor is shifted up to bit 49 and the
  // numerator so that the remainder starts below it, which puts every bit of n in the
  // first remainder and leaves nothing to shift in.
  function automatic [6:0] div_last(input [5:0] len_n, input [5:0] len_a);
    begin
      div_last = {1'b0, len_n} + 7'd24 - {1'b0, len_a};
    end
  endfunction

  function automatic [51:0] div_numerator(input [46:0] n, input [5:0] len_n, input [1:0] lead);
    begin
      div_numerator = {5'd0, n} << (6'd46 - len_n + {4'd0, lead});
    end
  endfunction

  wire [ 6:0] last_x = div_last(nlen_x_ph[2], la_ph[2]);
  wire [ 6:0] last_y = div_last(nlen_y_ph[2], la_ph[2]);
  wire [51:0] rem_start_x = div_numerator(nmag_x_ph[2], nlen_x_ph[2], last_x[1:0]);
  wire [51:0] rem_start_y = div_numerator(nmag_y_ph[2], nlen_y_ph[2], last_y[1:0]);
  // its top bit is set, so only the rest is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] divisor_start = {6'd0, area_ph[2]} << (6'd50 - la_ph[2]);
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_div
      reg [48:0] div_area;

      always @(posedge clk) begin
        if (div_x_start[bank] || div_y_start[bank]) begin
          div_area <= divisor_start[48:0];
        end
      end

      tn_setup_div u_div_x (
          .clk           (clk),
          .rst_n         (rst_n),
          .dq_start      (div_x_start[bank]),
          .dq_start_rem  (rem_start_x),
          .dq_start_count(last_x[6:2]),
          .dq_divisor    ({1'b1, div_area}),
          .dq_done       (div_x_done[bank]),
          .dq_quot       (div_quot_x[bank])
      );

      tn_setup_div u_div_y (
          .clk           (clk),
          .rst_n         (rst_n),
          .dq_start      (div_y_start[bank]),
          .dq_start_rem  (rem_start_y),
          .dq_start_count(last_y[6:2]),
          .dq_divisor    ({1'b1, div_area}),
          .dq_done       (div_y_done[bank]),
          .dq_quot       (div_quot_y[bank])
      );
    end
  endgenerate

  wire [48:0] div_raw_x = div_bank_q ? div_quot_x[0] : div_quot_x[1];
  wire [48:0] div_raw_y = div_bank_q ? div_quot_y[0] : div_quot_y[1];

  //--------------------------------------------------------------------------
  // q2 + 1 = (q1 + 1) +- corr, shared by x and y
  //--------------------------------------------------------------------------

  localparam integer Q2_W = 34;
  localparam integer Q2_LOW = 17;

  reg [Q2_W-1:0] q2_a;
  reg [Q2_W-1:0] q2_b;
  reg            q2_sub;

  always @(*) begin
    if (pos == 4'd8) begin
      q2_a   = {2'b00, q1x_ph[3]};
      q2_b   = {corr_x_q};
      q2_sub = rsign_x_q;
    end else begin
      q2_a   = {2'b00, q1y_ph[3]};
      q2_b   = {corr_y_q};
      q2_sub = rsign_y_q;
    end
  end

  wire [Q2_W-1:0] q2_addend = q2_b ^ {Q2_W{q2_sub}};
  wire [Q2_LOW:0] q2_low_sum = {1'b0, q2_a[Q2_LOW-1:0]} + {1'b0, q2_addend[Q2_LOW-1:0]} +
                                {{Q2_LOW{1'b0}}, q2_sub};
  reg [Q2_LOW-1:0] q2_low_s1;
  reg q2_cy_s1;
  reg [Q2_W-Q2_LOW-1:0] q2_a_hi_s1;
  reg [Q2_W-Q2_LOW-1:0] q2_b_hi_s1;
  // Bit 0 of q2 + 1 is the half that the rounding drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [Q2_W-1:0] q2_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (slot_tick) begin
      q2_low_s1  <= q2_low_sum[Q2_LOW-1:0];
      q2_cy_s1   <= q2_low_sum[Q2_LOW];
      q2_a_hi_s1 <= q2_a[Q2_W-1:Q2_LOW];
      q2_b_hi_s1 <= q2_addend[Q2_W-1:Q2_LOW];
      q2_s2      <= {q2_a_hi_s1 + q2_b_hi_s1 + {{(Q2_W - Q2_LOW - 1) {1'b0}}, q2_cy_s1}, q2_low_s1};
    end
  end

  //--------------------------------------------------------------------------
  // Candidate gradient: (q2 + 1) / 2 or the divider's quotient, with its sign
  //--------------------------------------------------------------------------

  localparam integer G_W = 48;
  localparam integer G_LOW = 24;

  reg grad_zero;
  reg grad_steep;
  reg grad_neg;
  reg [48:0] grad_raw;

  always @(*) begin
    if (pos == 4'd10) begin
      grad_zero  = nzx_ph[3];
      grad_steep = steep_x3;
      grad_neg   = snx_ph[3] ^ sd_ph[3];
      grad_raw   = div_raw_x;
    end else begin
      grad_zero  = nzy_ph[3];
      grad_steep = steep_y3;
      grad_neg   = sny_ph[3] ^ sd_ph[3];
      grad_raw   = div_raw_y;
    end
  end

  // The divider's rounding bit rides on the carry-in, since -(h + r) = ~h + (1 - r).
  wire [G_W-1:0] div_half = grad_raw[48:1];
  wire div_round = grad_raw[0];
  wire grad_carry = grad_neg ^ (grad_steep && !grad_zero && div_round);
  wire [G_W-1:0] grad_mag = grad_zero ? {G_W{1'b0}} :
                            grad_steep ? div_half : {{(G_W - Q2_W + 1) {1'b0}}, q2_s2[Q2_W-1:1]};
  wire [G_W-1:0] grad_inv = grad_mag ^ {G_W{grad_neg}};
  wire [G_LOW:0] grad_low_sum = {1'b0, grad_inv[G_LOW-1:0]} + {{G_LOW{1'b0}}, grad_carry};
  reg [G_LOW-1:0] grad_low_s1;
  reg grad_cy_s1;
  reg [G_W-G_LOW-1:0] grad_hi_s1;
  reg [G_W-1:0] grad_s2;

  always @(posedge clk) begin
    if (slot_tick) begin
      grad_low_s1 <= grad_low_sum[G_LOW-1:0];
      grad_cy_s1  <= grad_low_sum[G_LOW];
      grad_hi_s1  <= grad_inv[G_W-1:G_LOW];
      grad_s2     <= {grad_hi_s1 + {{(G_W - G_LOW - 1) {1'b0}}, grad_cy_s1}, grad_low_s1};
    end
  end

  always @(posedge clk) begin
    if (slot_tick) begin
      if (pos == 4'd0) begin
        gx_q <= grad_s2;
      end
      if (pos == 4'd1) begin
        gy_q <= grad_s2;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Last residual: s = n * 2^24 + a - 2 * a * Qc, taken modulo 2^48 on the lanes
  //--------------------------------------------------------------------------

  // The lane forms r1 - (+-corr - e) * a, where e adds a back when q2 is even and the
  // candidate (q2 + 1) / 2 dropped half of it.
  wire even_x = !(q1x_odd_ph[3] ^ corr_x_q[0]);
  wire even_y = !(q1y_odd_ph[3] ^ corr_y_q[0]);

  assign fix_x_op = rsign_x_q ? corr_x_q[17:0] + {17'd0, even_x} : corr_x_q[17:0] - {17'd0, even_x};
  assign fix_x_neg = !rsign_x_q;
  assign fix_y_op = rsign_y_q ? corr_y_q[17:0] + {17'd0, even_y} : corr_y_q[17:0] - {17'd0, even_y};
  assign fix_y_neg = !rsign_y_q;

  // what the rounding step needs to know of each gradient
  assign fix_on_x3 = !nzx_ph[3] && !steep_x3;
  assign fix_on_y3 = !nzy_ph[3] && !steep_y3;
  assign neg_x3 = snx_ph[3] ^ sd_ph[3];
  assign neg_y3 = sny_ph[3] ^ sd_ph[3];

  assign r1_ph1 = r1_ph[1];
  assign r1_ph3 = r1_ph[3];
  assign area_ph2 = area_ph[2];
  assign area_ph3 = area_ph[3];
  assign sd_ph0 = sd_ph[0];
  assign sd_ph1 = sd_ph[1];
  assign sd_ph5 = sd_ph[LAST_PHASE];
  assign dzero_ph5 = dzero_ph[LAST_PHASE];

endmodule
