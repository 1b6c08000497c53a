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

  reg [3:0] su_pos_q;
  reg [1:0] su_sub_q;
  reg [NPHASE-1:0] su_valid_ph;
  reg [NPHASE-1:0] su_eof_ph;
  reg [NPHASE-1:0] su_large_ph;

  wire su_large_mode = |(su_valid_ph & su_large_ph);
  // The record leaves at slot 2 of the last window, after the rounding step has settled
  // the gradients and the anchor depth.
  wire su_out_due = su_valid_ph[LAST_PHASE] && (su_pos_q == 4'd2);
  wire su_hold = out_valid && su_out_due;
  wire su_adv = !su_hold;
  wire su_slot_tick = su_adv && (!su_large_mode || (su_sub_q == 2'd3));
  wire su_boundary = su_slot_tick && (su_pos_q == LAST_POS);
  wire su_out_tick = su_slot_tick && su_out_due;

  assign iss_take = su_boundary && iss_valid && (iss_large ? ~|su_valid_ph : !su_large_mode);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_pos_q <= 4'd0;
      su_sub_q <= 2'd0;
    end else if (su_adv) begin
      su_sub_q <= su_large_mode ? su_sub_q + 2'd1 : 2'd0;
      if (su_slot_tick) begin
        su_pos_q <= (su_pos_q == LAST_POS) ? 4'd0 : su_pos_q + 4'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_valid_ph <= {NPHASE{1'b0}};
      su_eof_ph   <= {NPHASE{1'b0}};
      su_large_ph <= {NPHASE{1'b0}};
    end else if (su_boundary) begin
      su_valid_ph <= {su_valid_ph[NPHASE-2:0], iss_take};
      su_eof_ph   <= {su_eof_ph[NPHASE-2:0], iss_eof};
      su_large_ph <= {su_large_ph[NPHASE-2:0], iss_large};
    end else if (su_out_tick) begin
      su_valid_ph[LAST_PHASE] <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Phase banks
  //--------------------------------------------------------------------------

  reg     [21:0] su_dx1_ph   [0:LAST_PHASE];
  reg     [21:0] su_dy1_ph   [0:LAST_PHASE];
  reg     [21:0] su_dx2_ph   [0:LAST_PHASE];
  reg     [21:0] su_dy2_ph   [0:LAST_PHASE];
  reg     [47:0] su_box_ph   [0:LAST_PHASE];
  reg     [31:0] su_handle_ph[0:LAST_PHASE];
  reg            su_facing_ph[0:LAST_PHASE];
  reg     [ 1:0] su_slot_ph  [0:LAST_PHASE];
  reg     [21:0] su_ax0_ph   [         0:4];
  reg     [21:0] su_ay0_ph   [         0:4];
  reg     [23:0] su_z0_ph    [         0:4];
  reg     [21:0] su_ax1_ph0;
  reg     [21:0] su_ay1_ph0;
  reg     [24:0] su_dz1_ph0;
  reg     [24:0] su_dz2_ph0;
  reg     [21:0] su_ex0_ph0;
  reg     [21:0] su_ey0_ph0;

  integer        phase;

  // issue data, carried to the end
  always @(posedge clk) begin
    if (su_boundary) begin
      su_dx1_ph[0]    <= iss_dx1;
      su_dy1_ph[0]    <= iss_dy1;
      su_dx2_ph[0]    <= iss_dx2;
      su_dy2_ph[0]    <= iss_dy2;
      su_box_ph[0]    <= iss_box;
      su_handle_ph[0] <= iss_handle;
      su_facing_ph[0] <= iss_facing;
      su_slot_ph[0]   <= iss_slot;
      su_ax0_ph[0]    <= iss_ax0;
      su_ay0_ph[0]    <= iss_ay0;
      su_z0_ph[0]     <= iss_z0;
      su_ax1_ph0      <= iss_ax1;
      su_ay1_ph0      <= iss_ay1;
      su_dz1_ph0      <= iss_dz1;
      su_dz2_ph0      <= iss_dz2;
      su_ex0_ph0      <= iss_ex0;
      su_ey0_ph0      <= iss_ey0;
      for (phase = 1; phase < NPHASE; phase = phase + 1) begin
        su_dx1_ph[phase]    <= su_dx1_ph[phase-1];
        su_dy1_ph[phase]    <= su_dy1_ph[phase-1];
        su_dx2_ph[phase]    <= su_dx2_ph[phase-1];
        su_dy2_ph[phase]    <= su_dy2_ph[phase-1];
        su_box_ph[phase]    <= su_box_ph[phase-1];
        su_handle_ph[phase] <= su_handle_ph[phase-1];
        su_facing_ph[phase] <= su_facing_ph[phase-1];
        su_slot_ph[phase]   <= su_slot_ph[phase-1];
      end
      for (phase = 1; phase < 5; phase = phase + 1) begin
        su_ax0_ph[phase] <= su_ax0_ph[phase-1];
        su_ay0_ph[phase] <= su_ay0_ph[phase-1];
        su_z0_ph[phase]  <= su_z0_ph[phase-1];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Gradient path and lane schedule
  //--------------------------------------------------------------------------

  wire [         44:0] su_area_q;
  wire [         47:0] su_nx_q;
  wire [         47:0] su_ny_q;
  wire [         44:0] su_e0_q;
  wire [         44:0] su_e1_q;
  wire [         47:0] su_fix_x_q;
  wire [         47:0] su_fix_y_q;
  wire [         44:0] su_e2_q;
  wire [         17:0] su_r1_raw_q;
  wire [         16:0] su_q1_raw_x_q;
  wire [         16:0] su_q1_raw_y_q;
  wire [         47:0] su_resid_x_q;
  wire [         47:0] su_resid_y_q;
  wire [         33:0] su_th_r1_x_q;
  wire [         33:0] su_th_r1_y_q;
  wire [         47:0] su_za_q;

  wire [         16:0] su_abn_mant_s4;
  wire [         16:0] su_mant_q;
  wire [         16:0] su_r0_q;
  wire [         16:0] su_r1_ph1;
  wire [         16:0] su_r1_ph3;
  wire [         16:0] su_nh_x_q;
  wire [         16:0] su_nh_y_q;
  wire [         16:0] su_q1m_x_q;
  wire [         16:0] su_q1m_y_q;
  wire [         43:0] su_area_ph2;
  wire [         43:0] su_area_ph3;
  wire [         63:0] su_ninit_x_q;
  wire [         63:0] su_ninit_y_q;
  wire                 su_bias0_q;
  wire                 su_bias2_q;
  wire [         47:0] su_gx_q;
  wire [         47:0] su_gy_q;
  wire [         47:0] su_r1x_q;
  wire [         47:0] su_r1y_q;
  wire [         17:0] su_fix_x_op;
  wire                 su_fix_x_neg;
  wire [         17:0] su_fix_y_op;
  wire                 su_fix_y_neg;
  wire                 su_fix_on_x_ph3;
  wire                 su_fix_on_y_ph3;
  wire                 su_neg_x_ph3;
  wire                 su_neg_y_ph3;
  wire [  TN_ZP_W-1:0] su_rec_za;
  wire [TN_GRAD_W-1:0] su_rec_gx;
  wire [TN_GRAD_W-1:0] su_rec_gy;
  wire                 su_sd_ph0;
  wire                 su_sd_ph1;
  wire                 su_sd_ph5;
  wire                 su_dzero_ph5;

  tn_setup_grad u_grad (
      .clk            (clk),
      .rst_n          (rst_n),
      .su_pos_q       (su_pos_q),
      .su_slot_tick   (su_slot_tick),
      .su_boundary    (su_boundary),
      .su_valid_ph2   (su_valid_ph[2]),
      .su_eof_ph2     (su_eof_ph[2]),
      .su_dx1_ph0     (su_dx1_ph[0]),
      .su_dy1_ph0     (su_dy1_ph[0]),
      .su_dx2_ph0     (su_dx2_ph[0]),
      .su_dy2_ph0     (su_dy2_ph[0]),
      .su_ex0_ph0     (su_ex0_ph0),
      .su_ey0_ph0     (su_ey0_ph0),
      .su_area_q      (su_area_q),
      .su_nx_q        (su_nx_q),
      .su_ny_q        (su_ny_q),
      .su_r1_raw_q    (su_r1_raw_q),
      .su_q1_raw_x_q  (su_q1_raw_x_q),
      .su_q1_raw_y_q  (su_q1_raw_y_q),
      .su_resid_x_q   (su_resid_x_q),
      .su_resid_y_q   (su_resid_y_q),
      .su_th_r1_x_q   (su_th_r1_x_q),
      .su_th_r1_y_q   (su_th_r1_y_q),
      .su_e0_q        (su_e0_q),
      .su_e2_q        (su_e2_q),
      .su_abn_mant_s4 (su_abn_mant_s4),
      .su_mant_q      (su_mant_q),
      .su_r0_q        (su_r0_q),
      .su_r1_ph1      (su_r1_ph1),
      .su_r1_ph3      (su_r1_ph3),
      .su_nh_x_q      (su_nh_x_q),
      .su_nh_y_q      (su_nh_y_q),
      .su_q1m_x_q     (su_q1m_x_q),
      .su_q1m_y_q     (su_q1m_y_q),
      .su_area_ph2    (su_area_ph2),
      .su_area_ph3    (su_area_ph3),
      .su_ninit_x_q   (su_ninit_x_q),
      .su_ninit_y_q   (su_ninit_y_q),
      .su_bias0_q     (su_bias0_q),
      .su_bias2_q     (su_bias2_q),
      .su_gx_q        (su_gx_q),
      .su_gy_q        (su_gy_q),
      .su_r1x_q       (su_r1x_q),
      .su_r1y_q       (su_r1y_q),
      .su_fix_x_op    (su_fix_x_op),
      .su_fix_x_neg   (su_fix_x_neg),
      .su_fix_y_op    (su_fix_y_op),
      .su_fix_y_neg   (su_fix_y_neg),
      .su_e1_q        (su_e1_q),
      .su_fix_on_x_ph3(su_fix_on_x_ph3),
      .su_fix_on_y_ph3(su_fix_on_y_ph3),
      .su_neg_x_ph3   (su_neg_x_ph3),
      .su_neg_y_ph3   (su_neg_y_ph3),
      .su_sd_ph0      (su_sd_ph0),
      .su_sd_ph1      (su_sd_ph1),
      .su_sd_ph5      (su_sd_ph5),
      .su_dzero_ph5   (su_dzero_ph5)
  );

  tn_setup_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .su_pos_q      (su_pos_q),
      .su_sub_q      (su_sub_q),
      .su_adv        (su_adv),
      .su_large_mode (su_large_mode),
      .su_valid_ph   (su_valid_ph),
      .su_dx1_ph0    (su_dx1_ph[0]),
      .su_dy1_ph0    (su_dy1_ph[0]),
      .su_dx2_ph0    (su_dx2_ph[0]),
      .su_dy2_ph0    (su_dy2_ph[0]),
      .su_ex0_ph0    (su_ex0_ph0),
      .su_ey0_ph0    (su_ey0_ph0),
      .su_ax1_ph0    (su_ax1_ph0),
      .su_ay1_ph0    (su_ay1_ph0),
      .su_dz1_ph0    (su_dz1_ph0),
      .su_dz2_ph0    (su_dz2_ph0),
      .su_dx1_ph1    (su_dx1_ph[1]),
      .su_dy1_ph1    (su_dy1_ph[1]),
      .su_ax0_ph1    (su_ax0_ph[1]),
      .su_ay0_ph1    (su_ay0_ph[1]),
      .su_ax0_ph4    (su_ax0_ph[4]),
      .su_ay0_ph4    (su_ay0_ph[4]),
      .su_z0_ph4     (su_z0_ph[4]),
      .su_sd_ph0     (su_sd_ph0),
      .su_sd_ph1     (su_sd_ph1),
      .su_abn_mant_s4(su_abn_mant_s4),
      .su_mant_q     (su_mant_q),
      .su_r0_q       (su_r0_q),
      .su_r1_ph1     (su_r1_ph1),
      .su_r1_ph3     (su_r1_ph3),
      .su_nh_x_q     (su_nh_x_q),
      .su_nh_y_q     (su_nh_y_q),
      .su_q1m_x_q    (su_q1m_x_q),
      .su_q1m_y_q    (su_q1m_y_q),
      .su_area_ph2   (su_area_ph2),
      .su_area_ph3   (su_area_ph3),
      .su_ninit_x_q  (su_ninit_x_q),
      .su_ninit_y_q  (su_ninit_y_q),
      .su_bias0_q    (su_bias0_q),
      .su_bias2_q    (su_bias2_q),
      .su_gx_q       (su_gx_q),
      .su_gy_q       (su_gy_q),
      .su_r1x_q      (su_r1x_q),
      .su_r1y_q      (su_r1y_q),
      .su_fix_x_op   (su_fix_x_op),
      .su_fix_x_neg  (su_fix_x_neg),
      .su_fix_y_op   (su_fix_y_op),
      .su_fix_y_neg  (su_fix_y_neg),
      .su_area_q     (su_area_q),
      .su_nx_q       (su_nx_q),
      .su_ny_q       (su_ny_q),
      .su_e0_q       (su_e0_q),
      .su_e2_q       (su_e2_q),
      .su_r1_raw_q   (su_r1_raw_q),
      .su_q1_raw_x_q (su_q1_raw_x_q),
      .su_q1_raw_y_q (su_q1_raw_y_q),
      .su_resid_x_q  (su_resid_x_q),
      .su_resid_y_q  (su_resid_y_q),
      .su_th_r1_x_q  (su_th_r1_x_q),
      .su_th_r1_y_q  (su_th_r1_y_q),
      .su_fix_x_q    (su_fix_x_q),
      .su_fix_y_q    (su_fix_y_q),
      .su_za_q       (su_za_q)
  );

  tn_setup_round u_round (
      .clk            (clk),
      .su_pos_q       (su_pos_q),
      .su_slot_tick   (su_slot_tick),
      .su_boundary    (su_boundary),
      .su_fix_on_x_ph3(su_fix_on_x_ph3),
      .su_fix_on_y_ph3(su_fix_on_y_ph3),
      .su_neg_x_ph3   (su_neg_x_ph3),
      .su_neg_y_ph3   (su_neg_y_ph3),
      .su_area_ph3    (su_area_ph3),
      .su_fix_x_q     (su_fix_x_q),
      .su_fix_y_q     (su_fix_y_q),
      .su_ax0_ph4     (su_ax0_ph[4]),
      .su_ay0_ph4     (su_ay0_ph[4]),
      .su_gx_q        (su_gx_q[TN_GRAD_W-1:0]),
      .su_gy_q        (su_gy_q[TN_GRAD_W-1:0]),
      .su_za_q        (su_za_q),
      .su_rec_za      (su_rec_za),
      .su_rec_gx      (su_rec_gx),
      .su_rec_gy      (su_rec_gy)
  );

  // edge values wait for the record
  reg [134:0] su_edge_ph[2:LAST_PHASE];

  always @(posedge clk) begin
    if (su_boundary) begin
      su_edge_ph[2] <= {su_e2_q, su_e1_q, su_e0_q};
      for (phase = 3; phase < NPHASE; phase = phase + 1) begin
        su_edge_ph[phase] <= su_edge_ph[phase-1];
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

  wire [ 47:0] su_box_ph5 = su_box_ph[LAST_PHASE];
  wire [511:0] su_record;

  assign su_record[TN_REC_E0+:TN_EDGE_W] = su_edge_ph[LAST_PHASE][44:0];
  assign su_record[TN_REC_E1+:TN_EDGE_W] = su_edge_ph[LAST_PHASE][89:45];
  assign su_record[TN_REC_E2+:TN_EDGE_W] = su_edge_ph[LAST_PHASE][134:90];
  assign su_record[TN_REC_A0+:TN_DELTA_W] = delta_between(
      su_dy2_ph[LAST_PHASE], su_dy1_ph[LAST_PHASE], !su_sd_ph5
  );
  assign su_record[TN_REC_B0+:TN_DELTA_W] = delta_between(
      su_dx2_ph[LAST_PHASE], su_dx1_ph[LAST_PHASE], su_sd_ph5
  );
  assign su_record[TN_REC_A1+:TN_DELTA_W] = orient(su_dy2_ph[LAST_PHASE], su_sd_ph5);
  assign su_record[TN_REC_B1+:TN_DELTA_W] = orient(su_dx2_ph[LAST_PHASE], !su_sd_ph5);
  assign su_record[TN_REC_A2+:TN_DELTA_W] = orient(su_dy1_ph[LAST_PHASE], !su_sd_ph5);
  assign su_record[TN_REC_B2+:TN_DELTA_W] = orient(su_dx1_ph[LAST_PHASE], su_sd_ph5);
  assign su_record[TN_REC_ZA+:TN_ZP_W] = su_rec_za;
  assign su_record[TN_REC_GX+:TN_GRAD_W] = su_rec_gx;
  assign su_record[TN_REC_GY+:TN_GRAD_W] = su_rec_gy;
  assign su_record[TN_REC_XMIN-1:TN_REC_PLANE_END] = {(TN_REC_XMIN - TN_REC_PLANE_END) {1'b0}};
  assign su_record[TN_REC_XMIN+:TN_PIX_W] = su_box_ph5[11:0];
  assign su_record[TN_REC_YMIN+:TN_PIX_W] = su_box_ph5[23:12];
  assign su_record[TN_REC_XMAX+:TN_PIX_W] = su_box_ph5[35:24];
  assign su_record[TN_REC_YMAX+:TN_PIX_W] = su_box_ph5[47:36];
  assign su_record[TN_REC_HANDLE+:TN_HANDLE_W] = su_handle_ph[LAST_PHASE];
  assign su_record[TN_REC_FACING] = su_facing_ph[LAST_PHASE];
  assign su_record[TN_RECORD_W-1:TN_REC_USED_W] = {(TN_RECORD_W - TN_REC_USED_W) {1'b0}};

  wire su_out_eof = su_eof_ph[LAST_PHASE];
  wire su_out_culled = !su_out_eof && su_dzero_ph5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      cull_pulse <= 1'b0;
    end else begin
      cull_pulse <= su_out_tick && su_out_culled;
      if (su_out_tick && !su_out_culled) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (su_out_tick) begin
      out_kind   <= su_out_eof ? TN_BIN_EOF : TN_BIN_TRI;
      out_record <= su_out_eof ? {TN_RECORD_W{1'b0}} : su_record;
      out_slot   <= su_slot_ph[LAST_PHASE];
      cull_slot  <= su_slot_ph[LAST_PHASE];
    end
  end

endmodule
