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

  //--------------------------------------------------------------------------
  // Slot counter and phase valids
  //--------------------------------------------------------------------------

  reg [3:0] pos;
  reg [1:0] sub;
  reg [NPHASE-1:0] ph_valid;
  reg [NPHASE-1:0] ph_eof;
  reg [NPHASE-1:0] ph_large;

  wire mode_large = |(ph_valid & ph_large);
  // The record leaves at slot 2 of the last window, after the rounding step has settled
  // the gradients and the anchor depth.
  wire out_due = ph_valid[LAST_PHASE] && (pos == 4'd2);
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
  reg     [47:0] box_ph   [0:LAST_PHASE];
  reg     [31:0] handle_ph[0:LAST_PHASE];
  reg            facing_ph[0:LAST_PHASE];
  reg     [ 1:0] slot_ph  [0:LAST_PHASE];
  reg     [21:0] ax0_ph   [         0:4];
  reg     [21:0] ay0_ph   [         0:4];
  reg     [23:0] z0_ph    [         0:4];
  reg     [21:0] ax1_ph0;
  reg     [21:0] ay1_ph0;
  reg     [24:0] dz1_ph0;
  reg     [24:0] dz2_ph0;
  reg     [21:0] ex0_ph0;
  reg     [21:0] ey0_ph0;

  integer        phase;

  // issue data, carried to the end
  always @(posedge clk) begin
    if (boundary) begin
      dx1_ph[0]    <= iss_dx1;
      dy1_ph[0]    <= iss_dy1;
      dx2_ph[0]    <= iss_dx2;
      dy2_ph[0]    <= iss_dy2;
      box_ph[0]    <= iss_box;
      handle_ph[0] <= iss_handle;
      facing_ph[0] <= iss_facing;
      slot_ph[0]   <= iss_slot;
      ax0_ph[0]    <= iss_ax0;
      ay0_ph[0]    <= iss_ay0;
      z0_ph[0]     <= iss_z0;
      ax1_ph0      <= iss_ax1;
      ay1_ph0      <= iss_ay1;
      dz1_ph0      <= iss_dz1;
      dz2_ph0      <= iss_dz2;
      ex0_ph0      <= iss_ex0;
      ey0_ph0      <= iss_ey0;
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        dx1_ph[phase]    <= dx1_ph[phase-1];
        dy1_ph[phase]    <= dy1_ph[phase-1];
        dx2_ph[phase]    <= dx2_ph[phase-1];
        dy2_ph[phase]    <= dy2_ph[phase-1];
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
  // Gradient path and lane schedule
  //--------------------------------------------------------------------------

  wire [         44:0] area_q;
  wire [         47:0] nx_q;
  wire [         47:0] ny_q;
  wire [         44:0] e0_q;
  wire [         44:0] e1_q;
  wire [         47:0] fix_x_q;
  wire [         47:0] fix_y_q;
  wire [         44:0] e2_q;
  wire [         17:0] r1_raw_q;
  wire [         16:0] q1_raw_x_q;
  wire [         16:0] q1_raw_y_q;
  wire [         47:0] resid_x_q;
  wire [         47:0] resid_y_q;
  wire [         33:0] th_r1_x_q;
  wire [         33:0] th_r1_y_q;
  wire [         47:0] za_q;

  wire [         16:0] abn_mant;
  wire [         16:0] mant_q;
  wire [         16:0] r0_q;
  wire [         16:0] r1_ph1;
  wire [         16:0] r1_ph3;
  wire [         16:0] nh_x_q;
  wire [         16:0] nh_y_q;
  wire [         16:0] q1m_x_q;
  wire [         16:0] q1m_y_q;
  wire [         43:0] area_ph2;
  wire [         43:0] area_ph3;
  wire [         63:0] ninit_x_q;
  wire [         63:0] ninit_y_q;
  wire                 bias0_q;
  wire                 bias2_q;
  wire [         47:0] gx_q;
  wire [         47:0] gy_q;
  wire [         47:0] r1x_q;
  wire [         47:0] r1y_q;
  wire [         17:0] fix_x_op;
  wire                 fix_x_neg;
  wire [         17:0] fix_y_op;
  wire                 fix_y_neg;
  wire                 fix_on_x3;
  wire                 fix_on_y3;
  wire                 neg_x3;
  wire                 neg_y3;
  wire [  TN_ZP_W-1:0] rec_za;
  wire [TN_GRAD_W-1:0] rec_gx;
  wire [TN_GRAD_W-1:0] rec_gy;
  wire                 sd_ph0;
  wire                 sd_ph1;
  wire                 sd_ph5;
  wire                 dzero_ph5;

  tn_setup_grad u_grad (
      .clk       (clk),
      .rst_n     (rst_n),
      .pos       (pos),
      .slot_tick (slot_tick),
      .boundary  (boundary),
      .ph_valid2 (ph_valid[2]),
      .ph_eof2   (ph_eof[2]),
      .dx1_ph0   (dx1_ph[0]),
      .dy1_ph0   (dy1_ph[0]),
      .dx2_ph0   (dx2_ph[0]),
      .dy2_ph0   (dy2_ph[0]),
      .ex0_ph0   (ex0_ph0),
      .ey0_ph0   (ey0_ph0),
      .area_q    (area_q),
      .nx_q      (nx_q),
      .ny_q      (ny_q),
      .r1_raw_q  (r1_raw_q),
      .q1_raw_x_q(q1_raw_x_q),
      .q1_raw_y_q(q1_raw_y_q),
      .resid_x_q (resid_x_q),
      .resid_y_q (resid_y_q),
      .th_r1_x_q (th_r1_x_q),
      .th_r1_y_q (th_r1_y_q),
      .e0_q      (e0_q),
      .e2_q      (e2_q),
      .abn_mant  (abn_mant),
      .mant_q    (mant_q),
      .r0_q      (r0_q),
      .r1_ph1    (r1_ph1),
      .r1_ph3    (r1_ph3),
      .nh_x_q    (nh_x_q),
      .nh_y_q    (nh_y_q),
      .q1m_x_q   (q1m_x_q),
      .q1m_y_q   (q1m_y_q),
      .area_ph2  (area_ph2),
      .area_ph3  (area_ph3),
      .ninit_x_q (ninit_x_q),
      .ninit_y_q (ninit_y_q),
      .bias0_q   (bias0_q),
      .bias2_q   (bias2_q),
      .gx_q      (gx_q),
      .gy_q      (gy_q),
      .r1x_q     (r1x_q),
      .r1y_q     (r1y_q),
      .fix_x_op  (fix_x_op),
      .fix_x_neg (fix_x_neg),
      .fix_y_op  (fix_y_op),
      .fix_y_neg (fix_y_neg),
      .e1_q      (e1_q),
      .fix_on_x3 (fix_on_x3),
      .fix_on_y3 (fix_on_y3),
      .neg_x3    (neg_x3),
      .neg_y3    (neg_y3),
      .sd_ph0    (sd_ph0),
      .sd_ph1    (sd_ph1),
      .sd_ph5    (sd_ph5),
      .dzero_ph5 (dzero_ph5)
  );

  tn_setup_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .pos       (pos),
      .sub       (sub),
      .adv       (adv),
      .mode_large(mode_large),
      .ph_valid  (ph_valid),
      .dx1_ph0   (dx1_ph[0]),
      .dy1_ph0   (dy1_ph[0]),
      .dx2_ph0   (dx2_ph[0]),
      .dy2_ph0   (dy2_ph[0]),
      .ex0_ph0   (ex0_ph0),
      .ey0_ph0   (ey0_ph0),
      .ax1_ph0   (ax1_ph0),
      .ay1_ph0   (ay1_ph0),
      .dz1_ph0   (dz1_ph0),
      .dz2_ph0   (dz2_ph0),
      .dx1_ph1   (dx1_ph[1]),
      .dy1_ph1   (dy1_ph[1]),
      .ax0_ph1   (ax0_ph[1]),
      .ay0_ph1   (ay0_ph[1]),
      .ax0_ph4   (ax0_ph[4]),
      .ay0_ph4   (ay0_ph[4]),
      .z0_ph4    (z0_ph[4]),
      .sd_ph0    (sd_ph0),
      .sd_ph1    (sd_ph1),
      .abn_mant  (abn_mant),
      .mant_q    (mant_q),
      .r0_q      (r0_q),
      .r1_ph1    (r1_ph1),
      .r1_ph3    (r1_ph3),
      .nh_x_q    (nh_x_q),
      .nh_y_q    (nh_y_q),
      .q1m_x_q   (q1m_x_q),
      .q1m_y_q   (q1m_y_q),
      .area_ph2  (area_ph2),
      .area_ph3  (area_ph3),
      .ninit_x_q (ninit_x_q),
      .ninit_y_q (ninit_y_q),
      .bias0_q   (bias0_q),
      .bias2_q   (bias2_q),
      .gx_q      (gx_q),
      .gy_q      (gy_q),
      .r1x_q     (r1x_q),
      .r1y_q     (r1y_q),
      .fix_x_op  (fix_x_op),
      .fix_x_neg (fix_x_neg),
      .fix_y_op  (fix_y_op),
      .fix_y_neg (fix_y_neg),
      .area_q    (area_q),
      .nx_q      (nx_q),
      .ny_q      (ny_q),
      .e0_q      (e0_q),
      .e2_q      (e2_q),
      .r1_raw_q  (r1_raw_q),
      .q1_raw_x_q(q1_raw_x_q),
      .q1_raw_y_q(q1_raw_y_q),
      .resid_x_q (resid_x_q),
      .resid_y_q (resid_y_q),
      .th_r1_x_q (th_r1_x_q),
      .th_r1_y_q (th_r1_y_q),
      .fix_x_q   (fix_x_q),
      .fix_y_q   (fix_y_q),
      .za_q      (za_q)
  );

  tn_setup_round u_round (
      .clk      (clk),
      .pos      (pos),
      .slot_tick(slot_tick),
      .boundary (boundary),
      .fix_on_x3(fix_on_x3),
      .fix_on_y3(fix_on_y3),
      .neg_x3   (neg_x3),
      .neg_y3   (neg_y3),
      .area_ph3 (area_ph3),
      .fix_x_q  (fix_x_q),
      .fix_y_q  (fix_y_q),
      .ax0_ph4  (ax0_ph[4]),
      .ay0_ph4  (ay0_ph[4]),
      .gx_q     (gx_q[TN_GRAD_W-1:0]),
      .gy_q     (gy_q[TN_GRAD_W-1:0]),
      .za_q     (za_q),
      .rec_za   (rec_za),
      .rec_gx   (rec_gx),
      .rec_gy   (rec_gy)
  );

  // edge values wait for the record
  reg [134:0] edge_ph[2:LAST_PHASE];

  always @(posedge clk) begin
    if (boundary) begin
      edge_ph[2] <= {e2_q, e1_q, e0_q};
      for (phase = 3; phase < NPHASE; phase = phase + 1) begin
        edge_ph[phase] <= edge_ph[phase-1];
      end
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

  // edge 0 coefficients from the other two edges' deltas, oriented in the same subtract
  function automatic [21:0] delta_between(input [21:0] a, input [21:0] b, input swap);
    begin
      delta_between = swap ? b - a : a - b;
    end
  endfunction

  wire         sd5 = sd_ph5;
  wire [ 47:0] box5 = box_ph[LAST_PHASE];
  wire [511:0] record;

  assign record[TN_REC_E0+:TN_EDGE_W] = edge_ph[LAST_PHASE][44:0];
  assign record[TN_REC_E1+:TN_EDGE_W] = edge_ph[LAST_PHASE][89:45];
  assign record[TN_REC_E2+:TN_EDGE_W] = edge_ph[LAST_PHASE][134:90];
  assign record[TN_REC_A0+:TN_DELTA_W] = delta_between(
      dy2_ph[LAST_PHASE], dy1_ph[LAST_PHASE], !sd5
  );
  assign record[TN_REC_B0+:TN_DELTA_W] = delta_between(dx2_ph[LAST_PHASE], dx1_ph[LAST_PHASE], sd5);
  assign record[TN_REC_A1+:TN_DELTA_W] = orient(dy2_ph[LAST_PHASE], sd5);
  assign record[TN_REC_B1+:TN_DELTA_W] = orient(dx2_ph[LAST_PHASE], !sd5);
  assign record[TN_REC_A2+:TN_DELTA_W] = orient(dy1_ph[LAST_PHASE], !sd5);
  assign record[TN_REC_B2+:TN_DELTA_W] = orient(dx1_ph[LAST_PHASE], sd5);
  assign record[TN_REC_ZA+:TN_ZP_W] = rec_za;
  assign record[TN_REC_GX+:TN_GRAD_W] = rec_gx;
  assign record[TN_REC_GY+:TN_GRAD_W] = rec_gy;
  assign record[TN_REC_XMIN-1:TN_REC_PLANE_END] = {(TN_REC_XMIN - TN_REC_PLANE_END) {1'b0}};
  assign record[TN_REC_XMIN+:TN_PIX_W] = box5[11:0];
  assign record[TN_REC_YMIN+:TN_PIX_W] = box5[23:12];
  assign record[TN_REC_XMAX+:TN_PIX_W] = box5[35:24];
  assign record[TN_REC_YMAX+:TN_PIX_W] = box5[47:36];
  assign record[TN_REC_HANDLE+:TN_HANDLE_W] = handle_ph[LAST_PHASE];
  assign record[TN_REC_FACING] = facing_ph[LAST_PHASE];
  assign record[TN_RECORD_W-1:TN_REC_USED_W] = {(TN_RECORD_W - TN_REC_USED_W) {1'b0}};

  wire out_eof = ph_eof[LAST_PHASE];
  wire out_culled = !out_eof && dzero_ph5;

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
