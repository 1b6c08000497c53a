// Setup lane schedule: what each multiplier lane does in each slot, and where results land

module tn_setup_sched (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] pos,
    input wire [1:0] sub,
    input wire       adv,
    input wire       mode_large,
    input wire [5:0] ph_valid,

    input wire [21:0] dx1_ph0,
    input wire [21:0] dy1_ph0,
    input wire [21:0] dx2_ph0,
    input wire [21:0] dy2_ph0,
    input wire [21:0] ex0_ph0,
    input wire [21:0] ey0_ph0,
    input wire [21:0] ax1_ph0,
    input wire [21:0] ay1_ph0,
    input wire [24:0] dz1_ph0,
    input wire [24:0] dz2_ph0,
    input wire [21:0] dx1_ph1,
    input wire [21:0] dy1_ph1,
    input wire [21:0] ax0_ph1,
    input wire [21:0] ay0_ph1,
    input wire [21:0] ax0_ph4,
    input wire [21:0] ay0_ph4,
    input wire [23:0] z0_ph4,
    input wire        sd_ph0,
    input wire        sd_ph1,

    input wire [16:0] abn_mant,
    input wire [16:0] mant_q,
    input wire [16:0] r0_q,
    input wire [16:0] r1_ph1,
    input wire [16:0] r1_ph3,
    input wire [16:0] nh_x_q,
    input wire [16:0] nh_y_q,
    input wire [16:0] q1m_x_q,
    input wire [16:0] q1m_y_q,
    input wire [43:0] area_ph2,
    input wire [43:0] area_ph3,
    input wire [63:0] ninit_x_q,
    input wire [63:0] ninit_y_q,
    input wire        bias0_q,
    input wire        bias2_q,
    input wire [47:0] gx_q,
    input wire [47:0] gy_q,
    input wire [47:0] r1x_q,
    input wire [47:0] r1y_q,
    input wire [17:0] fix_x_op,
    input wire        fix_x_neg,
    input wire [17:0] fix_y_op,
    input wire        fix_y_neg,

    output reg [44:0] area_q,
    output reg [47:0] nx_q,
    output reg [47:0] ny_q,
    output reg [44:0] e0_q,
    output reg [44:0] e2_q,
    output reg [17:0] r1_raw_q,
    output reg [16:0] q1_raw_x_q,
    output reg [16:0] q1_raw_y_q,
    output reg [47:0] resid_x_q,
    output reg [47:0] resid_y_q,
    output reg [33:0] th_r1_x_q,
    output reg [33:0] th_r1_y_q,
    output reg [47:0] fix_x_q,
    output reg [47:0] fix_y_q,
    output reg [47:0] za_q
);

  // operand kinds
  localparam [2:0] OK_SHORT = 3'd0;  // 22-bit signed, one limb when small
  localparam [2:0] OK_DZ = 3'd1;  // 25-bit signed
  localparam [2:0] OK_AREA = 3'd2;  // 44-bit unsigned
  localparam [2:0] OK_GRAD = 3'd3;  // 48-bit signed
  localparam [2:0] OK_U17 = 3'd4;
  localparam [2:0] OK_S18 = 3'd5;

  localparam [63:0] INIT_RECIP = 64'd1 << 33;

  reg [17:0] err_q;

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
  reg         op_on                                    [0:2];
  reg  [ 2:0] op_xk                                    [0:2];
  reg  [ 2:0] op_yk                                    [0:2];
  reg  [47:0] op_xv                                    [0:2];
  reg  [47:0] op_yv                                    [0:2];
  reg  [ 1:0] op_xb                                    [0:2];
  reg  [ 1:0] op_yb                                    [0:2];
  reg         op_tail                                  [0:2];
  reg         op_qf                                    [0:2];
  reg         op_ql                                    [0:2];
  reg         op_neg                                   [0:2];

  wire [47:0] ext_dx1_0 = {{26{dx1_ph0[21]}}, dx1_ph0};
  wire [47:0] ext_dy1_0 = {{26{dy1_ph0[21]}}, dy1_ph0};
  wire [47:0] ext_dx2_0 = {{26{dx2_ph0[21]}}, dx2_ph0};
  wire [47:0] ext_dy2_0 = {{26{dy2_ph0[21]}}, dy2_ph0};

  always @(*) begin
    // lane 0
    op_on[0]   = 1'b1;
    op_xk[0]   = OK_U17;
    op_yk[0]   = OK_U17;
    op_xv[0]   = 48'd0;
    op_yv[0]   = 48'd0;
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
        op_xv[0] = {31'd0, abn_mant};
        op_yv[0] = {31'd0, r1_ph3};
      end
      4'd3: begin
        op_xv[0] = {31'd0, abn_mant};
        op_yv[0] = {31'd0, r1_ph3};
      end
      4'd4: begin
        op_xv[0] = {31'd0, r0_q};
        op_yk[0] = OK_S18;
        op_yv[0] = {30'd0, err_q};
      end
      4'd5: begin
        op_xv[0]  = {31'd0, q1m_y_q};
        op_yk[0]  = OK_AREA;
        op_yv[0]  = {4'd0, area_ph2};
        op_ql[0]  = 1'b0;
        op_neg[0] = 1'b1;
      end
      4'd6: begin
        op_xv[0]   = {31'd0, q1m_y_q};
        op_yk[0]   = OK_AREA;
        op_yv[0]   = {4'd0, area_ph2};
        op_yb[0]   = 2'd1;
        op_tail[0] = 1'b1;
        op_qf[0]   = 1'b0;
        op_neg[0]  = 1'b1;
      end
      4'd8: begin
        op_xk[0]  = OK_S18;
        op_yk[0]  = OK_AREA;
        op_xv[0]  = {{30{fix_x_op[17]}}, fix_x_op};
        op_yv[0]  = {4'd0, area_ph3};
        op_ql[0]  = 1'b0;
        op_neg[0] = fix_x_neg;
      end
      4'd9: begin
        op_xk[0]   = OK_S18;
        op_yk[0]   = OK_AREA;
        op_xv[0]   = {{30{fix_x_op[17]}}, fix_x_op};
        op_yv[0]   = {4'd0, area_ph3};
        op_yb[0]   = 2'd1;
        op_tail[0] = 1'b1;
        op_qf[0]   = 1'b0;
        op_neg[0]  = fix_x_neg;
      end
      4'd10: begin
        op_xv[0] = {31'd0, nh_x_q};
        op_yv[0] = {31'd0, r1_ph1};
      end
      4'd11: begin
        op_xv[0]  = {31'd0, mant_q};
        op_yv[0]  = {31'd0, r0_q};
        op_neg[0] = 1'b1;
      end
      default: op_on[0] = 1'b0;
    endcase

    // lane 1
    op_on[1]   = 1'b1;
    op_xk[1]   = OK_U17;
    op_yk[1]   = OK_U17;
    op_xv[1]   = 48'd0;
    op_yv[1]   = 48'd0;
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
        op_xv[1]  = pos[1] ? {{23{dz2_ph0[24]}}, dz2_ph0} : {{23{dz1_ph0[24]}}, dz1_ph0};
        op_yv[1]  = pos[1] ? ext_dy1_0 : ext_dy2_0;
        op_xb[1]  = {1'b0, pos[0]};
        op_qf[1]  = (pos == 4'd0);
        op_ql[1]  = (pos == 4'd3);
        op_neg[1] = pos[1];
      end
      4'd4: begin
        op_xv[1]  = {31'd0, q1m_x_q};
        op_yk[1]  = OK_AREA;
        op_yv[1]  = {4'd0, area_ph2};
        op_ql[1]  = 1'b0;
        op_neg[1] = 1'b1;
      end
      4'd5: begin
        op_xv[1]   = {31'd0, q1m_x_q};
        op_yk[1]   = OK_AREA;
        op_yv[1]   = {4'd0, area_ph2};
        op_yb[1]   = 2'd1;
        op_tail[1] = 1'b1;
        op_qf[1]   = 1'b0;
        op_neg[1]  = 1'b1;
      end
      4'd7: begin
        op_xk[1]  = OK_SHORT;
        op_yk[1]  = OK_SHORT;
        op_xv[1]  = {{26{ey0_ph0[21]}}, ey0_ph0};
        op_yv[1]  = {{26{ax1_ph0[21]}}, ax1_ph0};
        op_ql[1]  = 1'b0;
        op_neg[1] = !sd_ph0;
      end
      4'd8: begin
        op_xk[1]  = OK_SHORT;
        op_yk[1]  = OK_SHORT;
        op_xv[1]  = {{26{ex0_ph0[21]}}, ex0_ph0};
        op_yv[1]  = {{26{ay1_ph0[21]}}, ay1_ph0};
        op_qf[1]  = 1'b0;
        op_neg[1] = sd_ph0;
      end
      4'd9: begin
        op_xk[1]  = OK_S18;
        op_yk[1]  = OK_AREA;
        op_xv[1]  = {{30{fix_y_op[17]}}, fix_y_op};
        op_yv[1]  = {4'd0, area_ph3};
        op_ql[1]  = 1'b0;
        op_neg[1] = fix_y_neg;
      end
      4'd10: begin
        op_xk[1]   = OK_S18;
        op_yk[1]   = OK_AREA;
        op_xv[1]   = {{30{fix_y_op[17]}}, fix_y_op};
        op_yv[1]   = {4'd0, area_ph3};
        op_yb[1]   = 2'd1;
        op_tail[1] = 1'b1;
        op_qf[1]   = 1'b0;
        op_neg[1]  = fix_y_neg;
      end
      4'd11: begin
        op_xv[1] = {31'd0, nh_y_q};
        op_yv[1] = {31'd0, r1_ph1};
      end
      default: op_on[1] = 1'b0;
    endcase

    // lane 2
    op_on[2]   = 1'b1;
    op_xk[2]   = OK_SHORT;
    op_yk[2]   = OK_SHORT;
    op_xv[2]   = 48'd0;
    op_yv[2]   = 48'd0;
    op_xb[2]   = 2'd0;
    op_yb[2]   = 2'd0;
    op_tail[2] = 1'b0;
    op_qf[2]   = 1'b1;
    op_ql[2]   = 1'b1;
    op_neg[2]  = 1'b0;
    case (pos)
      4'd0: begin
        op_xv[2]  = {{26{dy1_ph1[21]}}, dy1_ph1};
        op_yv[2]  = {{26{ax0_ph1[21]}}, ax0_ph1};
        op_ql[2]  = 1'b0;
        op_neg[2] = !sd_ph1;
      end
      4'd1: begin
        op_xv[2]  = {{26{dx1_ph1[21]}}, dx1_ph1};
        op_yv[2]  = {{26{ay0_ph1[21]}}, ay0_ph1};
        op_qf[2]  = 1'b0;
        op_neg[2] = sd_ph1;
      end
      4'd2, 4'd3, 4'd4: begin
        op_xk[2] = OK_GRAD;
        op_xv[2] = gx_q;
        op_yv[2] = {{26{ax0_ph4[21]}}, ax0_ph4};
        op_xb[2] = pos[1:0] - 2'd2;
        op_qf[2] = (pos == 4'd2);
        op_ql[2] = 1'b0;
      end
      4'd5, 4'd6, 4'd7: begin
        op_xk[2] = OK_GRAD;
        op_xv[2] = gy_q;
        op_yv[2] = {{26{ay0_ph4[21]}}, ay0_ph4};
        op_xb[2] = (pos == 4'd5) ? 2'd0 : (pos == 4'd6) ? 2'd1 : 2'd2;
        op_qf[2] = 1'b0;
        op_ql[2] = (pos == 4'd7);
      end
      default: begin
        op_xk[2]  = OK_DZ;
        op_xv[2]  = pos[1] ? {{23{dz1_ph0[24]}}, dz1_ph0} : {{23{dz2_ph0[24]}}, dz2_ph0};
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
      4'd2, 4'd3, 4'd8, 4'd9: op_phase[0] = 3'd3;
      4'd4, 4'd10: op_phase[0] = 3'd1;
      4'd5, 4'd6: op_phase[0] = 3'd2;
      default: op_phase[0] = 3'd0;
    endcase
    case (pos)
      4'd4, 4'd5: op_phase[1] = 3'd2;
      4'd9, 4'd10: op_phase[1] = 3'd3;
      4'd11: op_phase[1] = 3'd1;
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
      4'd8:    lane_init[0] = {{16{r1x_q[47]}}, r1x_q};
      4'd11:   lane_init[0] = INIT_RECIP;
      default: lane_init[0] = 64'd0;
    endcase
    case (lane_acc_tag[1])
      4'd4:    lane_init[1] = ninit_x_q;
      4'd7:    lane_init[1] = {64{bias0_q}};
      4'd9:    lane_init[1] = {{16{r1y_q[47]}}, r1y_q};
      default: lane_init[1] = 64'd0;
    endcase
    case (lane_acc_tag[2])
      4'd0:    lane_init[2] = {64{bias2_q}};
      4'd2:    lane_init[2] = {17'd0, z0_ph4, 23'd0};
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
        4'd9: fix_x_q <= lane_res_value[0][47:0];
        4'd10: q1_raw_x_q <= lane_res_value[0][33:17];
        default: err_q <= lane_res_value[0][25:8];
      endcase
    end
    if (adv && lane_res_valid[1]) begin
      case (lane_res_tag[1])
        4'd3: nx_q <= lane_res_value[1][47:0];
        4'd5: resid_x_q <= lane_res_value[1][47:0];
        4'd8: e0_q <= lane_res_value[1][44:0];
        4'd10: fix_y_q <= lane_res_value[1][47:0];
        default: q1_raw_y_q <= lane_res_value[1][33:17];
      endcase
    end
    if (adv && lane_res_valid[2]) begin
      case (lane_res_tag[2])
        4'd1: e2_q <= lane_res_value[2][44:0];
        4'd7: za_q <= lane_res_value[2][47:0];
        default: ny_q <= lane_res_value[2][47:0];
      endcase
    end
  end


endmodule
