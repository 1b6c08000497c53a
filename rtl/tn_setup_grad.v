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
    input wire [3:0] su_pos_q,
    input wire       su_slot_tick,
    input wire       su_boundary,
    input wire       su_valid_ph2,
    input wire       su_eof_ph2,

    input wire [21:0] su_dx1_ph0,
    input wire [21:0] su_dy1_ph0,
    input wire [21:0] su_dx2_ph0,
    input wire [21:0] su_dy2_ph0,
    input wire [21:0] su_ex0_ph0,
    input wire [21:0] su_ey0_ph0,

    input wire [44:0] su_area_q,
    input wire [47:0] su_nx_q,
    input wire [47:0] su_ny_q,
    input wire [17:0] su_r1_raw_q,
    input wire [16:0] su_q1_raw_x_q,
    input wire [16:0] su_q1_raw_y_q,
    input wire [47:0] su_resid_x_q,
    input wire [47:0] su_resid_y_q,
    input wire [33:0] su_th_r1_x_q,
    input wire [33:0] su_th_r1_y_q,
    input wire [44:0] su_e0_q,
    input wire [44:0] su_e2_q,

    output wire [16:0] su_abn_mant_s4,
    output reg  [16:0] su_mant_q,
    output reg  [16:0] su_r0_q,
    output wire [16:0] su_r1_ph1,
    output wire [16:0] su_r1_ph3,
    output reg  [16:0] su_nh_x_q,
    output reg  [16:0] su_nh_y_q,
    output reg  [16:0] su_q1m_x_q,
    output reg  [16:0] su_q1m_y_q,
    output wire [43:0] su_area_ph2,
    output wire [43:0] su_area_ph3,
    output reg  [63:0] su_ninit_x_q,
    output reg  [63:0] su_ninit_y_q,
    output reg         su_bias0_q,
    output reg         su_bias2_q,
    output reg  [47:0] su_gx_q,
    output reg  [47:0] su_gy_q,
    output reg  [47:0] su_r1x_q,
    output reg  [47:0] su_r1y_q,
    output wire [17:0] su_fix_x_op,
    output wire        su_fix_x_neg,
    output wire [17:0] su_fix_y_op,
    output wire        su_fix_y_neg,
    output reg  [44:0] su_e1_q,
    output wire        su_fix_on_x_ph3,
    output wire        su_fix_on_y_ph3,
    output wire        su_neg_x_ph3,
    output wire        su_neg_y_ph3,
    output wire        su_sd_ph0,
    output wire        su_sd_ph1,
    output wire        su_sd_ph5,
    output wire        su_dzero_ph5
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

  reg            su_sd_ph       [0:LAST_PHASE];
  reg            su_dzero_ph    [0:LAST_PHASE];
  integer        phase;

  //--------------------------------------------------------------------------
  // Magnitude unit, shared by D, Nx, Ny and both residuals
  //--------------------------------------------------------------------------

  reg     [47:0] su_abn_in;
  wire           su_abn_sign_s1;
  wire    [46:0] su_abn_mag_s2;
  wire    [ 5:0] su_abn_len_s3;

  always @(*) begin
    case (su_pos_q)
      4'd6:    su_abn_in = {{3{su_area_q[44]}}, su_area_q};
      4'd8:    su_abn_in = su_nx_q;
      4'd4:    su_abn_in = su_ny_q;
      4'd10:   su_abn_in = su_resid_x_q;
      default: su_abn_in = su_resid_y_q;
    endcase
  end

  tn_setup_abn u_abn (
      .clk    (clk),
      .en     (su_slot_tick),
      .value  (su_abn_in),
      .sign_s1(su_abn_sign_s1),
      .mag_s2 (su_abn_mag_s2),
      .len_s3 (su_abn_len_s3),
      .mant_s4(su_abn_mant_s4)
  );

  //--------------------------------------------------------------------------
  // Slot-timed captures
  //--------------------------------------------------------------------------

  reg               su_bias1_q;
  wire              su_area_neg = su_area_q[44];
  wire              su_area_zero = (su_area_q == 45'd0);
  wire       [16:0] su_seed;

  reg        [43:0] su_area_ph                          [0:3];
  reg        [ 5:0] su_la_ph                            [0:3];
  reg               su_snx_ph                           [0:3];
  reg        [46:0] su_nmag_x_ph                        [0:2];
  reg signed [ 6:0] su_kx_ph                            [1:3];
  reg               su_nzx_ph                           [1:3];
  reg               su_sny_ph                           [1:3];
  reg        [46:0] su_nmag_y_ph                        [1:2];
  reg signed [ 6:0] su_ky_ph                            [1:3];
  reg               su_nzy_ph                           [1:3];
  reg        [16:0] su_r1_ph                            [1:3];
  reg        [31:0] su_q1x_ph                           [2:3];
  reg        [31:0] su_q1y_ph                           [2:3];
  reg               su_q1x_odd_ph                       [2:3];
  reg               su_q1y_odd_ph                       [2:3];
  reg        [ 5:0] su_nlen_x_ph                        [1:2];
  reg        [ 5:0] su_nlen_y_ph                        [1:2];
  reg               su_bias0_ph1;
  reg               su_bias1_ph1;
  reg               su_bias2_ph1;

  reg               su_rsign_x_q;
  reg               su_rsign_y_q;
  reg        [ 6:0] su_rshift_x_q;
  reg        [ 6:0] su_rshift_y_q;
  reg               su_rzero_x_q;
  reg               su_rzero_y_q;
  reg        [33:0] su_corr_x_q;
  reg        [33:0] su_corr_y_q;

  tn_setup_seed u_seed (
      .index(su_abn_mant_s4[15:9]),
      .seed (su_seed)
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

  wire [21:0] su_neg_dy2_ph0 = -su_dy2_ph0;
  wire [21:0] su_neg_dx2_ph0 = -su_dx2_ph0;

  always @(posedge clk) begin
    if (su_slot_tick) begin
      case (su_pos_q)
        4'd6: begin
          su_sd_ph[0]    <= su_area_neg;
          su_dzero_ph[0] <= su_area_zero;
          su_bias0_q     <= !top_left(su_ey0_ph0, su_ex0_ph0, su_area_neg);
          su_bias1_q     <= !top_left(su_neg_dy2_ph0, su_neg_dx2_ph0, su_area_neg);
          su_bias2_q     <= !top_left(su_dy1_ph0, su_dx1_ph0, su_area_neg);
        end
        4'd8: begin
          su_area_ph[0] <= su_abn_mag_s2[43:0];
        end
        4'd9: begin
          su_la_ph[0]  <= su_abn_len_s3;
          su_snx_ph[0] <= su_abn_sign_s1;
        end
        4'd10: begin
          su_mant_q       <= su_abn_mant_s4;
          su_r0_q         <= su_seed;
          su_nmag_x_ph[0] <= su_abn_mag_s2;
        end
        4'd11: begin
          su_kx_ph[1]  <= q1_exponent(su_abn_len_s3, su_la_ph[0]);
          su_nzx_ph[1] <= (su_abn_len_s3 == 6'd0);
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (su_slot_tick) begin
      case (su_pos_q)
        4'd0: su_nh_x_q <= su_abn_mant_s4;
        4'd5: su_sny_ph[1] <= su_abn_sign_s1;
        4'd6: su_nmag_y_ph[1] <= su_abn_mag_s2;
        4'd7: begin
          su_ky_ph[1]  <= q1_exponent(su_abn_len_s3, su_la_ph[1]);
          su_nzy_ph[1] <= (su_abn_len_s3 == 6'd0);
        end
        4'd8: su_nh_y_q <= su_abn_mant_s4;
        4'd9: su_r1_ph[1] <= su_r1_raw_q[17] ? 17'h1FFFF : su_r1_raw_q[16:0];
        default: begin
        end
      endcase
    end
  end

  // numerator lengths for the divider
  always @(posedge clk) begin
    if (su_slot_tick && (su_pos_q == 4'd11)) begin
      su_nlen_x_ph[1] <= su_abn_len_s3;
    end
    if (su_slot_tick && (su_pos_q == 4'd7)) begin
      su_nlen_y_ph[1] <= su_abn_len_s3;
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
    if (su_slot_tick && (su_pos_q == 4'd3)) begin
      su_q1m_x_q       <= q1_mant(su_q1_raw_x_q, su_kx_ph[2]);
      su_q1x_ph[2]     <= q1_plus(su_q1_raw_x_q, su_kx_ph[2]);
      su_q1x_odd_ph[2] <= q1_odd(su_q1_raw_x_q, su_kx_ph[2]);
      su_ninit_x_q     <= resid_init(su_nmag_x_ph[2], su_kx_ph[2]);
    end
    if (su_slot_tick && (su_pos_q == 4'd4)) begin
      su_q1m_y_q       <= q1_mant(su_q1_raw_y_q, su_ky_ph[2]);
      su_q1y_ph[2]     <= q1_plus(su_q1_raw_y_q, su_ky_ph[2]);
      su_q1y_odd_ph[2] <= q1_odd(su_q1_raw_y_q, su_ky_ph[2]);
      su_ninit_y_q     <= resid_init(su_nmag_y_ph[2], su_ky_ph[2]);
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
    if (su_slot_tick && (su_pos_q == 4'd0)) begin
      su_r1y_q <= su_resid_y_q << k_positive(su_ky_ph[3]);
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
    if (su_slot_tick) begin
      case (su_pos_q)
        4'd11: su_rsign_x_q <= su_abn_sign_s1;
        4'd0:  su_rsign_y_q <= su_abn_sign_s1;
        4'd1: begin
          su_rshift_x_q <= corr_shift(su_abn_len_s3, su_kx_ph[3], su_la_ph[3]);
          su_rzero_x_q  <= (su_abn_len_s3 == 6'd0);
        end
        4'd2: begin
          su_rshift_y_q <= corr_shift(su_abn_len_s3, su_ky_ph[3], su_la_ph[3]);
          su_rzero_y_q  <= (su_abn_len_s3 == 6'd0);
        end
        4'd7:  su_corr_x_q <= corr_value(su_th_r1_x_q, su_rshift_x_q, su_rzero_x_q);
        4'd8:  su_corr_y_q <= corr_value(su_th_r1_y_q, su_rshift_y_q, su_rzero_y_q);
        default: begin
        end
      endcase
    end
  end

  // banks that shift at the window boundary
  always @(posedge clk) begin
    if (su_boundary) begin
      su_area_ph[1]    <= su_area_ph[0];
      su_area_ph[2]    <= su_area_ph[1];
      su_area_ph[3]    <= su_area_ph[2];
      su_nlen_x_ph[2]  <= su_nlen_x_ph[1];
      su_nlen_y_ph[2]  <= su_nlen_y_ph[1];
      su_bias0_ph1     <= su_bias0_q;
      su_bias1_ph1     <= su_bias1_q;
      su_bias2_ph1     <= su_bias2_q;
      su_la_ph[1]      <= su_la_ph[0];
      su_la_ph[2]      <= su_la_ph[1];
      su_la_ph[3]      <= su_la_ph[2];
      su_snx_ph[1]     <= su_snx_ph[0];
      su_snx_ph[2]     <= su_snx_ph[1];
      su_snx_ph[3]     <= su_snx_ph[2];
      su_nmag_x_ph[1]  <= su_nmag_x_ph[0];
      su_nmag_x_ph[2]  <= su_nmag_x_ph[1];
      su_kx_ph[2]      <= su_kx_ph[1];
      su_kx_ph[3]      <= su_kx_ph[2];
      su_nzx_ph[2]     <= su_nzx_ph[1];
      su_nzx_ph[3]     <= su_nzx_ph[2];
      su_sny_ph[2]     <= su_sny_ph[1];
      su_sny_ph[3]     <= su_sny_ph[2];
      su_nmag_y_ph[2]  <= su_nmag_y_ph[1];
      su_ky_ph[2]      <= su_ky_ph[1];
      su_ky_ph[3]      <= su_ky_ph[2];
      su_nzy_ph[2]     <= su_nzy_ph[1];
      su_nzy_ph[3]     <= su_nzy_ph[2];
      su_r1_ph[2]      <= su_r1_ph[1];
      su_r1_ph[3]      <= su_r1_ph[2];
      su_q1x_ph[3]     <= su_q1x_ph[2];
      su_q1y_ph[3]     <= su_q1y_ph[2];
      su_q1x_odd_ph[3] <= su_q1x_odd_ph[2];
      su_q1y_odd_ph[3] <= su_q1y_odd_ph[2];
      su_r1x_q         <= su_resid_x_q << k_positive(su_kx_ph[2]);
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        su_sd_ph[phase]    <= su_sd_ph[phase-1];
        su_dzero_ph[phase] <= su_dzero_ph[phase-1];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Edge 1 from the doubled area: E1 = |D| - (E0 + b0) - (E2 + b2) - b1
  //--------------------------------------------------------------------------

  localparam integer E_W = 45;
  localparam integer E_LOW = 23;

  wire [E_W-1:0] su_e1_k = {{(E_W - 2) {1'b0}}, 2'd2} - {{(E_W - 2) {1'b0}}, su_bias0_ph1} -
                        {{(E_W - 2) {1'b0}}, su_bias1_ph1} - {{(E_W - 2) {1'b0}}, su_bias2_ph1};
  wire [E_W-1:0] su_e1_a = {1'b0, su_area_ph[1]};
  wire [E_W-1:0] su_e1_b = ~su_e0_q;
  wire [E_W-1:0] su_e1_c = ~su_e2_q;
  wire [E_W-1:0] su_e1_s1 = su_e1_a ^ su_e1_b ^ su_e1_c;
  wire [E_W-1:0] su_e1_c1 = {
    (su_e1_a[E_W-2:0] & su_e1_b[E_W-2:0]) | (su_e1_a[E_W-2:0] & su_e1_c[E_W-2:0]) |
                          (su_e1_b[E_W-2:0] & su_e1_c[E_W-2:0]),
    1'b0
  };
  wire [E_W-1:0] su_e1_s2 = su_e1_s1 ^ su_e1_c1 ^ su_e1_k;
  wire [E_W-1:0] su_e1_c2 = {
    (su_e1_s1[E_W-2:0] & su_e1_c1[E_W-2:0]) | (su_e1_s1[E_W-2:0] & su_e1_k[E_W-2:0]) |
                          (su_e1_c1[E_W-2:0] & su_e1_k[E_W-2:0]),
    1'b0
  };
  reg [E_W-1:0] su_e1_sum_q;
  reg [E_W-1:0] su_e1_carry_q;
  reg [E_LOW:0] su_e1_low_q;

  // E2 lands at slot 6 of the triangle's second window, and the sum resolves in two halves
  always @(posedge clk) begin
    if (su_slot_tick) begin
      case (su_pos_q)
        4'd6: begin
          su_e1_sum_q   <= su_e1_s2;
          su_e1_carry_q <= su_e1_c2;
        end
        4'd7: su_e1_low_q <= {1'b0, su_e1_sum_q[E_LOW-1:0]} + {1'b0, su_e1_carry_q[E_LOW-1:0]};
        4'd8:
        su_e1_q <= {
          su_e1_sum_q[E_W-1:E_LOW] + su_e1_carry_q[E_W-1:E_LOW] + {{(E_W - E_LOW - 1) {1'b0}}, su_e1_low_q[E_LOW]},
          su_e1_low_q[E_LOW-1:0]
        };
        default: begin
        end
      endcase
    end
  end

  //--------------------------------------------------------------------------
  // Steep planes go to the divider
  //--------------------------------------------------------------------------

  wire su_live_ph2 = su_valid_ph2 && !su_eof_ph2 && !su_dzero_ph[2];
  wire su_steep_x_ph2 = !su_nzx_ph[2] && (su_kx_ph[2] > K_FAST);
  wire su_steep_y_ph2 = !su_nzy_ph[2] && (su_ky_ph[2] > K_FAST);
  reg  su_steep_x_ph3;
  reg  su_steep_y_ph3;

  always @(posedge clk) begin
    if (su_boundary) begin
      su_steep_x_ph3 <= su_steep_x_ph2;
      su_steep_y_ph3 <= su_steep_y_ph2;
    end
  end

  // Two dividers per gradient take turns by window. A division starts in the first clock
  // of its triangle's third window and is done by slot 7 of the fourth, 18 clocks for the
  // 63-bit quotient of the worst small sliver, while the next triangle starts the other.
  localparam integer NBANK = 2;

  reg su_div_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_div_bank_q <= 1'b0;
    end else if (su_boundary) begin
      su_div_bank_q <= !su_div_bank_q;
    end
  end

  wire             su_div_go = su_slot_tick && (su_pos_q == 4'd0) && su_live_ph2;
  wire [NBANK-1:0] su_bank_ph2 = {su_div_bank_q, !su_div_bank_q};
  wire [NBANK-1:0] su_div_x_start = su_bank_ph2 & {NBANK{su_div_go && su_steep_x_ph2}};
  wire [NBANK-1:0] su_div_y_start = su_bank_ph2 & {NBANK{su_div_go && su_steep_y_ph2}};
  // The schedule takes the quotient without a wait, and the checker asserts it is done.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NBANK-1:0] su_div_x_done;
  wire [NBANK-1:0] su_div_y_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     48:0] su_div_quot_x                                                       [0:NBANK-1];
  wire [     48:0] su_div_quot_y                                                       [0:NBANK-1];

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

  wire [ 6:0] su_last_x = div_last(su_nlen_x_ph[2], su_la_ph[2]);
  wire [ 6:0] su_last_y = div_last(su_nlen_y_ph[2], su_la_ph[2]);
  wire [51:0] su_rem_start_x = div_numerator(su_nmag_x_ph[2], su_nlen_x_ph[2], su_last_x[1:0]);
  wire [51:0] su_rem_start_y = div_numerator(su_nmag_y_ph[2], su_nlen_y_ph[2], su_last_y[1:0]);
  // its top bit is set, so only the rest is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] su_divisor_start = {6'd0, su_area_ph[2]} << (6'd50 - su_la_ph[2]);
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_div
      reg [48:0] su_div_area_q;

      always @(posedge clk) begin
        if (su_div_x_start[bank] || su_div_y_start[bank]) begin
          su_div_area_q <= su_divisor_start[48:0];
        end
      end

      tn_setup_div u_div_x (
          .clk           (clk),
          .rst_n         (rst_n),
          .dq_start      (su_div_x_start[bank]),
          .dq_start_rem  (su_rem_start_x),
          .dq_start_count(su_last_x[6:2]),
          .dq_divisor    ({1'b1, su_div_area_q}),
          .dq_done       (su_div_x_done[bank]),
          .dq_quot       (su_div_quot_x[bank])
      );

      tn_setup_div u_div_y (
          .clk           (clk),
          .rst_n         (rst_n),
          .dq_start      (su_div_y_start[bank]),
          .dq_start_rem  (su_rem_start_y),
          .dq_start_count(su_last_y[6:2]),
          .dq_divisor    ({1'b1, su_div_area_q}),
          .dq_done       (su_div_y_done[bank]),
          .dq_quot       (su_div_quot_y[bank])
      );
    end
  endgenerate

  wire [48:0] su_div_raw_x = su_div_bank_q ? su_div_quot_x[0] : su_div_quot_x[1];
  wire [48:0] su_div_raw_y = su_div_bank_q ? su_div_quot_y[0] : su_div_quot_y[1];

  //--------------------------------------------------------------------------
  // q2 + 1 = (q1 + 1) +- corr, shared by x and y
  //--------------------------------------------------------------------------

  localparam integer Q2_W = 34;
  localparam integer Q2_LOW = 17;

  reg [Q2_W-1:0] su_q2_a;
  reg [Q2_W-1:0] su_q2_b;
  reg            su_q2_sub;

  always @(*) begin
    if (su_pos_q == 4'd8) begin
      su_q2_a   = {2'b00, su_q1x_ph[3]};
      su_q2_b   = {su_corr_x_q};
      su_q2_sub = su_rsign_x_q;
    end else begin
      su_q2_a   = {2'b00, su_q1y_ph[3]};
      su_q2_b   = {su_corr_y_q};
      su_q2_sub = su_rsign_y_q;
    end
  end

  wire [Q2_W-1:0] su_q2_addend = su_q2_b ^ {Q2_W{su_q2_sub}};
  wire [Q2_LOW:0] su_q2_low_sum = {1'b0, su_q2_a[Q2_LOW-1:0]} + {1'b0, su_q2_addend[Q2_LOW-1:0]} +
                                {{Q2_LOW{1'b0}}, su_q2_sub};
  reg [Q2_LOW-1:0] su_q2_low_s1;
  reg su_q2_cy_s1;
  reg [Q2_W-Q2_LOW-1:0] su_q2_a_hi_s1;
  reg [Q2_W-Q2_LOW-1:0] su_q2_b_hi_s1;
  // Bit 0 of q2 + 1 is the half that the rounding drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [Q2_W-1:0] su_q2_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (su_slot_tick) begin
      su_q2_low_s1 <= su_q2_low_sum[Q2_LOW-1:0];
      su_q2_cy_s1 <= su_q2_low_sum[Q2_LOW];
      su_q2_a_hi_s1 <= su_q2_a[Q2_W-1:Q2_LOW];
      su_q2_b_hi_s1 <= su_q2_addend[Q2_W-1:Q2_LOW];
      su_q2_s2 <= {
        su_q2_a_hi_s1 + su_q2_b_hi_s1 + {{(Q2_W - Q2_LOW - 1) {1'b0}}, su_q2_cy_s1}, su_q2_low_s1
      };
    end
  end

  //--------------------------------------------------------------------------
  // Candidate gradient: (q2 + 1) / 2 or the divider's quotient, with its sign
  //--------------------------------------------------------------------------

  localparam integer G_W = 48;
  localparam integer G_LOW = 24;

  reg su_grad_zero;
  reg su_grad_steep;
  reg su_grad_neg;
  reg [48:0] su_grad_raw;

  always @(*) begin
    if (su_pos_q == 4'd10) begin
      su_grad_zero  = su_nzx_ph[3];
      su_grad_steep = su_steep_x_ph3;
      su_grad_neg   = su_snx_ph[3] ^ su_sd_ph[3];
      su_grad_raw   = su_div_raw_x;
    end else begin
      su_grad_zero  = su_nzy_ph[3];
      su_grad_steep = su_steep_y_ph3;
      su_grad_neg   = su_sny_ph[3] ^ su_sd_ph[3];
      su_grad_raw   = su_div_raw_y;
    end
  end

  // The divider's rounding bit rides on the carry-in, since -(h + r) = ~h + (1 - r).
  wire [G_W-1:0] su_div_half = su_grad_raw[48:1];
  wire su_div_round = su_grad_raw[0];
  wire su_grad_carry = su_grad_neg ^ (su_grad_steep && !su_grad_zero && su_div_round);
  wire [G_W-1:0] su_grad_mag = su_grad_zero ? {G_W{1'b0}} :
                            su_grad_steep ? su_div_half : {{(G_W - Q2_W + 1) {1'b0}}, su_q2_s2[Q2_W-1:1]};
  wire [G_W-1:0] su_grad_inv = su_grad_mag ^ {G_W{su_grad_neg}};
  wire [G_LOW:0] su_grad_low_sum = {1'b0, su_grad_inv[G_LOW-1:0]} + {{G_LOW{1'b0}}, su_grad_carry};
  reg [G_LOW-1:0] su_grad_low_s1;
  reg su_grad_cy_s1;
  reg [G_W-G_LOW-1:0] su_grad_hi_s1;
  reg [G_W-1:0] su_grad_s2;

  always @(posedge clk) begin
    if (su_slot_tick) begin
      su_grad_low_s1 <= su_grad_low_sum[G_LOW-1:0];
      su_grad_cy_s1 <= su_grad_low_sum[G_LOW];
      su_grad_hi_s1 <= su_grad_inv[G_W-1:G_LOW];
      su_grad_s2 <= {su_grad_hi_s1 + {{(G_W - G_LOW - 1) {1'b0}}, su_grad_cy_s1}, su_grad_low_s1};
    end
  end

  always @(posedge clk) begin
    if (su_slot_tick) begin
      if (su_pos_q == 4'd0) begin
        su_gx_q <= su_grad_s2;
      end
      if (su_pos_q == 4'd1) begin
        su_gy_q <= su_grad_s2;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Last residual: s = n * 2^24 + a - 2 * a * Qc, taken modulo 2^48 on the lanes
  //--------------------------------------------------------------------------

  // The lane forms r1 - (+-corr - e) * a, where e adds a back when q2 is even and the
  // candidate (q2 + 1) / 2 dropped half of it.
  wire su_even_x = !(su_q1x_odd_ph[3] ^ su_corr_x_q[0]);
  wire su_even_y = !(su_q1y_odd_ph[3] ^ su_corr_y_q[0]);

  assign su_fix_x_op = su_rsign_x_q ? su_corr_x_q[17:0] + {17'd0, su_even_x} : su_corr_x_q[17:0] - {17'd0, su_even_x};
  assign su_fix_x_neg = !su_rsign_x_q;
  assign su_fix_y_op = su_rsign_y_q ? su_corr_y_q[17:0] + {17'd0, su_even_y} : su_corr_y_q[17:0] - {17'd0, su_even_y};
  assign su_fix_y_neg = !su_rsign_y_q;

  // what the rounding step needs to know of each gradient
  assign su_fix_on_x_ph3 = !su_nzx_ph[3] && !su_steep_x_ph3;
  assign su_fix_on_y_ph3 = !su_nzy_ph[3] && !su_steep_y_ph3;
  assign su_neg_x_ph3 = su_snx_ph[3] ^ su_sd_ph[3];
  assign su_neg_y_ph3 = su_sny_ph[3] ^ su_sd_ph[3];

  assign su_r1_ph1 = su_r1_ph[1];
  assign su_r1_ph3 = su_r1_ph[3];
  assign su_area_ph2 = su_area_ph[2];
  assign su_area_ph3 = su_area_ph[3];
  assign su_sd_ph0 = su_sd_ph[0];
  assign su_sd_ph1 = su_sd_ph[1];
  assign su_sd_ph5 = su_sd_ph[LAST_PHASE];
  assign su_dzero_ph5 = su_dzero_ph[LAST_PHASE];

endmodule
