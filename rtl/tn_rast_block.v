// Rasterizer traversal: segments of the box, conservative quad mask, candidates
//
// A segment is two quad rows of an 8x8-quad block, eight quads wide. We walk
// the segments of the primitive's box, stepping the edge and depth values by
// one segment or two quad rows per clock, and take the next primitive in the
// clock its last segment leaves. Each segment gets a conservative mask from
// the corners of each quad's sample box, an empty one is dropped, and the
// candidates go to the exact test two quads per clock at 1x and one quad per
// two clocks at 4x (two sample indices each). The primitive's last candidates
// carry an end flag that frees its slot at the issue stage.

module tn_rast_block (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,

    input  wire         st_bk_valid,
    output wire         bk_st_ready,
    input  wire [  2:0] st_bk_kind,
    input  wire [  2:0] st_bk_slot,
    input  wire [ 35:0] st_bk_tile,
    input  wire [191:0] st_bk_edge,
    input  wire [ 57:0] st_bk_z,

    input wire [8*20-1:0] slot_box,
    input wire [8*66-1:0] slot_a,
    input wire [8*66-1:0] slot_b,
    input wire [8*43-1:0] slot_gx,
    input wire [8*43-1:0] slot_gy,
    input wire [     7:0] slot_empty,

    output wire        bk_cv_valid,
    input  wire        cv_bk_ready,
    output wire [ 2:0] bk_cv_kind,
    output wire [ 2:0] bk_cv_slot,
    output wire [10:0] bk_cv_qx,
    output wire [10:0] bk_cv_qy,
    output wire [ 3:0] bk_cv_quad0,
    output wire [ 3:0] bk_cv_quad1,
    output wire        bk_cv_two,
    output wire        bk_cv_pair,
    output wire        bk_cv_end,
    output wire [89:0] bk_cv_edge,
    output wire [42:0] bk_cv_z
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
  localparam [2:0] IK_TBEGIN = 3'd2;
  localparam [2:0] IK_PEND = 3'd4;

  localparam integer RW = 33;
  localparam integer SW = 30;
  localparam integer ZW = TN_ZP_W;
  localparam integer ZL = 29;
  localparam integer ZH = ZW - ZL;
  localparam integer EL = 21;
  localparam integer EH = 21;
  localparam integer EPACK = EL + 1 + 2 * EH;
  localparam integer KW = 28;

  integer k;
  genvar gi;

  // traversal, edge and depth walked per segment and per row
  reg [7:0] tile_x_q;
  reg [7:0] tile_y_q;
  reg tr_busy_q;
  reg tr_pend_q;
  reg [2:0] tr_slot_q;
  reg [10:0] tr_qy_q;
  reg [10:0] tr_qy_end_q;
  reg [10:0] tr_qx_q;
  reg [10:0] tr_qx0_q;
  reg [3:0] tr_width_q;
  reg tr_seg_q;
  reg [RW-1:0] tr_erow_q[0:2];
  reg [RW-1:0] tr_eseg_q[0:2];
  reg [KW-1:0] tr_corner_q[0:5];
  reg [ZH-1:0] tr_zrow_hi_q;
  reg [ZL-1:0] tr_zrow_lo_q;
  reg tr_zrow_cy_q;
  reg [ZH-1:0] tr_zseg_hi_q;
  reg [ZL-1:0] tr_zseg_lo_q;
  reg tr_zseg_cy_q;

  // traversal output register
  reg sg_in_valid_q;
  reg [2:0] sg_in_kind_q;
  reg [2:0] sg_in_slot_q;
  reg [10:0] sg_in_qy_q;
  reg [10:0] sg_in_qx_q;
  reg [15:0] sg_in_cols_q;
  reg sg_in_end_q;
  reg [RW-1:0] sg_in_eseg_q[0:2];
  reg [RW-1:0] sg_in_ecorner_q[0:5];
  reg [ZH-1:0] sg_in_zhi_q;
  reg [ZL-1:0] sg_in_zlo_q;
  reg sg_in_zcy_q;

  // segment values
  reg cm_in_valid_q;
  reg [2:0] cm_in_kind_q;
  reg [2:0] cm_in_slot_q;
  reg [10:0] cm_in_qy_q;
  reg [10:0] cm_in_qx_q;
  reg [15:0] cm_in_mask_q;
  reg cm_in_end_q;
  reg [SW-1:0] cm_in_eseg_q[0:2];
  reg [ZW-1:0] cm_in_z_q;

  // next non-empty segment
  reg rd_valid_q;
  reg [2:0] rd_kind_q;
  reg [2:0] rd_slot_q;
  reg [10:0] rd_qy_q;
  reg [10:0] rd_qx_q;
  reg [15:0] rd_mask_q;
  reg rd_end_q;
  reg [SW-1:0] rd_eseg_q[0:2];
  reg [ZW-1:0] rd_z_q;

  // held segment, emitted quad by quad
  reg en_valid_q;
  reg en_end_q;
  reg [2:0] en_kind_q;
  reg [2:0] en_slot_q;
  reg [10:0] en_qy_q;
  reg [10:0] en_qx_q;
  reg [15:0] en_mask_q;
  reg en_pair_q;
  reg [SW-1:0] en_eseg_q[0:2];
  reg [ZW-1:0] en_z_q;

  // slot views
  wire [3:0] box_qx0 = slot_box[20*st_bk_slot+1+:4];
  wire [3:0] box_qx1 = slot_box[20*st_bk_slot+6+:4];
  wire [3:0] box_qy0 = slot_box[20*st_bk_slot+11+:4];
  wire [3:0] box_qy1 = slot_box[20*st_bk_slot+16+:4];
  wire [10:0] tile_qx = msaa_q ? {tile_x_q, 3'd0} : {tile_x_q[6:0], 4'd0};
  wire [10:0] tile_qy = msaa_q ? {tile_y_q, 3'd0} : {tile_y_q[6:0], 4'd0};
  wire [10:0] tr_qx0 = tile_qx | {7'd0, box_qx0};
  wire [3:0] tr_qx1 = tile_qx[3:0] | box_qx1;
  wire [10:0] tr_qy0 = tile_qy | {7'd0, box_qy0};
  wire [10:0] tr_qy1 = tile_qy | {7'd0, box_qy1};
  wire [65:0] st_a = slot_a[66*st_bk_slot+:66];
  wire [65:0] st_b = slot_b[66*st_bk_slot+:66];
  wire [65:0] tr_a = slot_a[66*tr_slot_q+:66];
  wire [65:0] tr_b = slot_b[66*tr_slot_q+:66];
  // The plane is kept modulo 2^ZW, so gradient bits shifted past it are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TN_GRAD_W-1:0] tr_gx = slot_gx[TN_GRAD_W*tr_slot_q+:TN_GRAD_W];
  wire [TN_GRAD_W-1:0] tr_gy = slot_gy[TN_GRAD_W*tr_slot_q+:TN_GRAD_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [65:0] sg_a = slot_a[66*sg_in_slot_q+:66];

  // pipeline handshakes
  wire en_last_out;
  wire en_free = !en_valid_q || (en_last_out && cv_bk_ready);
  wire rd_advance = !rd_valid_q || en_free;
  wire [15:0] cm_mask;

  // An empty last segment hands its end flag to the newest held segment of
  // the same primitive, and only becomes a slot-release item when none is
  // held. A slot is never reused while its primitive is still in here.
  wire cm_empty = cm_in_valid_q && cm_in_kind_q == IK_QUAD && cm_mask == 16'd0;
  wire cm_merge_rd = cm_empty && cm_in_end_q && rd_valid_q && rd_kind_q == IK_QUAD &&
      rd_slot_q == cm_in_slot_q;
  wire cm_merge_en = cm_empty && cm_in_end_q && !rd_valid_q && en_valid_q &&
      en_kind_q == IK_QUAD && en_slot_q == cm_in_slot_q;
  wire cm_drop = cm_empty && (!cm_in_end_q || cm_merge_rd || cm_merge_en);
  wire cm_advance = !cm_in_valid_q || rd_advance || cm_drop;
  wire sg_advance = !sg_in_valid_q || cm_advance;
  // A primitive is taken in the clock its predecessor's last segment
  // leaves, a marker only when the walk is idle.
  wire tr_idle = !tr_busy_q && !tr_pend_q;
  wire tr_last;
  wire tr_free = tr_idle || (tr_busy_q && tr_last && st_bk_kind == IK_QUAD);
  assign bk_st_ready = tr_free && sg_advance;
  wire st_take = st_bk_valid && bk_st_ready;
  wire st_prim = st_bk_kind == IK_QUAD;

  // start values, high halves resolved here
  wire [RW-1:0] st_erow[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_start
      wire [EPACK-1:0] pack = st_bk_edge[EPACK*gi+:EPACK];
      wire [EH-1:0] high = pack[EL+1+:EH] + pack[EL+1+EH+:EH] + {{(EH - 1) {1'b0}}, pack[EL]};
      wire [31:0] value = saturate32({high, pack[EL-1:0]});
      assign st_erow[gi] = {value[31], value};
    end
  endgenerate
  wire [ZH-1:0] st_zhi = st_bk_z[ZL+1+:ZH] + st_bk_z[ZL+1+ZH+:ZH] + {{(ZH - 1) {1'b0}}, st_bk_z[ZL]};

  // Offset from a quad's top-left corner to the sample-box corner where each
  // edge is largest, A*xo + B*yo in eighths. The box spans 4..12 at 1x and
  // 1..15 at 4x, and 15c is formed as 16c + ~c + 1. Entries 3 to 5 hold the
  // same offset for the segment's second quad row.
  wire [KW-1:0] st_corner[0:5];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_corner
      wire [21:0] coef_a = st_a[22*gi+:22];
      wire [21:0] coef_b = st_b[22*gi+:22];
      wire up_a = !coef_a[21];
      wire up_b = !coef_b[21];
      wire [KW-1:0] a1 = {{(KW - 22) {coef_a[21]}}, coef_a};
      wire [KW-1:0] b1 = {{(KW - 22) {coef_b[21]}}, coef_b};
      wire [KW-1:0] ta_low = msaa_q ? (up_a ? ~a1 : a1) : a1 << 2;
      wire [KW-1:0] ta_high = up_a ? (msaa_q ? a1 << 4 : a1 << 3) : {KW{1'b0}};
      wire [KW-1:0] tb_low = msaa_q ? (up_b ? ~b1 : b1) : b1 << 2;
      wire [KW-1:0] tb_high = up_b ? (msaa_q ? b1 << 4 : b1 << 3) : {KW{1'b0}};
      wire [KW-1:0] sum1 = ta_low ^ ta_high ^ tb_low;
      wire [KW-1:0] carry1 = {
        (ta_low[KW-2:0] & ta_high[KW-2:0]) | (ta_low[KW-2:0] & tb_low[KW-2:0]) |
            (ta_high[KW-2:0] & tb_low[KW-2:0]),
        msaa_q && up_a
      };
      wire [KW-1:0] sum2 = sum1 ^ carry1 ^ tb_high;
      wire [KW-1:0] carry2 = {
        (sum1[KW-2:0] & carry1[KW-2:0]) | (sum1[KW-2:0] & tb_high[KW-2:0]) |
            (carry1[KW-2:0] & tb_high[KW-2:0]),
        msaa_q && up_b
      };
      wire [KW-1:0] b16 = b1 << 4;
      wire [KW-1:0] sum3 = sum2 ^ carry2 ^ b16;
      wire [KW-1:0] carry3 = {
        (sum2[KW-2:0] & carry2[KW-2:0]) | (sum2[KW-2:0] & b16[KW-2:0]) |
            (carry2[KW-2:0] & b16[KW-2:0]),
        1'b0
      };
      assign st_corner[gi]   = sum2 + carry2;
      assign st_corner[gi+3] = sum3 + carry3;
    end
  endgenerate

  function [31:0] saturate32;
    input [EL+EH-1:0] value;
    begin
      if (!value[EL+EH-1] && value[EL+EH-2:31] != {(EL + EH - 32) {1'b0}})
        saturate32 = 32'h7fff_ffff;
      else if (value[EL+EH-1] && value[EL+EH-2:31] != {(EL + EH - 32) {1'b1}})
        saturate32 = 32'h8000_0000;
      else saturate32 = value[31:0];
    end
  endfunction

  // row and segment steps
  // A segment starts at the box's first quad column, not on an 8-quad grid,
  // so a box up to eight quads wide takes one segment per row. The box lies
  // in one tile, so a row never needs more than two.
  wire [3:0] tr_width = tr_qx1 - tr_qx0[3:0];
  wire tr_row_end = tr_seg_q == tr_width_q[3];
  wire [7:0] tr_cols = (!tr_seg_q && tr_width_q[3]) ? 8'hff : 8'hff >> (3'd7 - tr_width_q[2:0]);
  wire tr_one_row = tr_qy_q == tr_qy_end_q;
  assign tr_last = tr_row_end && (tr_one_row || (tr_qy_q + 11'd1 == tr_qy_end_q));
  wire [RW-1:0] tr_erow_next[0:2];
  wire [RW-1:0] tr_eseg_next[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_row_step
      wire [21:0] coef_a = tr_a[22*gi+:22];
      wire [21:0] coef_b = tr_b[22*gi+:22];
      assign tr_erow_next[gi] = tr_erow_q[gi] + {{(RW - 27) {coef_b[21]}}, coef_b, 5'd0};
      assign tr_eseg_next[gi] = tr_eseg_q[gi] + {{(RW - 29) {coef_a[21]}}, coef_a, 7'd0};
    end
  endgenerate

  // Depth keeps a deferred carry between its halves, so each step is two
  // short adds. The value is {hi + cy, lo}.
  wire [ZW-1:0] tr_gyrow = {tr_gy[ZW-6:0], 5'd0};
  wire [ZW-1:0] tr_gxseg = {tr_gx[ZW-8:0], 7'd0};
  wire [ZL:0] tr_zrow_lo_next = {1'b0, tr_zrow_lo_q} + {1'b0, tr_gyrow[ZL-1:0]};
  wire [ZH-1:0] tr_zrow_hi_next = tr_zrow_hi_q + tr_gyrow[ZW-1:ZL] +
      {{(ZH - 1) {1'b0}}, tr_zrow_cy_q};
  wire [ZL:0] tr_zseg_lo_next = {1'b0, tr_zseg_lo_q} + {1'b0, tr_gxseg[ZL-1:0]};
  wire [ZH-1:0] tr_zseg_hi_next = tr_zseg_hi_q + tr_gxseg[ZW-1:ZL] +
      {{(ZH - 1) {1'b0}}, tr_zseg_cy_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_x_q      <= 8'd0;
      tile_y_q      <= 8'd0;
      tr_busy_q     <= 1'b0;
      tr_pend_q     <= 1'b0;
      tr_slot_q     <= 3'd0;
      sg_in_valid_q <= 1'b0;
      sg_in_kind_q  <= IK_QUAD;
      sg_in_slot_q  <= 3'd0;
    end else if (sg_advance) begin
      sg_in_valid_q <= 1'b0;
      if (tr_busy_q) begin
        sg_in_valid_q <= 1'b1;
        sg_in_kind_q  <= IK_QUAD;
        sg_in_slot_q  <= tr_slot_q;
        if (tr_last) tr_busy_q <= 1'b0;
      end else if (tr_pend_q) begin
        sg_in_valid_q <= 1'b1;
        sg_in_kind_q  <= IK_PEND;
        sg_in_slot_q  <= tr_slot_q;
        tr_pend_q     <= 1'b0;
      end
      if (st_take && st_prim) begin
        tr_slot_q <= st_bk_slot;
        tr_busy_q <= !slot_empty[st_bk_slot];
        tr_pend_q <= slot_empty[st_bk_slot];
      end else if (st_take) begin
        sg_in_valid_q <= 1'b1;
        sg_in_kind_q  <= st_bk_kind;
        sg_in_slot_q  <= st_bk_slot;
      end
      if (st_take && st_bk_kind == IK_TBEGIN) begin
        tile_x_q <= st_bk_tile[TN_TD_TX+:TN_TILE_XY_W];
        tile_y_q <= st_bk_tile[TN_TD_TY+:TN_TILE_XY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (sg_advance) begin
      if (tr_busy_q) begin
        sg_in_qy_q   <= tr_qy_q;
        sg_in_qx_q   <= tr_qx_q;
        sg_in_cols_q <= {tr_one_row ? 8'd0 : tr_cols, tr_cols};
        sg_in_end_q  <= tr_last;
        for (k = 0; k < 3; k = k + 1) begin
          sg_in_eseg_q[k] <= tr_eseg_q[k];
          sg_in_ecorner_q[k] <= tr_eseg_q[k] + {{(RW - KW) {tr_corner_q[k][KW-1]}}, tr_corner_q[k]};
          sg_in_ecorner_q[k+3] <= tr_eseg_q[k] +
              {{(RW - KW) {tr_corner_q[k+3][KW-1]}}, tr_corner_q[k+3]};
        end
        sg_in_zhi_q <= tr_zseg_hi_q;
        sg_in_zlo_q <= tr_zseg_lo_q;
        sg_in_zcy_q <= tr_zseg_cy_q;
        if (tr_row_end) begin
          tr_qx_q  <= tr_qx0_q;
          tr_seg_q <= 1'b0;
          tr_qy_q  <= tr_qy_q + 11'd2;
          for (k = 0; k < 3; k = k + 1) begin
            tr_erow_q[k] <= tr_erow_next[k];
            tr_eseg_q[k] <= tr_erow_next[k];
          end
          tr_zrow_hi_q <= tr_zrow_hi_next;
          tr_zrow_lo_q <= tr_zrow_lo_next[ZL-1:0];
          tr_zrow_cy_q <= tr_zrow_lo_next[ZL];
          tr_zseg_hi_q <= tr_zrow_hi_next;
          tr_zseg_lo_q <= tr_zrow_lo_next[ZL-1:0];
          tr_zseg_cy_q <= tr_zrow_lo_next[ZL];
        end else begin
          tr_qx_q  <= tr_qx_q + 11'd8;
          tr_seg_q <= 1'b1;
          for (k = 0; k < 3; k = k + 1) tr_eseg_q[k] <= tr_eseg_next[k];
          tr_zseg_hi_q <= tr_zseg_hi_next;
          tr_zseg_lo_q <= tr_zseg_lo_next[ZL-1:0];
          tr_zseg_cy_q <= tr_zseg_lo_next[ZL];
        end
      end

      // Markers carry their tile descriptor in the depth field.
      if (st_take && !st_prim) begin
        {sg_in_zhi_q, sg_in_zlo_q} <= {{(ZW - TN_TD_W) {1'b0}}, st_bk_tile};
        sg_in_zcy_q <= 1'b0;
      end

      if (st_take && st_prim) begin
        tr_qy_q <= tr_qy0;
        tr_qy_end_q <= tr_qy1;
        tr_qx_q <= tr_qx0;
        tr_qx0_q <= tr_qx0;
        tr_width_q <= tr_width;
        tr_seg_q <= 1'b0;
        for (k = 0; k < 3; k = k + 1) begin
          tr_erow_q[k] <= st_erow[k];
          tr_eseg_q[k] <= st_erow[k];
          tr_corner_q[k] <= st_corner[k];
          tr_corner_q[k+3] <= st_corner[k+3];
        end
        tr_zrow_hi_q <= st_zhi;
        tr_zrow_lo_q <= st_bk_z[ZL-1:0];
        tr_zrow_cy_q <= 1'b0;
        tr_zseg_hi_q <= st_zhi;
        tr_zseg_lo_q <= st_bk_z[ZL-1:0];
        tr_zseg_cy_q <= 1'b0;
      end
    end
  end

  // Segment values saturate at 2^29. The quad stage adds at most about
  // 2^28.4 to reach the far sample of the last quad, so a saturated value
  // keeps its sign there.
  function [SW-1:0] saturate;
    input [RW-1:0] value;
    begin
      if (!value[RW-1] && value[RW-2:SW-1] != {(RW - SW) {1'b0}})
        saturate = {1'b0, {(SW - 1) {1'b1}}};
      else if (value[RW-1] && value[RW-2:SW-1] != {(RW - SW) {1'b1}})
        saturate = {1'b1, {(SW - 1) {1'b0}}};
      else saturate = value[SW-1:0];
    end
  endfunction

  wire [SW-1:0] sg_ecorner_sat[0:5];
  generate
    for (gi = 0; gi < 6; gi = gi + 1) begin : g_corner_sat
      assign sg_ecorner_sat[gi] = saturate(sg_in_ecorner_q[gi]);
    end
  endgenerate

  // Conservative mask. Each edge is tested at the corner of the quad's sample
  // box where it is largest. Quad steps are 16 eighths, so the corner value
  // is compared at that scale, which keeps the test exact. The mask is
  // registered, so the empty-segment drop stays off the adder path. Every quad takes
  // one carry-save level and one add, with 7A formed as 8A + ~A + 1.
  wire [15:0] sg_edge_ok[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_cons
      wire [21:0] coef_a = sg_a[22*gi+:22];
      wire [26:0] one_a = {{5{coef_a[21]}}, coef_a};
      wire [26:0] two_a = {{4{coef_a[21]}}, coef_a, 1'b0};
      wire [26:0] four_a = {{3{coef_a[21]}}, coef_a, 2'b0};
      wire [26:0] eight_a = {{2{coef_a[21]}}, coef_a, 3'b0};
      genvar ri;
      genvar qi;
      for (ri = 0; ri < 2; ri = ri + 1) begin : g_row
        wire [SW-5:0] corner = sg_ecorner_sat[3*ri+gi][SW-1:4];
        wire [  26:0] base = {{(31 - SW) {corner[SW-5]}}, corner};
        for (qi = 0; qi < 8; qi = qi + 1) begin : g_quad
          wire [26:0] term_p = (qi == 7) ? eight_a : (qi % 2 == 1) ? one_a :
              (qi % 4 >= 2) ? two_a : (qi == 4) ? four_a : 27'd0;
          wire [26:0] term_q = (qi == 7) ? ~one_a : (qi == 3) ? two_a :
              (qi == 5 || qi == 6) ? four_a : 27'd0;
          wire [26:0] part_s = base ^ term_p ^ term_q;
          wire [26:0] part_c = {
            (base[25:0] & term_p[25:0]) | (base[25:0] & term_q[25:0]) |
                (term_p[25:0] & term_q[25:0]),
            qi == 7
          };
          // only the sign of each corner value is used
          /* verilator lint_off UNUSEDSIGNAL */
          wire [26:0] value = part_s + part_c;
          /* verilator lint_on UNUSEDSIGNAL */
          assign sg_edge_ok[gi][8*ri+qi] = !value[26];
        end
      end
    end
  endgenerate
  wire [15:0] sg_mask = sg_in_cols_q & sg_edge_ok[0] & sg_edge_ok[1] & sg_edge_ok[2];

  assign cm_mask = cm_in_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_in_valid_q <= 1'b0;
      cm_in_kind_q  <= IK_QUAD;
      cm_in_slot_q  <= 3'd0;
    end else if (cm_advance) begin
      cm_in_valid_q <= sg_in_valid_q;
      cm_in_kind_q  <= sg_in_kind_q;
      cm_in_slot_q  <= sg_in_slot_q;
    end
  end

  always @(posedge clk) begin
    if (cm_advance) begin
      cm_in_qy_q   <= sg_in_qy_q;
      cm_in_qx_q   <= sg_in_qx_q;
      cm_in_mask_q <= sg_mask;
      cm_in_end_q  <= sg_in_end_q;
      for (k = 0; k < 3; k = k + 1) begin
        cm_in_eseg_q[k] <= saturate(sg_in_eseg_q[k]);
      end
      cm_in_z_q <= {sg_in_zhi_q + {{(ZH - 1) {1'b0}}, sg_in_zcy_q}, sg_in_zlo_q};
    end
  end


  // next segment, held while the emitter is busy so empty ones drain behind it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_kind_q  <= IK_QUAD;
      rd_slot_q  <= 3'd0;
      rd_mask_q  <= 16'd0;
      rd_end_q   <= 1'b0;
    end else if (rd_advance) begin
      rd_valid_q <= cm_in_valid_q && !cm_drop;
      rd_kind_q  <= cm_empty ? IK_PEND : cm_in_kind_q;
      rd_slot_q  <= cm_in_slot_q;
      rd_mask_q  <= cm_mask;
      rd_end_q   <= cm_in_end_q;
    end else if (cm_merge_rd) begin
      rd_end_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rd_advance) begin
      rd_qy_q <= cm_in_qy_q;
      rd_qx_q <= cm_in_qx_q;
      for (k = 0; k < 3; k = k + 1) rd_eseg_q[k] <= cm_in_eseg_q[k];
      rd_z_q <= cm_in_z_q;
    end
  end

  // Candidate emission. At 1x the two lowest quads of the mask leave
  // together. At 4x one quad leaves twice, for sample indices 0 and 1 and then
  // 2 and 3.
  reg [3:0] en_quad0;
  reg [3:0] en_quad1;
  reg en_has1;
  always @(*) begin
    en_quad0 = 4'd0;
    en_quad1 = 4'd0;
    en_has1  = 1'b0;
    for (k = 15; k >= 0; k = k - 1) begin
      if (en_mask_q[k]) en_quad0 = k[3:0];
    end
    for (k = 15; k >= 0; k = k - 1) begin
      if (en_mask_q[k] && k[3:0] != en_quad0) begin
        en_quad1 = k[3:0];
        en_has1  = 1'b1;
      end
    end
  end
  wire [15:0] en_bit0 = 16'd1 << en_quad0;
  wire [15:0] en_bit1 = en_has1 ? (16'd1 << en_quad1) : 16'd0;
  wire [15:0] en_taken = msaa_q ? (en_pair_q ? en_bit0 : 16'd0) : (en_bit0 | en_bit1);
  wire en_is_quad = en_kind_q == IK_QUAD;
  assign en_last_out = !en_is_quad || ((en_mask_q & ~en_taken) == 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_valid_q <= 1'b0;
      en_kind_q  <= IK_QUAD;
      en_slot_q  <= 3'd0;
      en_mask_q  <= 16'd0;
      en_pair_q  <= 1'b0;
      en_end_q   <= 1'b0;
    end else begin
      if (en_free) begin
        en_valid_q <= rd_valid_q;
        en_kind_q  <= rd_kind_q;
        en_slot_q  <= rd_slot_q;
        en_mask_q  <= rd_mask_q;
        en_pair_q  <= 1'b0;
        en_end_q   <= rd_end_q || cm_merge_rd;
      end else begin
        if (cv_bk_ready) begin
          en_pair_q <= msaa_q && !en_pair_q;
          en_mask_q <= en_mask_q & ~en_taken;
        end
        if (cm_merge_en) en_end_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (en_free) begin
      en_qy_q <= rd_qy_q;
      en_qx_q <= rd_qx_q;
      for (k = 0; k < 3; k = k + 1) en_eseg_q[k] <= rd_eseg_q[k];
      en_z_q <= rd_z_q;
    end
  end

  assign bk_cv_valid = en_valid_q;
  assign bk_cv_kind  = en_kind_q;
  assign bk_cv_slot  = en_slot_q;
  assign bk_cv_qx    = en_qx_q;
  assign bk_cv_qy    = en_qy_q;
  assign bk_cv_quad0 = en_quad0;
  assign bk_cv_quad1 = msaa_q ? en_quad0 : en_quad1;
  assign bk_cv_two   = en_has1 && !msaa_q;
  assign bk_cv_pair  = en_pair_q;
  assign bk_cv_end   = en_is_quad && en_last_out && (en_end_q || cm_merge_en);
  assign bk_cv_edge  = {en_eseg_q[2], en_eseg_q[1], en_eseg_q[0]};
  assign bk_cv_z     = en_z_q;

endmodule
