// Rasterizer exact coverage: two candidates per clock, only covered quads on
//
// Each clock tests two lanes of four pixels: two quads at one sample each at
// 1x, or one quad at two sample indices at 4x. The edge value at the lane's
// pixel-0 sample is formed first, the four pixels are stepped from it, and a
// result with no covered sample is dropped before the queue. The queue side
// hands one quad (one sample index at 4x) per clock to the depth stage, so an
// empty quad or sample index never takes a clock there.

module tn_rast_cover (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,

    input  wire        bk_cv_valid,
    output wire        cv_bk_ready,
    input  wire [ 2:0] bk_cv_kind,
    input  wire [ 2:0] bk_cv_slot,
    input  wire [10:0] bk_cv_qx,
    input  wire [10:0] bk_cv_qy,
    input  wire [ 3:0] bk_cv_quad0,
    input  wire [ 3:0] bk_cv_quad1,
    input  wire        bk_cv_two,
    input  wire        bk_cv_pair,
    input  wire        bk_cv_end,
    input  wire [89:0] bk_cv_edge,
    input  wire [42:0] bk_cv_z,

    input wire [8*20-1:0] slot_box,
    input wire [8*66-1:0] slot_a,
    input wire [8*66-1:0] slot_b,

    output wire        cv_qd_valid,
    input  wire        qd_cv_ready,
    output wire [ 2:0] cv_qd_kind,
    output wire [ 2:0] cv_qd_slot,
    output wire [10:0] cv_qd_qx,
    output wire [10:0] cv_qd_qy,
    output wire [ 3:0] cv_qd_quad,
    output wire [ 1:0] cv_qd_sample,
    output wire        cv_qd_first,
    output wire        cv_qd_last,
    output wire        cv_qd_end,
    output wire [ 3:0] cv_qd_cover,
    output wire [42:0] cv_qd_z
);

  // The shared include holds every unit's constants, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Local copy of the render's configuration, to keep its fanout here
  reg msaa_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msaa_q <= 1'b0;
    end else begin
      msaa_q <= cfg_msaa;
    end
  end

  localparam [2:0] IK_QUAD = 3'd0;
  localparam [2:0] IK_PEND = 3'd4;

  localparam integer SW = 30;
  localparam integer VW = 31;
  localparam integer ZW = TN_ZP_W;
  localparam integer QD = 2;

  integer k;
  genvar gi;
  genvar li;
  genvar pi;

  // stage 1: candidates from the block walk
  reg t1_valid_q;
  reg [2:0] t1_kind_q;
  reg [2:0] t1_slot_q;
  reg [10:0] t1_qx_q;
  reg [10:0] t1_qy_q;
  reg [3:0] t1_quad_q[0:1];
  reg t1_two_q;
  reg t1_pair_q;
  reg t1_end_q;
  reg [SW-1:0] t1_edge_q[0:2];
  reg [ZW-1:0] t1_z_q;

  // stage 2: lane bases
  reg t2_valid_q;
  reg [2:0] t2_kind_q;
  reg [2:0] t2_slot_q;
  reg [10:0] t2_qx_q;
  reg [10:0] t2_qy_q;
  reg [3:0] t2_quad_q[0:1];
  reg t2_two_q;
  reg t2_pair_q;
  reg t2_end_q;
  reg [ZW-1:0] t2_z_q;
  reg [VW-1:0] t2_base_q[0:5];
  reg [65:0] t2_a_q;
  reg [65:0] t2_b_q;
  reg [3:0] t2_in_box_q[0:1];

  // stage 3: resolved coverage, one entry ahead of the queue
  reg rs_valid_q;
  reg [2:0] rs_kind_q;
  reg [2:0] rs_slot_q;
  reg [10:0] rs_qx_q;
  reg [10:0] rs_qy_q;
  reg [3:0] rs_quad_q[0:1];
  reg rs_end_q;
  reg [ZW-1:0] rs_z_q;
  reg [15:0] rs_cover_q;
  reg [7:0] rs_half_q;

  // queue
  reg [1:0] qu_count_q;
  reg qu_wr_q;
  reg qu_rd_q;
  reg [2:0] qu_kind_q[0:QD-1];
  reg [2:0] qu_slot_q[0:QD-1];
  reg [10:0] qu_qx_q[0:QD-1];
  reg [10:0] qu_qy_q[0:QD-1];
  reg [3:0] qu_quad0_q[0:QD-1];
  reg [3:0] qu_quad1_q[0:QD-1];
  reg qu_end_q[0:QD-1];
  reg [ZW-1:0] qu_z_q[0:QD-1];
  reg [15:0] qu_cover_q[0:QD-1];
  reg [3:0] qu_done_q;

  // Flow. The stages move together behind the queue, whose pop depends only
  // on registered state here and in the depth stage.
  wire qu_pop;
  wire rs_quad = rs_kind_q == IK_QUAD;
  wire rs_empty = rs_quad && rs_cover_q == 16'd0;
  wire qu_room = qu_count_q != QD[1:0] || qu_pop;
  wire qu_tail = !qu_wr_q;
  wire merge_ok = (qu_count_q == QD[1:0] || (qu_count_q != 2'd0 && !qu_pop)) &&
      qu_kind_q[qu_tail] == IK_QUAD && qu_slot_q[qu_tail] == rs_slot_q;
  wire rs_merge = rs_valid_q && rs_empty && rs_end_q && merge_ok;
  wire rs_drop = rs_valid_q && rs_empty && (!rs_end_q || merge_ok);
  wire qu_push = rs_valid_q && !rs_drop && qu_room;
  wire advance = !rs_valid_q || rs_drop || qu_room;
  assign cv_bk_ready = advance;

  // stage 1: edge at the pixel-0 sample of each lane
  function [5:0] sample_offset;
    input msaa;
    input [1:0] sample;
    begin
      if (!msaa) sample_offset = {3'd4, 3'd4};
      else begin
        case (sample)
          2'd0: sample_offset = {3'd3, 3'd1};
          2'd1: sample_offset = {3'd7, 3'd3};
          2'd2: sample_offset = {3'd1, 3'd5};
          default: sample_offset = {3'd5, 3'd7};
        endcase
      end
    end
  endfunction

  function [VW-1:0] csa_sum;
    input [VW-1:0] a;
    input [VW-1:0] b;
    input [VW-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [VW-1:0] csa_carry;
    input [VW-1:0] a;
    input [VW-1:0] b;
    input [VW-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  wire [65:0] t1_a = slot_a[66*t1_slot_q+:66];
  wire [65:0] t1_b = slot_b[66*t1_slot_q+:66];
  wire [VW-1:0] base[0:5];

  generate
    for (li = 0; li < 2; li = li + 1) begin : g_lane
      wire [3:0] quad = t1_quad_q[li];
      wire [5:0] offset = sample_offset(msaa_q, {t1_pair_q, li[0]});
      for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge
        wire [  21:0] coef_a = t1_a[22*gi+:22];
        wire [  21:0] coef_b = t1_b[22*gi+:22];
        wire [VW-1:0] a1 = {{(VW - 22) {coef_a[21]}}, coef_a};
        wire [VW-1:0] b1 = {{(VW - 22) {coef_b[21]}}, coef_b};
        wire [VW-1:0] t0 = {{(VW - SW) {t1_edge_q[gi][SW-1]}}, t1_edge_q[gi]};
        wire [VW-1:0] t1 = quad[0] ? a1 << 4 : {VW{1'b0}};
        wire [VW-1:0] t2 = quad[1] ? a1 << 5 : {VW{1'b0}};
        wire [VW-1:0] t3 = offset[3] ? a1 : {VW{1'b0}};
        wire [VW-1:0] t4 = offset[4] ? a1 << 1 : {VW{1'b0}};
        wire [VW-1:0] t5 = offset[5] ? a1 << 2 : {VW{1'b0}};
        wire [VW-1:0] t6 = offset[0] ? b1 : {VW{1'b0}};
        wire [VW-1:0] t7 = offset[1] ? b1 << 1 : {VW{1'b0}};
        wire [VW-1:0] t8 = offset[2] ? b1 << 2 : {VW{1'b0}};
        wire [VW-1:0] t9 = quad[2] ? a1 << 6 : {VW{1'b0}};
        wire [VW-1:0] t10 = quad[3] ? b1 << 4 : {VW{1'b0}};
        wire [VW-1:0] u0 = csa_sum(t0, t1, t2);
        wire [VW-1:0] u1 = csa_carry(t0, t1, t2);
        wire [VW-1:0] u2 = csa_sum(t3, t4, t5);
        wire [VW-1:0] u3 = csa_carry(t3, t4, t5);
        wire [VW-1:0] u4 = csa_sum(t6, t7, t8);
        wire [VW-1:0] u5 = csa_carry(t6, t7, t8);
        wire [VW-1:0] v0 = csa_sum(u0, u1, u2);
        wire [VW-1:0] v1 = csa_carry(u0, u1, u2);
        wire [VW-1:0] v2 = csa_sum(u3, u4, u5);
        wire [VW-1:0] v3 = csa_carry(u3, u4, u5);
        wire [VW-1:0] w0 = csa_sum(v0, v1, v2);
        wire [VW-1:0] w1 = csa_carry(v0, v1, v2);
        wire [VW-1:0] x0 = csa_sum(w0, w1, v3);
        wire [VW-1:0] x1 = csa_carry(w0, w1, v3);
        wire [VW-1:0] y0 = csa_sum(x0, x1, t9);
        wire [VW-1:0] y1 = csa_carry(x0, x1, t9);
        assign base[3*li+gi] = csa_sum(y0, y1, t10) + csa_carry(y0, y1, t10);
      end
    end
  endgenerate

  // box test of each lane's pixels, registered with the bases
  wire [19:0] t1_box = slot_box[20*t1_slot_q+:20];
  wire [3:0] in_box[0:1];
  generate
    for (li = 0; li < 2; li = li + 1) begin : g_box
      wire [3:0] quad = t1_quad_q[li];
      wire [3:0] qx = t1_qx_q[3:0] + {1'b0, quad[2:0]};
      wire [3:0] qy = t1_qy_q[3:0] + {3'd0, quad[3]};
      for (pi = 0; pi < 4; pi = pi + 1) begin : g_pixel
        wire [4:0] px = msaa_q ? {1'b0, qx[2:0], pi[0]} : {qx[3:0], pi[0]};
        wire [4:0] py = msaa_q ? {1'b0, qy[2:0], pi[1]} : {qy[3:0], pi[1]};
        assign in_box[li][pi] = (px >= t1_box[4:0]) && (px <= t1_box[9:5]) &&
            (py >= t1_box[14:10]) && (py <= t1_box[19:15]);
      end
    end
  endgenerate

  // Stage 2: four pixels per lane. The coefficients come from stage-1
  // registers, because the slot select has too much fanout to lead an add.
  wire [3:0] edge_ok[0:5];
  generate
    for (li = 0; li < 2; li = li + 1) begin : g_cover
      for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge
        wire [  21:0] coef_a = t2_a_q[22*gi+:22];
        wire [  21:0] coef_b = t2_b_q[22*gi+:22];
        wire [VW-1:0] step_x = {{(VW - 25) {coef_a[21]}}, coef_a, 3'd0};
        wire [VW-1:0] step_y = {{(VW - 25) {coef_b[21]}}, coef_b, 3'd0};
        wire [VW-1:0] lane0 = t2_base_q[3*li+gi];
        wire [VW-1:0] lane1 = lane0 + step_x;
        wire [VW-1:0] lane2 = lane0 + step_y;
        wire [VW-1:0] lane3 = csa_sum(lane0, step_x, step_y) + csa_carry(lane0, step_x, step_y);
        assign edge_ok[3*li+gi] = {!lane3[VW-1], !lane2[VW-1], !lane1[VW-1], !lane0[VW-1]};
      end
    end
  endgenerate

  wire t2_quad = t2_kind_q == IK_QUAD;
  wire [3:0] lane_cover0 = t2_quad ? (t2_in_box_q[0] & edge_ok[0] & edge_ok[1] & edge_ok[2]) : 4'd0;
  wire [3:0] lane_cover1 = (t2_quad && (t2_two_q || msaa_q)) ?
      (t2_in_box_q[1] & edge_ok[3] & edge_ok[4] & edge_ok[5]) : 4'd0;

  // At 4x the first pair of sample indices waits in rs_half_q for the second.
  wire t2_first_half = msaa_q && t2_valid_q && t2_quad && !t2_pair_q;
  wire [15:0] t2_cover = !t2_quad ? 16'd0 : msaa_q ? {lane_cover1, lane_cover0, rs_half_q} :
      {8'd0, lane_cover1, lane_cover0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_kind_q  <= IK_QUAD;
      t2_valid_q <= 1'b0;
      t2_kind_q  <= IK_QUAD;
      t2_pair_q  <= 1'b0;
      rs_valid_q <= 1'b0;
      rs_kind_q  <= IK_QUAD;
      rs_slot_q  <= 3'd0;
      rs_end_q   <= 1'b0;
      rs_cover_q <= 16'd0;
    end else if (advance) begin
      t1_valid_q <= bk_cv_valid;
      t1_kind_q  <= bk_cv_kind;
      t2_valid_q <= t1_valid_q;
      t2_kind_q  <= t1_kind_q;
      t2_pair_q  <= t1_pair_q;
      rs_valid_q <= t2_valid_q && !t2_first_half;
      rs_kind_q  <= t2_kind_q;
      rs_slot_q  <= t2_slot_q;
      rs_end_q   <= t2_end_q;
      rs_cover_q <= t2_cover;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      t1_slot_q <= bk_cv_slot;
      t1_qx_q <= bk_cv_qx;
      t1_qy_q <= bk_cv_qy;
      t1_quad_q[0] <= bk_cv_quad0;
      t1_quad_q[1] <= bk_cv_quad1;
      t1_two_q <= bk_cv_two;
      t1_pair_q <= bk_cv_pair;
      t1_end_q <= bk_cv_end;
      for (k = 0; k < 3; k = k + 1) t1_edge_q[k] <= bk_cv_edge[SW*k+:SW];
      t1_z_q <= bk_cv_z;

      t2_slot_q <= t1_slot_q;
      t2_qx_q <= t1_qx_q;
      t2_qy_q <= t1_qy_q;
      t2_quad_q[0] <= t1_quad_q[0];
      t2_quad_q[1] <= t1_quad_q[1];
      t2_two_q <= t1_two_q;
      t2_end_q <= t1_end_q;
      t2_z_q <= t1_z_q;
      for (k = 0; k < 6; k = k + 1) t2_base_q[k] <= base[k];
      t2_a_q <= t1_a;
      t2_b_q <= t1_b;
      t2_in_box_q[0] <= in_box[0];
      t2_in_box_q[1] <= in_box[1];

      if (t2_first_half) rs_half_q <= {lane_cover1, lane_cover0};
      rs_qx_q <= t2_qx_q;
      rs_qy_q <= t2_qy_q;
      rs_quad_q[0] <= t2_quad_q[0];
      rs_quad_q[1] <= t2_quad_q[1];
      rs_z_q <= t2_z_q;
    end
  end

  // read side: the head entry's lanes with a covered sample, lowest first
  wire qu_head = qu_rd_q;
  wire [15:0] hd_cover = qu_cover_q[qu_head];
  wire hd_quad = qu_kind_q[qu_head] == IK_QUAD;
  wire [3:0] hd_lanes = {|hd_cover[15:12], |hd_cover[11:8], |hd_cover[7:4], |hd_cover[3:0]};
  wire [3:0] hd_left = hd_lanes & ~qu_done_q;
  reg [1:0] hd_lane;
  always @(*) begin
    hd_lane = 2'd0;
    for (k = 3; k >= 0; k = k - 1) begin
      if (hd_left[k]) hd_lane = k[1:0];
    end
  end
  wire [3:0] hd_lane_bit = 4'd1 << hd_lane;
  wire hd_last = !hd_quad || (hd_left & ~hd_lane_bit) == 4'd0;
  wire qu_valid = qu_count_q != 2'd0;
  assign qu_pop = qu_valid && hd_last && qd_cv_ready;
  wire [3:0] hd_quad_idx = !hd_quad ? 4'd0 :
      (!msaa_q && hd_lane[0]) ? qu_quad1_q[qu_head] : qu_quad0_q[qu_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qu_count_q <= 2'd0;
      qu_wr_q <= 1'b0;
      qu_rd_q <= 1'b0;
      qu_done_q <= 4'd0;
    end else begin
      qu_count_q <= qu_count_q + {1'b0, qu_push} - {1'b0, qu_pop};
      if (qu_push) qu_wr_q <= !qu_wr_q;
      if (qu_pop) qu_rd_q <= !qu_rd_q;
      if (qu_pop) qu_done_q <= 4'd0;
      else if (qu_valid && qd_cv_ready) qu_done_q <= qu_done_q | hd_lane_bit;
    end
  end

  // An empty last result hands its end flag to the queue tail of the same
  // primitive when that is not leaving, else it goes on as a slot-release item.
  always @(posedge clk) begin
    if (qu_push) begin
      qu_kind_q[qu_wr_q] <= rs_empty ? IK_PEND : rs_kind_q;
      qu_slot_q[qu_wr_q] <= rs_slot_q;
      qu_qx_q[qu_wr_q] <= rs_qx_q;
      qu_qy_q[qu_wr_q] <= rs_qy_q;
      qu_quad0_q[qu_wr_q] <= rs_quad_q[0];
      qu_quad1_q[qu_wr_q] <= rs_quad_q[1];
      qu_end_q[qu_wr_q] <= rs_end_q;
      qu_z_q[qu_wr_q] <= rs_z_q;
      qu_cover_q[qu_wr_q] <= rs_cover_q;
    end
    if (rs_merge) qu_end_q[qu_tail] <= 1'b1;
  end

  assign cv_qd_valid  = qu_valid;
  assign cv_qd_kind   = qu_kind_q[qu_head];
  assign cv_qd_slot   = qu_slot_q[qu_head];
  assign cv_qd_qx     = qu_qx_q[qu_head] + {8'd0, hd_quad_idx[2:0]};
  assign cv_qd_qy     = qu_qy_q[qu_head] + {10'd0, hd_quad_idx[3]};
  assign cv_qd_quad   = hd_quad_idx;
  assign cv_qd_sample = msaa_q ? hd_lane : 2'd0;
  assign cv_qd_first  = !msaa_q || qu_done_q == 4'd0;
  assign cv_qd_last   = !msaa_q || hd_last;
  assign cv_qd_end    = qu_end_q[qu_head] && hd_last && hd_quad;
  assign cv_qd_cover  = hd_cover[4*hd_lane+:4];
  assign cv_qd_z      = qu_z_q[qu_head];

endmodule
