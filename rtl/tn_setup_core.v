// Setup arithmetic: three multiplier lanes under one static schedule of 12-slot windows
//
// A triangle enters at a window boundary and moves one phase per window, six phases in
// all, so up to six triangles overlap and a small one can start every 12 clocks. Every
// lane operation, capture and bank shift is fixed by the slot position alone. A large
// triangle runs alone with four clocks per slot, which leaves room for its extra limbs.

module tn_setup_core (
    input wire clk,
    input wire rst_n,

    input  wire        iss_valid,
    output wire        iss_take,
    input  wire        iss_large,
    input  wire        iss_eof,
    input  wire [21:0] iss_dx1,
    input  wire [21:0] iss_dy1,
    input  wire [21:0] iss_dx2,
    input  wire [21:0] iss_dy2,
    input  wire [21:0] iss_ex0,
    input  wire [21:0] iss_ey0,
    input  wire [21:0] iss_ax0,
    input  wire [21:0] iss_ay0,
    input  wire [21:0] iss_ax1,
    input  wire [21:0] iss_ay1,
    input  wire [21:0] iss_ax2,
    input  wire [21:0] iss_ay2,
    input  wire [24:0] iss_dz1,
    input  wire [24:0] iss_dz2,
    input  wire [23:0] iss_z0,
    input  wire [47:0] iss_box,
    input  wire [31:0] iss_handle,
    input  wire        iss_facing,
    input  wire [ 1:0] iss_slot,

    output reg          out_valid,
    input  wire         out_ready,
    output reg  [  1:0] out_kind,
    output reg  [511:0] out_record,
    output reg  [  1:0] out_slot,

    output reg       cull_pulse,
    output reg [1:0] cull_slot
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NPHASE = 6;
  localparam integer LAST_PHASE = NPHASE - 1;
  localparam [3:0] LAST_POS = 4'd11;

  // operand kinds
  localparam [2:0] OK_SHORT = 3'd0;  // 22-bit signed, one limb when small
  localparam [2:0] OK_DZ = 3'd1;  // 25-bit signed
  localparam [2:0] OK_AREA = 3'd2;  // 44-bit unsigned
  localparam [2:0] OK_GRAD = 3'd3;  // 39-bit signed
  localparam [2:0] OK_U17 = 3'd4;
  localparam [2:0] OK_S18 = 3'd5;

  localparam [63:0] INIT_RECIP = 64'd1 << 33;
  localparam [37:0] GRAD_MAX = {38{1'b1}};

  //--------------------------------------------------------------------------
  // Slot counter and phase valids
  //--------------------------------------------------------------------------

  reg [3:0] pos;
  reg [1:0] sub;
  reg [NPHASE-1:0] ph_valid;
  reg [NPHASE-1:0] ph_eof;
  reg [NPHASE-1:0] ph_large;

  wire mode_large = |(ph_valid & ph_large);
  wire out_due = ph_valid[LAST_PHASE] && (pos == 4'd0);
  wire hold = out_valid && out_due;
  wire adv = !hold;
  wire slot_tick = adv && (!mode_large || (sub == 2'd3));
  wire boundary = slot_tick && (pos == LAST_POS);
  wire out_tick = slot_tick && out_due;

  assign iss_take = boundary && iss_valid && (iss_large ? ~|ph_valid : !mode_large);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos <= 4'd0;
      sub <= 2'd0;
    end else if (adv) begin
      sub <= mode_large ? sub + 2'd1 : 2'd0;
      if (slot_tick) begin
        pos <= (pos == LAST_POS) ? 4'd0 : pos + 4'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_valid <= {NPHASE{1'b0}};
      ph_eof   <= {NPHASE{1'b0}};
      ph_large <= {NPHASE{1'b0}};
    end else if (boundary) begin
      ph_valid <= {ph_valid[NPHASE-2:0], iss_take};
      ph_eof   <= {ph_eof[NPHASE-2:0], iss_eof};
      ph_large <= {ph_large[NPHASE-2:0], iss_large};
    end else if (out_tick) begin
      ph_valid[LAST_PHASE] <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Phase banks
  //--------------------------------------------------------------------------

  reg     [21:0] dx1_ph   [0:LAST_PHASE];
  reg     [21:0] dy1_ph   [0:LAST_PHASE];
  reg     [21:0] dx2_ph   [0:LAST_PHASE];
  reg     [21:0] dy2_ph   [0:LAST_PHASE];
  reg     [21:0] ex0_ph   [0:LAST_PHASE];
  reg     [21:0] ey0_ph   [0:LAST_PHASE];
  reg     [47:0] box_ph   [0:LAST_PHASE];
  reg     [31:0] handle_ph[0:LAST_PHASE];
  reg            facing_ph[0:LAST_PHASE];
  reg     [ 1:0] slot_ph  [0:LAST_PHASE];
  reg            sd_ph    [0:LAST_PHASE];
  reg            dzero_ph [0:LAST_PHASE];
  reg     [21:0] ax0_ph   [         0:4];
  reg     [21:0] ay0_ph   [         0:4];
  reg     [23:0] z0_ph    [         0:4];
  reg     [21:0] ax1_ph0;
  reg     [21:0] ay1_ph0;
  reg     [21:0] ax2_ph0;
  reg     [21:0] ay2_ph0;
  reg     [24:0] dz1_ph0;
  reg     [24:0] dz2_ph0;

  integer        phase;

  // issue data, carried to the end
  always @(posedge clk) begin
    if (boundary) begin
      dx1_ph[0]    <= iss_dx1;
      dy1_ph[0]    <= iss_dy1;
      dx2_ph[0]    <= iss_dx2;
      dy2_ph[0]    <= iss_dy2;
      ex0_ph[0]    <= iss_ex0;
      ey0_ph[0]    <= iss_ey0;
      box_ph[0]    <= iss_box;
      handle_ph[0] <= iss_handle;
      facing_ph[0] <= iss_facing;
      slot_ph[0]   <= iss_slot;
      ax0_ph[0]    <= iss_ax0;
      ay0_ph[0]    <= iss_ay0;
      z0_ph[0]     <= iss_z0;
      ax1_ph0      <= iss_ax1;
      ay1_ph0      <= iss_ay1;
      ax2_ph0      <= iss_ax2;
      ay2_ph0      <= iss_ay2;
      dz1_ph0      <= iss_dz1;
      dz2_ph0      <= iss_dz2;
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        dx1_ph[phase]    <= dx1_ph[phase-1];
        dy1_ph[phase]    <= dy1_ph[phase-1];
        dx2_ph[phase]    <= dx2_ph[phase-1];
        dy2_ph[phase]    <= dy2_ph[phase-1];
        ex0_ph[phase]    <= ex0_ph[phase-1];
        ey0_ph[phase]    <= ey0_ph[phase-1];
        box_ph[phase]    <= box_ph[phase-1];
        handle_ph[phase] <= handle_ph[phase-1];
        facing_ph[phase] <= facing_ph[phase-1];
        slot_ph[phase]   <= slot_ph[phase-1];
      end
      for (phase = 1; phase < 5; phase = phase + 1) begin
        ax0_ph[phase] <= ax0_ph[phase-1];
        ay0_ph[phase] <= ay0_ph[phase-1];
        z0_ph[phase]  <= z0_ph[phase-1];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Lane results land here
  //--------------------------------------------------------------------------

  reg  [44:0] area_q;
  reg  [47:0] nx_q;
  reg  [47:0] ny_q;
  reg  [44:0] e0_q;
  reg  [44:0] e1_q;
  reg  [44:0] e2_q;
  reg  [17:0] err_q;
  reg  [17:0] r1_raw_q;
  reg  [16:0] q1_raw_x_q;
  reg  [16:0] q1_raw_y_q;
  reg  [47:0] resid_x_q;
  reg  [47:0] resid_y_q;
  reg  [33:0] th_r1_x_q;
  reg  [33:0] th_r1_y_q;
  reg  [57:0] za_q;

  //--------------------------------------------------------------------------
  // Magnitude unit, shared by D, Nx, Ny and both residuals
  //--------------------------------------------------------------------------

  reg  [47:0] abn_in;
  wire        abn_sign;
  wire [46:0] abn_mag;
  wire [ 5:0] abn_len;
  wire [16:0] abn_mant;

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

  wire               area_neg = area_q[44];
  wire               area_zero = (area_q == 45'd0);
  wire       [ 16:0] seed;

  reg        [ 43:0] area_ph                       [         0:2];
  reg        [  5:0] la_ph                         [         0:3];
  reg                snx_ph                        [         0:3];
  reg        [ 46:0] nmag_x_ph                     [         0:2];
  reg signed [  6:0] kx_ph                         [         1:3];
  reg                nzx_ph                        [         1:3];
  reg                sny_ph                        [         1:3];
  reg        [ 46:0] nmag_y_ph                     [         1:2];
  reg signed [  6:0] ky_ph                         [         1:3];
  reg                nzy_ph                        [         1:3];
  reg        [ 16:0] r1_ph                         [         1:3];
  reg        [ 39:0] q1x_ph                        [         2:3];
  reg        [ 39:0] q1y_ph                        [         2:3];
  reg                satx_ph                       [         2:3];
  reg                saty_ph                       [         2:3];
  reg        [134:0] edge_ph                       [2:LAST_PHASE];
  reg        [ 77:0] grad_ph5;

  reg        [ 16:0] mant_q;
  reg        [ 16:0] r0_q;
  reg        [ 16:0] nh_x_q;
  reg        [ 16:0] nh_y_q;
  reg        [ 16:0] q1m_x_q;
  reg        [ 16:0] q1m_y_q;
  reg        [ 63:0] ninit_x_q;
  reg        [ 63:0] ninit_y_q;
  reg                bias0_q;
  reg                bias1_q;
  reg                bias2_q;
  reg                rsign_x_q;
  reg                rsign_y_q;
  reg        [  6:0] rshift_x_q;
  reg        [  6:0] rshift_y_q;
  reg                rzero_x_q;
  reg                rzero_y_q;
  reg        [ 33:0] corr_x_q;
  reg        [ 33:0] corr_y_q;
  reg        [ 38:0] gx_q;
  reg        [ 38:0] gy_q;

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
      q1_exponent = $signed({1'b0, len_n}) + 7'sd7 - $signed({1'b0, len_a});
    end
  endfunction

  wire [21:0] neg_dy2_ph0 = -dy2_ph[0];
  wire [21:0] neg_dx2_ph0 = -dx2_ph[0];

  always @(posedge clk) begin
    if (slot_tick) begin
      case (pos)
        4'd6: begin
          sd_ph[0]    <= area_neg;
          dzero_ph[0] <= area_zero;
          bias0_q     <= !top_left(ey0_ph[0], ex0_ph[0], area_neg);
          bias1_q     <= !top_left(neg_dy2_ph0, neg_dx2_ph0, area_neg);
          bias2_q     <= !top_left(dy1_ph[0], dx1_ph[0], area_neg);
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

  // q1, its mantissa and the residual's starting value
  function automatic [39:0] q1_full(input [16:0] raw, input signed [6:0] k);
    begin
      if (k < 0) begin
        q1_full = {23'd0, raw >> (-k)};
      end else begin
        q1_full = {23'd0, raw} << k[5:0];
      end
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
      left       = (k < 0) ? 5'd23 : (k > 7'sd23) ? 5'd0 : 5'd23 - k[4:0];
      resid_init = {17'd0, n} << left;
    end
  endfunction

  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd3)) begin
      q1m_x_q <= q1_mant(q1_raw_x_q, kx_ph[2]);
      q1m_y_q <= q1_mant(q1_raw_y_q, ky_ph[2]);
      q1x_ph[2] <= q1_full(q1_raw_x_q, kx_ph[2]);
      q1y_ph[2] <= q1_full(q1_raw_y_q, ky_ph[2]);
      satx_ph[2] <= (kx_ph[2] > 7'sd23);
      saty_ph[2] <= (ky_ph[2] > 7'sd23);
      ninit_x_q <= resid_init(nmag_x_ph[2], kx_ph[2]);
      ninit_y_q <= resid_init(nmag_y_ph[2], ky_ph[2]);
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
      area_ph[1]   <= area_ph[0];
      area_ph[2]   <= area_ph[1];
      la_ph[1]     <= la_ph[0];
      la_ph[2]     <= la_ph[1];
      la_ph[3]     <= la_ph[2];
      snx_ph[1]    <= snx_ph[0];
      snx_ph[2]    <= snx_ph[1];
      snx_ph[3]    <= snx_ph[2];
      nmag_x_ph[1] <= nmag_x_ph[0];
      nmag_x_ph[2] <= nmag_x_ph[1];
      kx_ph[2]     <= kx_ph[1];
      kx_ph[3]     <= kx_ph[2];
      nzx_ph[2]    <= nzx_ph[1];
      nzx_ph[3]    <= nzx_ph[2];
      sny_ph[2]    <= sny_ph[1];
      sny_ph[3]    <= sny_ph[2];
      nmag_y_ph[2] <= nmag_y_ph[1];
      ky_ph[2]     <= ky_ph[1];
      ky_ph[3]     <= ky_ph[2];
      nzy_ph[2]    <= nzy_ph[1];
      nzy_ph[3]    <= nzy_ph[2];
      r1_ph[2]     <= r1_ph[1];
      r1_ph[3]     <= r1_ph[2];
      q1x_ph[3]    <= q1x_ph[2];
      q1y_ph[3]    <= q1y_ph[2];
      satx_ph[3]   <= satx_ph[2];
      saty_ph[3]   <= saty_ph[2];
      edge_ph[2]   <= {e2_q, e1_q, e0_q};
      for (phase = 3; phase < NPHASE; phase = phase + 1) begin
        edge_ph[phase] <= edge_ph[phase-1];
      end
      grad_ph5 <= {gy_q, gx_q};
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        sd_ph[phase]    <= sd_ph[phase-1];
        dzero_ph[phase] <= dzero_ph[phase-1];
      end
    end
  end

  //--------------------------------------------------------------------------
  // q2 = q1 +- corr, then saturation and sign, shared by x and y
  //--------------------------------------------------------------------------

  localparam integer Q2_W = 42;
  localparam integer Q2_LOW = 21;

  reg [Q2_W-1:0] q2_a;
  reg [Q2_W-1:0] q2_b;
  reg            q2_sub;

  always @(*) begin
    if (pos == 4'd8) begin
      q2_a   = {2'b00, q1x_ph[3]};
      q2_b   = {8'd0, corr_x_q};
      q2_sub = rsign_x_q;
    end else begin
      q2_a   = {2'b00, q1y_ph[3]};
      q2_b   = {8'd0, corr_y_q};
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
  reg [Q2_W-1:0] q2_s2;

  always @(posedge clk) begin
    if (slot_tick) begin
      q2_low_s1  <= q2_low_sum[Q2_LOW-1:0];
      q2_cy_s1   <= q2_low_sum[Q2_LOW];
      q2_a_hi_s1 <= q2_a[Q2_W-1:Q2_LOW];
      q2_b_hi_s1 <= q2_addend[Q2_W-1:Q2_LOW];
      q2_s2      <= {q2_a_hi_s1 + q2_b_hi_s1 + {{(Q2_W - Q2_LOW - 1) {1'b0}}, q2_cy_s1}, q2_low_s1};
    end
  end

  reg grad_sat;
  reg grad_zero;
  reg grad_neg;

  always @(*) begin
    if (pos == 4'd10) begin
      grad_sat  = satx_ph[3];
      grad_zero = nzx_ph[3];
      grad_neg  = snx_ph[3] ^ sd_ph[3];
    end else begin
      grad_sat  = saty_ph[3];
      grad_zero = nzy_ph[3];
      grad_neg  = sny_ph[3] ^ sd_ph[3];
    end
  end

  localparam integer G_LOW = 20;

  wire [37:0] grad_mag = grad_zero ? 38'd0 :
                         (grad_sat || (|q2_s2[Q2_W-1:38])) ? GRAD_MAX : q2_s2[37:0];
  wire [38:0] grad_inv = {1'b0, grad_mag} ^ {39{grad_neg}};
  wire [G_LOW:0] grad_low_sum = {1'b0, grad_inv[G_LOW-1:0]} + {{G_LOW{1'b0}}, grad_neg};
  reg [G_LOW-1:0] grad_low_s1;
  reg grad_cy_s1;
  reg [38-G_LOW:0] grad_hi_s1;
  reg [38:0] grad_s2;

  always @(posedge clk) begin
    if (slot_tick) begin
      grad_low_s1 <= grad_low_sum[G_LOW-1:0];
      grad_cy_s1  <= grad_low_sum[G_LOW];
      grad_hi_s1  <= grad_inv[38:G_LOW];
      grad_s2     <= {grad_hi_s1 + {{(38 - G_LOW) {1'b0}}, grad_cy_s1}, grad_low_s1};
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
  // Lane schedule
  //--------------------------------------------------------------------------

  function automatic [17:0] limb_of(input [2:0] kind, input [43:0] value, input [1:0] limb,
                                    input split);
    begin
      case (kind)
        OK_SHORT:
        limb_of = !split ? value[17:0] :
                  limb[0] ? {{13{value[21]}}, value[21:17]} : {1'b0, value[16:0]};
        OK_DZ: limb_of = limb[0] ? {{10{value[24]}}, value[24:17]} : {1'b0, value[16:0]};
        OK_AREA:
        limb_of = (limb == 2'd0) ? {1'b0, value[16:0]} :
                  (limb == 2'd1) ? {1'b0, value[33:17]} : {8'd0, value[43:34]};
        OK_GRAD:
        limb_of = (limb == 2'd0) ? {1'b0, value[16:0]} :
                  (limb == 2'd1) ? {1'b0, value[33:17]} : {{13{value[38]}}, value[38:34]};
        OK_U17: limb_of = {1'b0, value[16:0]};
        default: limb_of = value[17:0];
      endcase
    end
  endfunction

  // Each lane's operation for the current slot. One slot of a large triangle expands
  // into up to four passes over its limbs, selected by the sub-slot.
  reg         op_on                                        [0:2];
  reg  [ 2:0] op_xk                                        [0:2];
  reg  [ 2:0] op_yk                                        [0:2];
  reg  [43:0] op_xv                                        [0:2];
  reg  [43:0] op_yv                                        [0:2];
  reg  [ 1:0] op_xb                                        [0:2];
  reg  [ 1:0] op_yb                                        [0:2];
  reg         op_tail                                      [0:2];
  reg         op_qf                                        [0:2];
  reg         op_ql                                        [0:2];
  reg         op_neg                                       [0:2];

  wire [43:0] ext_dx1_0 = {{22{dx1_ph[0][21]}}, dx1_ph[0]};
  wire [43:0] ext_dy1_0 = {{22{dy1_ph[0][21]}}, dy1_ph[0]};
  wire [43:0] ext_dx2_0 = {{22{dx2_ph[0][21]}}, dx2_ph[0]};
  wire [43:0] ext_dy2_0 = {{22{dy2_ph[0][21]}}, dy2_ph[0]};

  always @(*) begin
    // lane 0
    op_on[0]   = 1'b1;
    op_xk[0]   = OK_U17;
    op_yk[0]   = OK_U17;
    op_xv[0]   = 44'd0;
    op_yv[0]   = 44'd0;
    op_xb[0]   = 2'd0;
    op_yb[0]   = 2'd0;
    op_tail[0] = 1'b0;
    op_qf[0]   = 1'b1;
    op_ql[0]   = 1'b1;
    op_neg[0]  = 1'b0;
    case (pos)
      4'd0: begin
        op_xk[0] = OK_SHORT;
        op_yk[0] = OK_SHORT;
        op_xv[0] = ext_dx1_0;
        op_yv[0] = ext_dy2_0;
        op_ql[0] = 1'b0;
      end
      4'd1: begin
        op_xk[0]  = OK_SHORT;
        op_yk[0]  = OK_SHORT;
        op_xv[0]  = ext_dx2_0;
        op_yv[0]  = ext_dy1_0;
        op_qf[0]  = 1'b0;
        op_neg[0] = 1'b1;
      end
      4'd2: begin
        op_xv[0] = {27'd0, abn_mant};
        op_yv[0] = {27'd0, r1_ph[3]};
      end
      4'd3: begin
        op_xv[0] = {27'd0, abn_mant};
        op_yv[0] = {27'd0, r1_ph[3]};
      end
      4'd4: begin
        op_xv[0] = {27'd0, r0_q};
        op_yk[0] = OK_S18;
        op_yv[0] = {26'd0, err_q};
      end
      4'd5: begin
        op_xv[0]  = {27'd0, q1m_y_q};
        op_yk[0]  = OK_AREA;
        op_yv[0]  = area_ph[2];
        op_ql[0]  = 1'b0;
        op_neg[0] = 1'b1;
      end
      4'd6: begin
        op_xv[0]   = {27'd0, q1m_y_q};
        op_yk[0]   = OK_AREA;
        op_yv[0]   = area_ph[2];
        op_yb[0]   = 2'd1;
        op_tail[0] = 1'b1;
        op_qf[0]   = 1'b0;
        op_neg[0]  = 1'b1;
      end
      4'd7: begin
        op_xk[0]  = OK_SHORT;
        op_yk[0]  = OK_SHORT;
        op_xv[0]  = ext_dy2_0;
        op_yv[0]  = {{22{ax2_ph0[21]}}, ax2_ph0};
        op_ql[0]  = 1'b0;
        op_neg[0] = sd_ph[0];
      end
      4'd8: begin
        op_xk[0]  = OK_SHORT;
        op_yk[0]  = OK_SHORT;
        op_xv[0]  = ext_dx2_0;
        op_yv[0]  = {{22{ay2_ph0[21]}}, ay2_ph0};
        op_qf[0]  = 1'b0;
        op_neg[0] = !sd_ph[0];
      end
      4'd10: begin
        op_xv[0] = {27'd0, nh_x_q};
        op_yv[0] = {27'd0, r1_ph[1]};
      end
      4'd11: begin
        op_xv[0]  = {27'd0, mant_q};
        op_yv[0]  = {27'd0, r0_q};
        op_neg[0] = 1'b1;
      end
      default: op_on[0] = 1'b0;
    endcase

    // lane 1
    op_on[1]   = 1'b1;
    op_xk[1]   = OK_U17;
    op_yk[1]   = OK_U17;
    op_xv[1]   = 44'd0;
    op_yv[1]   = 44'd0;
    op_xb[1]   = 2'd0;
    op_yb[1]   = 2'd0;
    op_tail[1] = 1'b0;
    op_qf[1]   = 1'b1;
    op_ql[1]   = 1'b1;
    op_neg[1]  = 1'b0;
    case (pos)
      4'd0, 4'd1, 4'd2, 4'd3: begin
        op_xk[1]  = OK_DZ;
        op_yk[1]  = OK_SHORT;
        op_xv[1]  = pos[1] ? {{19{dz2_ph0[24]}}, dz2_ph0} : {{19{dz1_ph0[24]}}, dz1_ph0};
        op_yv[1]  = pos[1] ? ext_dy1_0 : ext_dy2_0;
        op_xb[1]  = {1'b0, pos[0]};
        op_qf[1]  = (pos == 4'd0);
        op_ql[1]  = (pos == 4'd3);
        op_neg[1] = pos[1];
      end
      4'd4: begin
        op_xv[1]  = {27'd0, q1m_x_q};
        op_yk[1]  = OK_AREA;
        op_yv[1]  = area_ph[2];
        op_ql[1]  = 1'b0;
        op_neg[1] = 1'b1;
      end
      4'd5: begin
        op_xv[1]   = {27'd0, q1m_x_q};
        op_yk[1]   = OK_AREA;
        op_yv[1]   = area_ph[2];
        op_yb[1]   = 2'd1;
        op_tail[1] = 1'b1;
        op_qf[1]   = 1'b0;
        op_neg[1]  = 1'b1;
      end
      4'd7: begin
        op_xk[1]  = OK_SHORT;
        op_yk[1]  = OK_SHORT;
        op_xv[1]  = {{22{ey0_ph[0][21]}}, ey0_ph[0]};
        op_yv[1]  = {{22{ax1_ph0[21]}}, ax1_ph0};
        op_ql[1]  = 1'b0;
        op_neg[1] = !sd_ph[0];
      end
      4'd8: begin
        op_xk[1]  = OK_SHORT;
        op_yk[1]  = OK_SHORT;
        op_xv[1]  = {{22{ex0_ph[0][21]}}, ex0_ph[0]};
        op_yv[1]  = {{22{ay1_ph0[21]}}, ay1_ph0};
        op_qf[1]  = 1'b0;
        op_neg[1] = sd_ph[0];
      end
      4'd10: begin
        op_xv[1] = {27'd0, nh_y_q};
        op_yv[1] = {27'd0, r1_ph[1]};
      end
      default: op_on[1] = 1'b0;
    endcase

    // lane 2
    op_on[2]   = 1'b1;
    op_xk[2]   = OK_SHORT;
    op_yk[2]   = OK_SHORT;
    op_xv[2]   = 44'd0;
    op_yv[2]   = 44'd0;
    op_xb[2]   = 2'd0;
    op_yb[2]   = 2'd0;
    op_tail[2] = 1'b0;
    op_qf[2]   = 1'b1;
    op_ql[2]   = 1'b1;
    op_neg[2]  = 1'b0;
    case (pos)
      4'd0: begin
        op_xv[2]  = {{22{dy1_ph[1][21]}}, dy1_ph[1]};
        op_yv[2]  = {{22{ax0_ph[1][21]}}, ax0_ph[1]};
        op_ql[2]  = 1'b0;
        op_neg[2] = !sd_ph[1];
      end
      4'd1: begin
        op_xv[2]  = {{22{dx1_ph[1][21]}}, dx1_ph[1]};
        op_yv[2]  = {{22{ay0_ph[1][21]}}, ay0_ph[1]};
        op_qf[2]  = 1'b0;
        op_neg[2] = sd_ph[1];
      end
      4'd2, 4'd3, 4'd4: begin
        op_xk[2] = OK_GRAD;
        op_xv[2] = {5'd0, gx_q};
        op_yv[2] = {{22{ax0_ph[4][21]}}, ax0_ph[4]};
        op_xb[2] = pos[1:0] - 2'd2;
        op_qf[2] = (pos == 4'd2);
        op_ql[2] = 1'b0;
      end
      4'd5, 4'd6, 4'd7: begin
        op_xk[2] = OK_GRAD;
        op_xv[2] = {5'd0, gy_q};
        op_yv[2] = {{22{ay0_ph[4][21]}}, ay0_ph[4]};
        op_xb[2] = (pos == 4'd5) ? 2'd0 : (pos == 4'd6) ? 2'd1 : 2'd2;
        op_qf[2] = 1'b0;
        op_ql[2] = (pos == 4'd7);
      end
      default: begin
        op_xk[2]  = OK_DZ;
        op_xv[2]  = pos[1] ? {{19{dz1_ph0[24]}}, dz1_ph0} : {{19{dz2_ph0[24]}}, dz2_ph0};
        op_yv[2]  = pos[1] ? ext_dx2_0 : ext_dx1_0;
        op_xb[2]  = {1'b0, pos[0]};
        op_qf[2]  = (pos == 4'd8);
        op_ql[2]  = (pos == 4'd11);
        op_neg[2] = pos[1];
      end
    endcase
  end

  // Phase of each lane's operation. An operation of an empty phase is not issued, because
  // a large triangle's results land earlier in slot time and must not be overwritten.
  reg [2:0] op_phase[0:2];

  always @(*) begin
    case (pos)
      4'd2, 4'd3: op_phase[0] = 3'd3;
      4'd4, 4'd10: op_phase[0] = 3'd1;
      4'd5, 4'd6: op_phase[0] = 3'd2;
      default: op_phase[0] = 3'd0;
    endcase
    case (pos)
      4'd4, 4'd5: op_phase[1] = 3'd2;
      4'd10: op_phase[1] = 3'd1;
      default: op_phase[1] = 3'd0;
    endcase
    case (pos)
      4'd0, 4'd1: op_phase[2] = 3'd1;
      4'd8, 4'd9, 4'd10, 4'd11: op_phase[2] = 3'd0;
      default: op_phase[2] = 3'd4;
    endcase
  end

  // limb expansion and lane instances
  reg  [63:0] lane_init     [0:2];
  wire [ 3:0] lane_acc_tag  [0:2];
  wire        lane_res_valid[0:2];
  wire [ 3:0] lane_res_tag  [0:2];
  wire [63:0] lane_res_value[0:2];

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      wire       x_split = mode_large && (op_xk[lane] == OK_SHORT);
      wire       y_split = mode_large && ((op_yk[lane] == OK_SHORT) || op_tail[lane]);
      wire       quad = x_split && y_split;
      wire [1:0] pass_last = quad ? 2'd3 : (x_split || y_split) ? 2'd1 : 2'd0;
      wire [1:0] x_limb = op_xb[lane] + (quad ? {1'b0, sub[1]} : x_split ? {1'b0, sub[0]} : 2'd0);
      wire [1:0] y_limb = op_yb[lane] + ((quad || y_split) ? {1'b0, sub[0]} : 2'd0);
      wire       pass_on = op_on[lane] && ph_valid[op_phase[lane]] && adv && (sub <= pass_last);

      tn_setup_lane #(
          .TAG_W(4)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (adv),
          .op_valid (pass_on),
          .op_x     (limb_of(op_xk[lane], op_xv[lane], x_limb, mode_large)),
          .op_y     (limb_of(op_yk[lane], op_yv[lane], y_limb, mode_large)),
          .op_first (op_qf[lane] && (sub == 2'd0)),
          .op_last  (op_ql[lane] && (sub == pass_last)),
          .op_neg   (op_neg[lane]),
          .op_shift (x_limb + y_limb),
          .op_tag   (pos),
          .acc_tag  (lane_acc_tag[lane]),
          .acc_init (lane_init[lane]),
          .res_valid(lane_res_valid[lane]),
          .res_tag  (lane_res_tag[lane]),
          .res_value(lane_res_value[lane])
      );
    end
  endgenerate

  // accumulator start values
  always @(*) begin
    case (lane_acc_tag[0])
      4'd4:    lane_init[0] = {22'd0, r0_q, 25'd0};
      4'd5:    lane_init[0] = ninit_y_q;
      4'd7:    lane_init[0] = {64{bias1_q}};
      4'd11:   lane_init[0] = INIT_RECIP;
      default: lane_init[0] = 64'd0;
    endcase
    case (lane_acc_tag[1])
      4'd4:    lane_init[1] = ninit_x_q;
      4'd7:    lane_init[1] = {64{bias0_q}};
      default: lane_init[1] = 64'd0;
    endcase
    case (lane_acc_tag[2])
      4'd0:    lane_init[2] = {64{bias2_q}};
      4'd2:    lane_init[2] = {17'd0, z0_ph[4], 23'd0};
      default: lane_init[2] = 64'd0;
    endcase
  end

  // results
  always @(posedge clk) begin
    if (adv && lane_res_valid[0]) begin
      case (lane_res_tag[0])
        4'd1: area_q <= lane_res_value[0][44:0];
        4'd2: th_r1_x_q <= lane_res_value[0][33:0];
        4'd3: th_r1_y_q <= lane_res_value[0][33:0];
        4'd4: r1_raw_q <= lane_res_value[0][42:25];
        4'd6: resid_y_q <= lane_res_value[0][47:0];
        4'd8: e1_q <= lane_res_value[0][44:0];
        4'd10: q1_raw_x_q <= lane_res_value[0][33:17];
        default: err_q <= lane_res_value[0][25:8];
      endcase
    end
    if (adv && lane_res_valid[1]) begin
      case (lane_res_tag[1])
        4'd3: nx_q <= lane_res_value[1][47:0];
        4'd5: resid_x_q <= lane_res_value[1][47:0];
        4'd8: e0_q <= lane_res_value[1][44:0];
        default: q1_raw_y_q <= lane_res_value[1][33:17];
      endcase
    end
    if (adv && lane_res_valid[2]) begin
      case (lane_res_tag[2])
        4'd1: e2_q <= lane_res_value[2][44:0];
        4'd7: za_q <= lane_res_value[2][62:5];
        default: ny_q <= lane_res_value[2][47:0];
      endcase
    end
  end

  //--------------------------------------------------------------------------
  // Record
  //--------------------------------------------------------------------------

  function automatic [21:0] orient(input [21:0] value, input negate);
    begin
      orient = negate ? -value : value;
    end
  endfunction

  wire         sd5 = sd_ph[LAST_PHASE];
  wire [ 47:0] box5 = box_ph[LAST_PHASE];
  wire [511:0] record;

  assign record[TN_REC_E0+:TN_EDGE_W]        = edge_ph[LAST_PHASE][44:0];
  assign record[TN_REC_E1+:TN_EDGE_W]        = edge_ph[LAST_PHASE][89:45];
  assign record[TN_REC_E2+:TN_EDGE_W]        = edge_ph[LAST_PHASE][134:90];
  assign record[TN_REC_A0+:TN_DELTA_W]       = orient(ey0_ph[LAST_PHASE], !sd5);
  assign record[TN_REC_B0+:TN_DELTA_W]       = orient(ex0_ph[LAST_PHASE], sd5);
  assign record[TN_REC_A1+:TN_DELTA_W]       = orient(dy2_ph[LAST_PHASE], sd5);
  assign record[TN_REC_B1+:TN_DELTA_W]       = orient(dx2_ph[LAST_PHASE], !sd5);
  assign record[TN_REC_A2+:TN_DELTA_W]       = orient(dy1_ph[LAST_PHASE], !sd5);
  assign record[TN_REC_B2+:TN_DELTA_W]       = orient(dx1_ph[LAST_PHASE], sd5);
  assign record[TN_REC_ZA+:TN_ZP_W]          = za_q;
  assign record[TN_REC_GX+:TN_GRAD_W]        = grad_ph5[38:0];
  assign record[TN_REC_GY+:TN_GRAD_W]        = grad_ph5[77:39];
  assign record[TN_REC_XMIN+:TN_PIX_W]       = box5[11:0];
  assign record[TN_REC_YMIN+:TN_PIX_W]       = box5[23:12];
  assign record[TN_REC_XMAX+:TN_PIX_W]       = box5[35:24];
  assign record[TN_REC_YMAX+:TN_PIX_W]       = box5[47:36];
  assign record[TN_REC_HANDLE+:TN_HANDLE_W]  = handle_ph[LAST_PHASE];
  assign record[TN_REC_FACING]               = facing_ph[LAST_PHASE];
  assign record[TN_RECORD_W-1:TN_REC_USED_W] = {(TN_RECORD_W - TN_REC_USED_W) {1'b0}};

  wire out_eof = ph_eof[LAST_PHASE];
  wire out_culled = !out_eof && dzero_ph[LAST_PHASE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      cull_pulse <= 1'b0;
    end else begin
      cull_pulse <= out_tick && out_culled;
      if (out_tick && !out_culled) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_tick) begin
      out_kind   <= out_eof ? TN_BIN_EOF : TN_BIN_TRI;
      out_record <= out_eof ? {TN_RECORD_W{1'b0}} : record;
      out_slot   <= slot_ph[LAST_PHASE];
      cull_slot  <= slot_ph[LAST_PHASE];
    end
  end

endmodule
