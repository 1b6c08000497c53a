// Setup lane schedule: what each multiplier lane does in each slot, and where results land

module tn_setup_sched (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] su_pos_q,
    input wire [1:0] su_sub_q,
    input wire       su_adv,
    input wire       su_large_mode,
    input wire [5:0] su_valid_ph,

    input wire [21:0] su_dx1_ph0,
    input wire [21:0] su_dy1_ph0,
    input wire [21:0] su_dx2_ph0,
    input wire [21:0] su_dy2_ph0,
    input wire [21:0] su_ex0_ph0,
    input wire [21:0] su_ey0_ph0,
    input wire [21:0] su_ax1_ph0,
    input wire [21:0] su_ay1_ph0,
    input wire [24:0] su_dz1_ph0,
    input wire [24:0] su_dz2_ph0,
    input wire [21:0] su_dx1_ph1,
    input wire [21:0] su_dy1_ph1,
    input wire [21:0] su_ax0_ph1,
    input wire [21:0] su_ay0_ph1,
    input wire [21:0] su_ax0_ph4,
    input wire [21:0] su_ay0_ph4,
    input wire [23:0] su_z0_ph4,
    input wire        su_sd_ph0,
    input wire        su_sd_ph1,

    input wire [16:0] su_abn_mant_s4,
    input wire [16:0] su_mant_q,
    input wire [16:0] su_r0_q,
    input wire [16:0] su_r1_ph1,
    input wire [16:0] su_r1_ph3,
    input wire [16:0] su_nh_x_q,
    input wire [16:0] su_nh_y_q,
    input wire [16:0] su_q1m_x_q,
    input wire [16:0] su_q1m_y_q,
    input wire [43:0] su_area_ph2,
    input wire [43:0] su_area_ph3,
    input wire [63:0] su_ninit_x_q,
    input wire [63:0] su_ninit_y_q,
    input wire        su_bias0_q,
    input wire        su_bias2_q,
    input wire [47:0] su_gx_q,
    input wire [47:0] su_gy_q,
    input wire [47:0] su_r1x_q,
    input wire [47:0] su_r1y_q,
    input wire [17:0] su_fix_x_op,
    input wire        su_fix_x_neg,
    input wire [17:0] su_fix_y_op,
    input wire        su_fix_y_neg,

    output reg [44:0] su_area_q,
    output reg [47:0] su_nx_q,
    output reg [47:0] su_ny_q,
    output reg [44:0] su_e0_q,
    output reg [44:0] su_e2_q,
    output reg [17:0] su_r1_raw_q,
    output reg [16:0] su_q1_raw_x_q,
    output reg [16:0] su_q1_raw_y_q,
    output reg [47:0] su_resid_x_q,
    output reg [47:0] su_resid_y_q,
    output reg [33:0] su_th_r1_x_q,
    output reg [33:0] su_th_r1_y_q,
    output reg [47:0] su_fix_x_q,
    output reg [47:0] su_fix_y_q,
    output reg [47:0] su_za_q
);

  // operand kinds
  localparam [2:0] OK_SHORT = 3'd0;  // 22-bit signed, one limb when small
  localparam [2:0] OK_DZ = 3'd1;  // 25-bit signed
  localparam [2:0] OK_AREA = 3'd2;  // 44-bit unsigned
  localparam [2:0] OK_GRAD = 3'd3;  // 48-bit signed
  localparam [2:0] OK_U17 = 3'd4;
  localparam [2:0] OK_S18 = 3'd5;

  localparam [63:0] INIT_RECIP = 64'd1 << 33;

  reg [17:0] su_err_q;

  //--------------------------------------------------------------------------
  // Lane schedule
  //--------------------------------------------------------------------------

  function automatic [17:0] limb_of(input [2:0] kind, input [47:0] value, input [1:0] limb,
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
                  (limb == 2'd1) ? {1'b0, value[33:17]} : {{4{value[47]}}, value[47:34]};
        OK_U17: limb_of = {1'b0, value[16:0]};
        default: limb_of = value[17:0];
      endcase
    end
  endfunction

  // Each lane's operation for the current slot. One slot of a large triangle expands
  // into up to four passes over its limbs, selected by the sub-slot.
  reg         su_op_on_s0                                         [0:2];
  reg  [ 2:0] su_op_xk_s0                                         [0:2];
  reg  [ 2:0] su_op_yk_s0                                         [0:2];
  reg  [47:0] su_op_xv_s0                                         [0:2];
  reg  [47:0] su_op_yv_s0                                         [0:2];
  reg  [ 1:0] su_op_xb_s0                                         [0:2];
  reg  [ 1:0] su_op_yb_s0                                         [0:2];
  reg         su_op_tail_s0                                       [0:2];
  reg         su_op_qf_s0                                         [0:2];
  reg         su_op_ql_s0                                         [0:2];
  reg         su_op_neg_s0                                        [0:2];

  wire [47:0] su_ext_dx1_ph0 = {{26{su_dx1_ph0[21]}}, su_dx1_ph0};
  wire [47:0] su_ext_dy1_ph0 = {{26{su_dy1_ph0[21]}}, su_dy1_ph0};
  wire [47:0] su_ext_dx2_ph0 = {{26{su_dx2_ph0[21]}}, su_dx2_ph0};
  wire [47:0] su_ext_dy2_ph0 = {{26{su_dy2_ph0[21]}}, su_dy2_ph0};

  always @(*) begin
    // lane 0
    su_op_on_s0[0]   = 1'b1;
    su_op_xk_s0[0]   = OK_U17;
    su_op_yk_s0[0]   = OK_U17;
    su_op_xv_s0[0]   = 48'd0;
    su_op_yv_s0[0]   = 48'd0;
    su_op_xb_s0[0]   = 2'd0;
    su_op_yb_s0[0]   = 2'd0;
    su_op_tail_s0[0] = 1'b0;
    su_op_qf_s0[0]   = 1'b1;
    su_op_ql_s0[0]   = 1'b1;
    su_op_neg_s0[0]  = 1'b0;
    case (su_pos_q)
      4'd0: begin
        su_op_xk_s0[0] = OK_SHORT;
        su_op_yk_s0[0] = OK_SHORT;
        su_op_xv_s0[0] = su_ext_dx1_ph0;
        su_op_yv_s0[0] = su_ext_dy2_ph0;
        su_op_ql_s0[0] = 1'b0;
      end
      4'd1: begin
        su_op_xk_s0[0]  = OK_SHORT;
        su_op_yk_s0[0]  = OK_SHORT;
        su_op_xv_s0[0]  = su_ext_dx2_ph0;
        su_op_yv_s0[0]  = su_ext_dy1_ph0;
        su_op_qf_s0[0]  = 1'b0;
        su_op_neg_s0[0] = 1'b1;
      end
      4'd2: begin
        su_op_xv_s0[0] = {31'd0, su_abn_mant_s4};
        su_op_yv_s0[0] = {31'd0, su_r1_ph3};
      end
      4'd3: begin
        su_op_xv_s0[0] = {31'd0, su_abn_mant_s4};
        su_op_yv_s0[0] = {31'd0, su_r1_ph3};
      end
      4'd4: begin
        su_op_xv_s0[0] = {31'd0, su_r0_q};
        su_op_yk_s0[0] = OK_S18;
        su_op_yv_s0[0] = {30'd0, su_err_q};
      end
      4'd5: begin
        su_op_xv_s0[0]  = {31'd0, su_q1m_y_q};
        su_op_yk_s0[0]  = OK_AREA;
        su_op_yv_s0[0]  = {4'd0, su_area_ph2};
        su_op_ql_s0[0]  = 1'b0;
        su_op_neg_s0[0] = 1'b1;
      end
      4'd6: begin
        su_op_xv_s0[0]   = {31'd0, su_q1m_y_q};
        su_op_yk_s0[0]   = OK_AREA;
        su_op_yv_s0[0]   = {4'd0, su_area_ph2};
        su_op_yb_s0[0]   = 2'd1;
        su_op_tail_s0[0] = 1'b1;
        su_op_qf_s0[0]   = 1'b0;
        su_op_neg_s0[0]  = 1'b1;
      end
      4'd8: begin
        su_op_xk_s0[0]  = OK_S18;
        su_op_yk_s0[0]  = OK_AREA;
        su_op_xv_s0[0]  = {{30{su_fix_x_op[17]}}, su_fix_x_op};
        su_op_yv_s0[0]  = {4'd0, su_area_ph3};
        su_op_ql_s0[0]  = 1'b0;
        su_op_neg_s0[0] = su_fix_x_neg;
      end
      4'd9: begin
        su_op_xk_s0[0]   = OK_S18;
        su_op_yk_s0[0]   = OK_AREA;
        su_op_xv_s0[0]   = {{30{su_fix_x_op[17]}}, su_fix_x_op};
        su_op_yv_s0[0]   = {4'd0, su_area_ph3};
        su_op_yb_s0[0]   = 2'd1;
        su_op_tail_s0[0] = 1'b1;
        su_op_qf_s0[0]   = 1'b0;
        su_op_neg_s0[0]  = su_fix_x_neg;
      end
      4'd10: begin
        su_op_xv_s0[0] = {31'd0, su_nh_x_q};
        su_op_yv_s0[0] = {31'd0, su_r1_ph1};
      end
      4'd11: begin
        su_op_xv_s0[0]  = {31'd0, su_mant_q};
        su_op_yv_s0[0]  = {31'd0, su_r0_q};
        su_op_neg_s0[0] = 1'b1;
      end
      default: su_op_on_s0[0] = 1'b0;
    endcase

    // lane 1
    su_op_on_s0[1]   = 1'b1;
    su_op_xk_s0[1]   = OK_U17;
    su_op_yk_s0[1]   = OK_U17;
    su_op_xv_s0[1]   = 48'd0;
    su_op_yv_s0[1]   = 48'd0;
    su_op_xb_s0[1]   = 2'd0;
    su_op_yb_s0[1]   = 2'd0;
    su_op_tail_s0[1] = 1'b0;
    su_op_qf_s0[1]   = 1'b1;
    su_op_ql_s0[1]   = 1'b1;
    su_op_neg_s0[1]  = 1'b0;
    case (su_pos_q)
      4'd0, 4'd1, 4'd2, 4'd3: begin
        su_op_xk_s0[1] = OK_DZ;
        su_op_yk_s0[1] = OK_SHORT;
        su_op_xv_s0[1]  = su_pos_q[1] ? {{23{su_dz2_ph0[24]}}, su_dz2_ph0} : {{23{su_dz1_ph0[24]}}, su_dz1_ph0};
        su_op_yv_s0[1] = su_pos_q[1] ? su_ext_dy1_ph0 : su_ext_dy2_ph0;
        su_op_xb_s0[1] = {1'b0, su_pos_q[0]};
        su_op_qf_s0[1] = (su_pos_q == 4'd0);
        su_op_ql_s0[1] = (su_pos_q == 4'd3);
        su_op_neg_s0[1] = su_pos_q[1];
      end
      4'd4: begin
        su_op_xv_s0[1]  = {31'd0, su_q1m_x_q};
        su_op_yk_s0[1]  = OK_AREA;
        su_op_yv_s0[1]  = {4'd0, su_area_ph2};
        su_op_ql_s0[1]  = 1'b0;
        su_op_neg_s0[1] = 1'b1;
      end
      4'd5: begin
        su_op_xv_s0[1]   = {31'd0, su_q1m_x_q};
        su_op_yk_s0[1]   = OK_AREA;
        su_op_yv_s0[1]   = {4'd0, su_area_ph2};
        su_op_yb_s0[1]   = 2'd1;
        su_op_tail_s0[1] = 1'b1;
        su_op_qf_s0[1]   = 1'b0;
        su_op_neg_s0[1]  = 1'b1;
      end
      4'd7: begin
        su_op_xk_s0[1]  = OK_SHORT;
        su_op_yk_s0[1]  = OK_SHORT;
        su_op_xv_s0[1]  = {{26{su_ey0_ph0[21]}}, su_ey0_ph0};
        su_op_yv_s0[1]  = {{26{su_ax1_ph0[21]}}, su_ax1_ph0};
        su_op_ql_s0[1]  = 1'b0;
        su_op_neg_s0[1] = !su_sd_ph0;
      end
      4'd8: begin
        su_op_xk_s0[1]  = OK_SHORT;
        su_op_yk_s0[1]  = OK_SHORT;
        su_op_xv_s0[1]  = {{26{su_ex0_ph0[21]}}, su_ex0_ph0};
        su_op_yv_s0[1]  = {{26{su_ay1_ph0[21]}}, su_ay1_ph0};
        su_op_qf_s0[1]  = 1'b0;
        su_op_neg_s0[1] = su_sd_ph0;
      end
      4'd9: begin
        su_op_xk_s0[1]  = OK_S18;
        su_op_yk_s0[1]  = OK_AREA;
        su_op_xv_s0[1]  = {{30{su_fix_y_op[17]}}, su_fix_y_op};
        su_op_yv_s0[1]  = {4'd0, su_area_ph3};
        su_op_ql_s0[1]  = 1'b0;
        su_op_neg_s0[1] = su_fix_y_neg;
      end
      4'd10: begin
        su_op_xk_s0[1]   = OK_S18;
        su_op_yk_s0[1]   = OK_AREA;
        su_op_xv_s0[1]   = {{30{su_fix_y_op[17]}}, su_fix_y_op};
        su_op_yv_s0[1]   = {4'd0, su_area_ph3};
        su_op_yb_s0[1]   = 2'd1;
        su_op_tail_s0[1] = 1'b1;
        su_op_qf_s0[1]   = 1'b0;
        su_op_neg_s0[1]  = su_fix_y_neg;
      end
      4'd11: begin
        su_op_xv_s0[1] = {31'd0, su_nh_y_q};
        su_op_yv_s0[1] = {31'd0, su_r1_ph1};
      end
      default: su_op_on_s0[1] = 1'b0;
    endcase

    // lane 2
    su_op_on_s0[2]   = 1'b1;
    su_op_xk_s0[2]   = OK_SHORT;
    su_op_yk_s0[2]   = OK_SHORT;
    su_op_xv_s0[2]   = 48'd0;
    su_op_yv_s0[2]   = 48'd0;
    su_op_xb_s0[2]   = 2'd0;
    su_op_yb_s0[2]   = 2'd0;
    su_op_tail_s0[2] = 1'b0;
    su_op_qf_s0[2]   = 1'b1;
    su_op_ql_s0[2]   = 1'b1;
    su_op_neg_s0[2]  = 1'b0;
    case (su_pos_q)
      4'd0: begin
        su_op_xv_s0[2]  = {{26{su_dy1_ph1[21]}}, su_dy1_ph1};
        su_op_yv_s0[2]  = {{26{su_ax0_ph1[21]}}, su_ax0_ph1};
        su_op_ql_s0[2]  = 1'b0;
        su_op_neg_s0[2] = !su_sd_ph1;
      end
      4'd1: begin
        su_op_xv_s0[2]  = {{26{su_dx1_ph1[21]}}, su_dx1_ph1};
        su_op_yv_s0[2]  = {{26{su_ay0_ph1[21]}}, su_ay0_ph1};
        su_op_qf_s0[2]  = 1'b0;
        su_op_neg_s0[2] = su_sd_ph1;
      end
      4'd2, 4'd3, 4'd4: begin
        su_op_xk_s0[2] = OK_GRAD;
        su_op_xv_s0[2] = su_gx_q;
        su_op_yv_s0[2] = {{26{su_ax0_ph4[21]}}, su_ax0_ph4};
        su_op_xb_s0[2] = su_pos_q[1:0] - 2'd2;
        su_op_qf_s0[2] = (su_pos_q == 4'd2);
        su_op_ql_s0[2] = 1'b0;
      end
      4'd5, 4'd6, 4'd7: begin
        su_op_xk_s0[2] = OK_GRAD;
        su_op_xv_s0[2] = su_gy_q;
        su_op_yv_s0[2] = {{26{su_ay0_ph4[21]}}, su_ay0_ph4};
        su_op_xb_s0[2] = (su_pos_q == 4'd5) ? 2'd0 : (su_pos_q == 4'd6) ? 2'd1 : 2'd2;
        su_op_qf_s0[2] = 1'b0;
        su_op_ql_s0[2] = (su_pos_q == 4'd7);
      end
      default: begin
        su_op_xk_s0[2] = OK_DZ;
        su_op_xv_s0[2]  = su_pos_q[1] ? {{23{su_dz1_ph0[24]}}, su_dz1_ph0} : {{23{su_dz2_ph0[24]}}, su_dz2_ph0};
        su_op_yv_s0[2] = su_pos_q[1] ? su_ext_dx2_ph0 : su_ext_dx1_ph0;
        su_op_xb_s0[2] = {1'b0, su_pos_q[0]};
        su_op_qf_s0[2] = (su_pos_q == 4'd8);
        su_op_ql_s0[2] = (su_pos_q == 4'd11);
        su_op_neg_s0[2] = su_pos_q[1];
      end
    endcase
  end

  // Phase of each lane's operation. An operation of an empty phase is not issued, because
  // a large triangle's results land earlier in slot time and must not be overwritten.
  reg [2:0] su_op_phase_s0[0:2];

  always @(*) begin
    case (su_pos_q)
      4'd2, 4'd3, 4'd8, 4'd9: su_op_phase_s0[0] = 3'd3;
      4'd4, 4'd10: su_op_phase_s0[0] = 3'd1;
      4'd5, 4'd6: su_op_phase_s0[0] = 3'd2;
      default: su_op_phase_s0[0] = 3'd0;
    endcase
    case (su_pos_q)
      4'd4, 4'd5: su_op_phase_s0[1] = 3'd2;
      4'd9, 4'd10: su_op_phase_s0[1] = 3'd3;
      4'd11: su_op_phase_s0[1] = 3'd1;
      default: su_op_phase_s0[1] = 3'd0;
    endcase
    case (su_pos_q)
      4'd0, 4'd1: su_op_phase_s0[2] = 3'd1;
      4'd8, 4'd9, 4'd10, 4'd11: su_op_phase_s0[2] = 3'd0;
      default: su_op_phase_s0[2] = 3'd4;
    endcase
  end

  // limb expansion and lane instances
  reg  [63:0] su_acc_init_s3 [0:2];
  wire [ 3:0] su_acc_tag_s3  [0:2];
  wire        su_res_valid_s4[0:2];
  wire [ 3:0] su_res_tag_s4  [0:2];
  wire [63:0] su_res_value_s4[0:2];

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      wire su_x_split = su_large_mode && (su_op_xk_s0[lane] == OK_SHORT);
      wire su_y_split = su_large_mode && ((su_op_yk_s0[lane] == OK_SHORT) || su_op_tail_s0[lane]);
      wire su_quad = su_x_split && su_y_split;
      wire [1:0] su_pass_last = su_quad ? 2'd3 : (su_x_split || su_y_split) ? 2'd1 : 2'd0;
      wire [1:0] su_x_limb = su_op_xb_s0[lane] + (su_quad ? {1'b0, su_sub_q[1]} : su_x_split ? {1'b0, su_sub_q[0]} : 2'd0);
      wire [1:0] su_y_limb = su_op_yb_s0[lane] + ((su_quad || su_y_split) ? {1'b0, su_sub_q[0]} : 2'd0);
      wire       su_pass_on = su_op_on_s0[lane] && su_valid_ph[su_op_phase_s0[lane]] && su_adv && (su_sub_q <= su_pass_last);

      tn_setup_lane #(
          .TAG_W(4)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (su_adv),
          .op_valid (su_pass_on),
          .op_x     (limb_of(su_op_xk_s0[lane], su_op_xv_s0[lane], su_x_limb, su_large_mode)),
          .op_y     (limb_of(su_op_yk_s0[lane], su_op_yv_s0[lane], su_y_limb, su_large_mode)),
          .op_first (su_op_qf_s0[lane] && (su_sub_q == 2'd0)),
          .op_last  (su_op_ql_s0[lane] && (su_sub_q == su_pass_last)),
          .op_neg   (su_op_neg_s0[lane]),
          .op_shift (su_x_limb + su_y_limb),
          .op_tag   (su_pos_q),
          .acc_tag  (su_acc_tag_s3[lane]),
          .acc_init (su_acc_init_s3[lane]),
          .res_valid(su_res_valid_s4[lane]),
          .res_tag  (su_res_tag_s4[lane]),
          .res_value(su_res_value_s4[lane])
      );
    end
  endgenerate

  // accumulator start values
  always @(*) begin
    case (su_acc_tag_s3[0])
      4'd4:    su_acc_init_s3[0] = {22'd0, su_r0_q, 25'd0};
      4'd5:    su_acc_init_s3[0] = su_ninit_y_q;
      4'd8:    su_acc_init_s3[0] = {{16{su_r1x_q[47]}}, su_r1x_q};
      4'd11:   su_acc_init_s3[0] = INIT_RECIP;
      default: su_acc_init_s3[0] = 64'd0;
    endcase
    case (su_acc_tag_s3[1])
      4'd4:    su_acc_init_s3[1] = su_ninit_x_q;
      4'd7:    su_acc_init_s3[1] = {64{su_bias0_q}};
      4'd9:    su_acc_init_s3[1] = {{16{su_r1y_q[47]}}, su_r1y_q};
      default: su_acc_init_s3[1] = 64'd0;
    endcase
    case (su_acc_tag_s3[2])
      4'd0:    su_acc_init_s3[2] = {64{su_bias2_q}};
      4'd2:    su_acc_init_s3[2] = {17'd0, su_z0_ph4, 23'd0};
      default: su_acc_init_s3[2] = 64'd0;
    endcase
  end

  // results
  always @(posedge clk) begin
    if (su_adv && su_res_valid_s4[0]) begin
      case (su_res_tag_s4[0])
        4'd1: su_area_q <= su_res_value_s4[0][44:0];
        4'd2: su_th_r1_x_q <= su_res_value_s4[0][33:0];
        4'd3: su_th_r1_y_q <= su_res_value_s4[0][33:0];
        4'd4: su_r1_raw_q <= su_res_value_s4[0][42:25];
        4'd6: su_resid_y_q <= su_res_value_s4[0][47:0];
        4'd9: su_fix_x_q <= su_res_value_s4[0][47:0];
        4'd10: su_q1_raw_x_q <= su_res_value_s4[0][33:17];
        default: su_err_q <= su_res_value_s4[0][25:8];
      endcase
    end
    if (su_adv && su_res_valid_s4[1]) begin
      case (su_res_tag_s4[1])
        4'd3: su_nx_q <= su_res_value_s4[1][47:0];
        4'd5: su_resid_x_q <= su_res_value_s4[1][47:0];
        4'd8: su_e0_q <= su_res_value_s4[1][44:0];
        4'd10: su_fix_y_q <= su_res_value_s4[1][47:0];
        default: su_q1_raw_y_q <= su_res_value_s4[1][33:17];
      endcase
    end
    if (su_adv && su_res_valid_s4[2]) begin
      case (su_res_tag_s4[2])
        4'd1: su_e2_q <= su_res_value_s4[2][44:0];
        4'd7: su_za_q <= su_res_value_s4[2][47:0];
        default: su_ny_q <= su_res_value_s4[2][47:0];
      endcase
    end
  end


endmodule
