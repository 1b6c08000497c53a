// Rasterizer quad stage: exact sample coverage and sample depth
//
// One quad (one sample index at 4x) enters per clock. Coverage is tested on
// the four pixels from the saturated segment edge values, and depth is
// evaluated from the quad's top-left plane value in split adds. All stages
// advance together.

module tn_rast_quad (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,
    input wire cfg_depth_fmt,

    input  wire        bk_qd_valid,
    output wire        qd_bk_ready,
    input  wire [ 2:0] bk_qd_kind,
    input  wire [ 1:0] bk_qd_slot,
    input  wire [10:0] bk_qd_qx,
    input  wire [10:0] bk_qd_qy,
    input  wire [ 1:0] bk_qd_quad,
    input  wire [ 1:0] bk_qd_sample,
    input  wire        bk_qd_last,
    input  wire [86:0] bk_qd_edge,
    input  wire [57:0] bk_qd_z,
    input  wire [19:0] bk_qd_tile,

    input wire [ 4*48-1:0] slot_box,
    input wire [ 4*66-1:0] slot_a,
    input wire [ 4*66-1:0] slot_b,
    input wire [ 4*72-1:0] slot_a3,
    input wire [ 4*39-1:0] slot_gx,
    input wire [ 4*39-1:0] slot_gy,
    input wire [ 4*41-1:0] slot_gx3,
    input wire [4*176-1:0] slot_zoff,

    output wire        qd_is_valid,
    input  wire        is_qd_ready,
    output wire [ 2:0] qd_is_kind,
    output wire [ 1:0] qd_is_slot,
    output wire [10:0] qd_is_qx,
    output wire [10:0] qd_is_qy,
    output wire [ 1:0] qd_is_sample,
    output wire        qd_is_last,
    output wire [ 3:0] qd_is_cover,
    output wire [95:0] qd_is_depth,
    output wire [57:0] qd_is_zq,
    output wire [19:0] qd_is_tile
);

  // The shared include holds every unit's constants, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] IK_QUAD = 3'd0;

  localparam integer SW = 29;
  localparam integer VW = 31;
  localparam integer ZW = TN_ZP_W;
  localparam integer ZL = 29;
  localparam integer PW = 48;
  localparam integer PL = 24;
  localparam integer ZOFF_W = 44;

  integer k;
  genvar gi;
  genvar pi;

  // stage registers
  reg [4:0] valid_q;
  reg [2:0] kind_q[1:5];
  reg [1:0] slot_q[1:5];
  reg [10:0] qx_q[1:5];
  reg [10:0] qy_q[1:5];
  reg [1:0] sample_q[1:5];
  reg last_q[1:5];
  reg [19:0] tile_q[1:5];

  reg [1:0] s1_quad_q;
  reg [SW-1:0] s1_edge_q[0:2];
  reg [ZW-1:0] s1_z_q;

  reg [VW-1:0] s2_base_q[0:2];
  reg [ZW-ZL-1:0] s2_zhi_q;
  reg [ZL-1:0] s2_zlo_q;
  reg s2_zcy_q;

  reg [3:0] s3_cover_q;
  reg [ZW-1:0] s3_zq_q;

  reg [3:0] s4_cover_q;
  reg [ZW-1:0] s4_zq_q;
  reg [PL-1:0] s4_lo_q[0:3];
  reg s4_cy_q[0:3];

  reg [3:0] s5_cover_q;
  reg [ZW-1:0] s5_zq_q;
  reg [95:0] s5_depth_q;

  wire advance = !valid_q[4] || is_qd_ready;
  assign qd_bk_ready = advance;

  // coefficient times 0..7, sign-extended to 26 bits
  function [25:0] times7;
    input [21:0] coef;
    input [2:0] n;
    reg [25:0] wide;
    begin
      wide   = {{4{coef[21]}}, coef};
      times7 = (n[2] ? wide << 2 : 26'd0) + (n[1] ? wide << 1 : 26'd0) + (n[0] ? wide : 26'd0);
    end
  endfunction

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

  // item fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 5'd0;
    end else if (advance) begin
      valid_q <= {valid_q[3:0], bk_qd_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      kind_q[1] <= bk_qd_kind;
      slot_q[1] <= bk_qd_slot;
      qx_q[1] <= bk_qd_qx;
      qy_q[1] <= bk_qd_qy;
      sample_q[1] <= bk_qd_sample;
      last_q[1] <= bk_qd_last;
      tile_q[1] <= bk_qd_tile;
      for (k = 2; k <= 5; k = k + 1) begin
        kind_q[k] <= kind_q[k-1];
        slot_q[k] <= slot_q[k-1];
        qx_q[k] <= qx_q[k-1];
        qy_q[k] <= qy_q[k-1];
        sample_q[k] <= sample_q[k-1];
        last_q[k] <= last_q[k-1];
        tile_q[k] <= tile_q[k-1];
      end
      s1_quad_q <= bk_qd_quad;
      for (k = 0; k < 3; k = k + 1) s1_edge_q[k] <= bk_qd_edge[SW*k+:SW];
      s1_z_q <= bk_qd_z;
    end
  end

  // stage 2: quad base values and the low half of the quad plane value
  wire [65:0] s1_a = slot_a[66*slot_q[1]+:66];
  wire [65:0] s1_b = slot_b[66*slot_q[1]+:66];
  wire [71:0] s1_a3 = slot_a3[72*slot_q[1]+:72];
  wire [38:0] s1_gx = slot_gx[39*slot_q[1]+:39];
  wire [40:0] s1_gx3 = slot_gx3[41*slot_q[1]+:41];
  wire [5:0] s1_offset = sample_offset(cfg_msaa, sample_q[1]);

  reg [ZW-1:0] s1_gquad;
  always @(*) begin
    case (s1_quad_q)
      2'd0: s1_gquad = {ZW{1'b0}};
      2'd1: s1_gquad = {{(ZW - 43) {s1_gx[38]}}, s1_gx, 4'd0};
      2'd2: s1_gquad = {{(ZW - 44) {s1_gx[38]}}, s1_gx, 5'd0};
      default: s1_gquad = {{(ZW - 45) {s1_gx3[40]}}, s1_gx3, 4'd0};
    endcase
  end
  wire [ZL:0] s1_zlo_sum = {1'b0, s1_z_q[ZL-1:0]} + {1'b0, s1_gquad[ZL-1:0]};

  wire [VW-1:0] s1_base[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_base
      wire [  21:0] coef_a = s1_a[22*gi+:22];
      wire [  21:0] coef_b = s1_b[22*gi+:22];
      wire [  23:0] coef_a3 = s1_a3[24*gi+:24];
      reg  [VW-1:0] quad_step;
      always @(*) begin
        case (s1_quad_q)
          2'd0: quad_step = {VW{1'b0}};
          2'd1: quad_step = {{(VW - 26) {coef_a[21]}}, coef_a, 4'd0};
          2'd2: quad_step = {{(VW - 27) {coef_a[21]}}, coef_a, 5'd0};
          default: quad_step = {{(VW - 28) {coef_a3[23]}}, coef_a3, 4'd0};
        endcase
      end
      wire [25:0] off_x = times7(coef_a, s1_offset[5:3]);
      wire [25:0] off_y = times7(coef_b, s1_offset[2:0]);
      assign s1_base[gi] = {{(VW - SW) {s1_edge_q[gi][SW-1]}}, s1_edge_q[gi]} + quad_step +
          {{(VW - 26) {off_x[25]}}, off_x} + {{(VW - 26) {off_y[25]}}, off_y};
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      for (k = 0; k < 3; k = k + 1) s2_base_q[k] <= s1_base[k];
      s2_zhi_q <= s1_z_q[ZW-1:ZL] + s1_gquad[ZW-1:ZL];
      s2_zlo_q <= s1_zlo_sum[ZL-1:0];
      s2_zcy_q <= s1_zlo_sum[ZL];
    end
  end

  // stage 3: coverage of the four pixels, quad plane value resolved
  wire [65:0] s2_a = slot_a[66*slot_q[2]+:66];
  wire [65:0] s2_b = slot_b[66*slot_q[2]+:66];
  wire [47:0] s2_box = slot_box[48*slot_q[2]+:48];
  wire [3:0] s2_edge_ok[0:2];
  wire [3:0] s2_in_box;
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_cover
      wire [  21:0] coef_a = s2_a[22*gi+:22];
      wire [  21:0] coef_b = s2_b[22*gi+:22];
      wire [VW-1:0] step_x = {{(VW - 25) {coef_a[21]}}, coef_a, 3'd0};
      wire [VW-1:0] step_y = {{(VW - 25) {coef_b[21]}}, coef_b, 3'd0};
      wire [VW-1:0] lane0 = s2_base_q[gi];
      wire [VW-1:0] lane1 = s2_base_q[gi] + step_x;
      wire [VW-1:0] lane2 = s2_base_q[gi] + step_y;
      wire [VW-1:0] lane3 = s2_base_q[gi] + step_x + step_y;
      assign s2_edge_ok[gi] = {!lane3[VW-1], !lane2[VW-1], !lane1[VW-1], !lane0[VW-1]};
    end
    for (pi = 0; pi < 4; pi = pi + 1) begin : g_box
      wire [11:0] px = {qx_q[2], pi[0]};
      wire [11:0] py = {qy_q[2], pi[1]};
      assign s2_in_box[pi] = (px >= s2_box[11:0]) && (px <= s2_box[23:12]) &&
          (py >= s2_box[35:24]) && (py <= s2_box[47:36]);
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      s3_cover_q <= (kind_q[2] == IK_QUAD) ?
          (s2_in_box & s2_edge_ok[0] & s2_edge_ok[1] & s2_edge_ok[2]) : 4'd0;
      s3_zq_q <= {s2_zhi_q + {{(ZW - ZL - 1) {1'b0}}, s2_zcy_q}, s2_zlo_q};
    end
  end

  // stages 4 and 5: sample depth, low half then high half and clamp
  function [23:0] clamp_depth;
    input [PW-1:0] value;
    input d16;
    reg [23:0] z;
    begin
      if (value[PW-1]) z = 24'd0;
      else if (value[PW-2:42] != {(PW - 43) {1'b0}}) z = 24'hff_ffff;
      else z = value[41:18];
      clamp_depth = d16 ? {8'd0, z[23:8]} : z;
    end
  endfunction

  wire [PW-1:0] s3_terms_s[0:3];
  wire [PW-1:0] s3_terms_c[0:3];
  wire [PW-1:0] s4_terms_s[0:3];
  wire [PW-1:0] s4_terms_c[0:3];

  // Both stages rebuild the same carry-save terms from the stable slot and
  // the carried plane value, so only the low sums are registered.
  generate
    for (pi = 0; pi < 4; pi = pi + 1) begin : g_depth
      tn_rast_depth_terms u_terms3 (
          .zq   (s3_zq_q),
          .zoff (slot_zoff[176*slot_q[3]+ZOFF_W*sample_q[3]+:ZOFF_W]),
          .gx   (slot_gx[39*slot_q[3]+:39]),
          .gy   (slot_gy[39*slot_q[3]+:39]),
          .pixel(pi[1:0]),
          .sum  (s3_terms_s[pi]),
          .carry(s3_terms_c[pi])
      );
      tn_rast_depth_terms u_terms4 (
          .zq   (s4_zq_q),
          .zoff (slot_zoff[176*slot_q[4]+ZOFF_W*sample_q[4]+:ZOFF_W]),
          .gx   (slot_gx[39*slot_q[4]+:39]),
          .gy   (slot_gy[39*slot_q[4]+:39]),
          .pixel(pi[1:0]),
          .sum  (s4_terms_s[pi]),
          .carry(s4_terms_c[pi])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      s4_cover_q <= s3_cover_q;
      s4_zq_q <= s3_zq_q;
      for (k = 0; k < 4; k = k + 1) begin
        {s4_cy_q[k], s4_lo_q[k]} <= {1'b0, s3_terms_s[k][PL-1:0]} + {1'b0, s3_terms_c[k][PL-1:0]};
      end
      s5_cover_q <= s4_cover_q;
      s5_zq_q <= s4_zq_q;
      for (k = 0; k < 4; k = k + 1) begin
        s5_depth_q[24*k+:24] <= clamp_depth(
            {
              s4_terms_s[k][PW-1:PL] + s4_terms_c[k][PW-1:PL] +
                  {{(PW - PL - 1) {1'b0}}, s4_cy_q[k]},
              s4_lo_q[k]
            },
            cfg_depth_fmt
        );
      end
    end
  end

  assign qd_is_valid  = valid_q[4];
  assign qd_is_kind   = kind_q[5];
  assign qd_is_slot   = slot_q[5];
  assign qd_is_qx     = qx_q[5];
  assign qd_is_qy     = qy_q[5];
  assign qd_is_sample = sample_q[5];
  assign qd_is_last   = last_q[5];
  assign qd_is_cover  = s5_cover_q;
  assign qd_is_depth  = s5_depth_q;
  assign qd_is_zq     = s5_zq_q;
  assign qd_is_tile   = tile_q[5];

endmodule
