// Rasterizer front end: walker intake, primitive start values and slot table
//
// A primitive takes a slot at intake, where its coefficients, box and handle
// are written straight from the walker record. Its edge and depth values are
// then moved from the anchor to the first segment of its box in this tile by
// a radix-4 Horner loop over the quad-column and quad-row offsets, kept in
// carry-save form. The loop has two stages, the Horner step and then the
// anchor add with the resolve of the low halves. The step works on a record
// in the clock it arrives, so a primitive near its anchor needs one clock.

module tn_rast_start (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,
    input wire cfg_depth_fmt,

    input  wire         wk_rs_valid,
    output wire         rs_wk_ready,
    input  wire [  1:0] wk_rs_kind,
    input  wire [511:0] wk_rs_data,

    output reg st_cfg_msaa,
    output reg st_cfg_depth_fmt,

    output reg          st_bk_valid,
    input  wire         bk_st_ready,
    output reg  [  2:0] st_bk_kind,
    output reg  [  2:0] st_bk_slot,
    output reg  [ 35:0] st_bk_tile,
    output wire [191:0] st_bk_edge,
    output wire [ 57:0] st_bk_z,

    output wire         st_state_req,
    output wire [151:0] st_state_data,
    input  wire         is_state_take,

    input wire       is_slot_release,
    input wire [2:0] is_slot_release_idx,

    output wire [8*20-1:0] slot_box,
    output wire [8*66-1:0] slot_a,
    output wire [8*66-1:0] slot_b,
    output wire [8*43-1:0] slot_gx,
    output wire [8*43-1:0] slot_gy,
    output wire [8*32-1:0] slot_handle,
    output wire [     7:0] slot_facing,
    output wire [     7:0] slot_empty
);

  // The shared include holds every unit's constants, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // internal item kinds
  localparam [2:0] IK_QUAD = 3'd0;
  localparam [2:0] IK_STATE = 3'd1;
  localparam [2:0] IK_TBEGIN = 3'd2;
  localparam [2:0] IK_TEND = 3'd3;

  // edge values are E >> 5, depth is the plane modulo 2^ZW
  localparam integer EW = 42;
  localparam integer EL = 21;
  localparam integer EH = EW - EL;
  localparam integer ZW = TN_ZP_W;
  localparam integer ZL = 29;
  localparam integer ZH = ZW - ZL;
  localparam integer EPACK = EL + 1 + 2 * EH;

  // held item: anchor values of a primitive, or a marker's data
  localparam integer HW = 3 * EW + ZW;

  integer k;
  genvar gi;

  reg [7:0] slot_busy_q;
  reg [7:0] tile_x_q;
  reg [7:0] tile_y_q;
  reg ready_q;

  // term stage, holding what is left of an item
  reg lp_busy_q;
  reg [1:0] lp_kind_q;
  reg [2:0] lp_slot_q;
  reg [2:0] lp_idx_q;
  reg lp_first_q;
  reg [11:0] lp_colx_q;
  reg [11:0] lp_rowy_q;
  reg [HW-1:0] lp_data_q;

  // accumulators, holding a finished sum until it is resolved
  reg ac_valid_q;
  reg ac_done_q;
  reg [2:0] ac_kind_q;
  reg [2:0] ac_slot_q;
  reg [HW-1:0] ac_data_q;
  reg [EW-1:0] acc_es_q[0:2];
  reg [EW-1:0] acc_ec_q[0:2];
  reg [ZW-1:0] acc_zs_q;
  reg [ZW-1:0] acc_zc_q;

  // handoff to the block walk
  reg [EL:0] out_elo_q[0:2];
  reg [EH-1:0] out_ehs_q[0:2];
  reg [EH-1:0] out_ehc_q[0:2];
  reg [ZL:0] out_zlo_q;
  reg [ZH-1:0] out_zhs_q;
  reg [ZH-1:0] out_zhc_q;

  // slot table
  reg [19:0] tab_box_q[0:7];
  reg [65:0] tab_a_q[0:7];
  reg [65:0] tab_b_q[0:7];
  reg [TN_GRAD_W-1:0] tab_gx_q[0:7];
  reg [TN_GRAD_W-1:0] tab_gy_q[0:7];
  reg [31:0] tab_handle_q[0:7];
  reg [7:0] tab_facing_q;
  reg [7:0] tab_empty_q;

  // record view
  wire [TN_EDGE_W-1:0] in_e[0:2];
  assign in_e[0] = wk_rs_data[TN_REC_E0+:TN_EDGE_W];
  assign in_e[1] = wk_rs_data[TN_REC_E1+:TN_EDGE_W];
  assign in_e[2] = wk_rs_data[TN_REC_E2+:TN_EDGE_W];
  wire [3*TN_DELTA_W-1:0] in_a = {
    wk_rs_data[TN_REC_A2+:TN_DELTA_W],
    wk_rs_data[TN_REC_A1+:TN_DELTA_W],
    wk_rs_data[TN_REC_A0+:TN_DELTA_W]
  };
  wire [3*TN_DELTA_W-1:0] in_b = {
    wk_rs_data[TN_REC_B2+:TN_DELTA_W],
    wk_rs_data[TN_REC_B1+:TN_DELTA_W],
    wk_rs_data[TN_REC_B0+:TN_DELTA_W]
  };
  wire [TN_GRAD_W-1:0] in_gx = wk_rs_data[TN_REC_GX+:TN_GRAD_W];
  wire [TN_GRAD_W-1:0] in_gy = wk_rs_data[TN_REC_GY+:TN_GRAD_W];
  wire [TN_PIX_W-1:0] in_xmin = wk_rs_data[TN_REC_XMIN+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_ymin = wk_rs_data[TN_REC_YMIN+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_xmax = wk_rs_data[TN_REC_XMAX+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_ymax = wk_rs_data[TN_REC_YMAX+:TN_PIX_W];
  wire [EW-1:0] in_anchor_e[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_in_anchor
      assign in_anchor_e[gi] = {
        {(EW - TN_EDGE_W + 5) {in_e[gi][TN_EDGE_W-1]}}, in_e[gi][TN_EDGE_W-1:5]
      };
    end
  endgenerate
  wire [HW-1:0] in_anchor = {
    wk_rs_data[TN_REC_ZA+:ZW], in_anchor_e[2], in_anchor_e[1], in_anchor_e[0]
  };
  wire [HW-1:0] in_data = (wk_rs_kind == TN_WK_PRIM) ? in_anchor :
      {{(HW - TN_DS_USED_W) {1'b0}}, wk_rs_data[TN_DS_USED_W-1:0]};

  // box inside the current tile
  wire [TN_PIX_W-1:0] tile_px0 = st_cfg_msaa ? {tile_x_q, 4'd0} : {tile_x_q[6:0], 5'd0};
  wire [TN_PIX_W-1:0] tile_py0 = st_cfg_msaa ? {tile_y_q, 4'd0} : {tile_y_q[6:0], 5'd0};
  wire [TN_PIX_W-1:0] tile_px1 = tile_px0 | (st_cfg_msaa ? 12'd15 : 12'd31);
  wire [TN_PIX_W-1:0] tile_py1 = tile_py0 | (st_cfg_msaa ? 12'd15 : 12'd31);
  wire [TN_PIX_W-1:0] box_x0 = (in_xmin > tile_px0) ? in_xmin : tile_px0;
  wire [TN_PIX_W-1:0] box_x1 = (in_xmax < tile_px1) ? in_xmax : tile_px1;
  wire [TN_PIX_W-1:0] box_y0 = (in_ymin > tile_py0) ? in_ymin : tile_py0;
  wire [TN_PIX_W-1:0] box_y1 = (in_ymax < tile_py1) ? in_ymax : tile_py1;
  wire box_empty = (box_x0 > box_x1) || (box_y0 > box_y1);

  // The slot keeps the box relative to the tile.
  function [4:0] box_rel;
    input [4:0] value;
    begin
      box_rel = st_cfg_msaa ? {1'b0, value[3:0]} : value;
    end
  endfunction

  // Offsets from the anchor in quad columns and quad rows. The anchor is the
  // corner of the tile that holds the box minimum, so a box that starts in
  // this tile is offset by the minimum's low bits, and one that starts in an
  // earlier tile by whole tiles.
  wire [7:0] xmin_tile = st_cfg_msaa ? in_xmin[11:4] : {1'b0, in_xmin[11:5]};
  wire [7:0] ymin_tile = st_cfg_msaa ? in_ymin[11:4] : {1'b0, in_ymin[11:5]};
  wire [7:0] tiles_x = tile_x_q - xmin_tile;
  wire [7:0] tiles_y = tile_y_q - ymin_tile;
  wire [10:0] off_x = (tile_x_q != xmin_tile) ? (st_cfg_msaa ? {tiles_x, 3'd0} : {tiles_x[6:0], 4'd0}) :
      (st_cfg_msaa ? {8'd0, in_xmin[3:1]} : {7'd0, in_xmin[4:1]});
  wire [10:0] off_y = (tile_y_q != ymin_tile) ? (st_cfg_msaa ? {tiles_y, 3'd0} : {tiles_y[6:0], 4'd0}) :
      (st_cfg_msaa ? {8'd0, in_ymin[3:1]} : {7'd0, in_ymin[4:1]});

  // A record whose box starts in this tile takes its first Horner step in
  // its arrival clock, with offsets straight from the box minimum's low bits
  // (two digits at most). Any other record waits a clock in the term stage,
  // which keeps the tile compare off the step's data path.
  wire box_near = tile_x_q == xmin_tile && tile_y_q == ymin_tile;
  wire [3:0] near_x = st_cfg_msaa ? {1'b0, in_xmin[3:1]} : in_xmin[4:1];
  wire [3:0] near_y = st_cfg_msaa ? {1'b0, in_ymin[3:1]} : in_ymin[4:1];
  wire near_top = near_x[3:2] != 2'd0 || near_y[3:2] != 2'd0;

  // highest radix-4 digit of either offset
  wire [11:0] off_any = {1'b0, off_x} | {1'b0, off_y};
  reg [2:0] top_digit;
  always @(*) begin
    top_digit = 3'd0;
    for (k = 1; k < 6; k = k + 1) begin
      if (off_any[2*k+:2] != 2'd0) top_digit = k[2:0];
    end
  end

  reg [2:0] free_slot;
  always @(*) begin
    free_slot = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (!slot_busy_q[k]) free_slot = k[2:0];
    end
  end

  // Current item: the one held in the term stage, else the walker's. Ready
  // comes from a flop that says the term stage will hold nothing, so an item
  // that cannot finish in its first clock is kept there.
  wire accept = wk_rs_valid && ready_q;
  assign rs_wk_ready = ready_q;
  wire cur_valid = lp_busy_q || accept;
  wire [1:0] cur_kind = lp_busy_q ? lp_kind_q : wk_rs_kind;
  wire [2:0] cur_slot = lp_busy_q ? lp_slot_q : free_slot;
  wire [2:0] cur_idx = lp_busy_q ? lp_idx_q : {2'd0, near_top};
  wire [11:0] cur_colx = lp_busy_q ? lp_colx_q : {8'd0, near_x};
  wire [11:0] cur_rowy = lp_busy_q ? lp_rowy_q : {8'd0, near_y};
  wire [HW-1:0] cur_data = lp_busy_q ? lp_data_q : in_data;
  wire cur_prim = cur_kind == TN_WK_PRIM;
  wire cur_state = cur_kind == TN_WK_STATE;
  wire cur_final = cur_idx == 3'd0;
  wire prim_go = accept && wk_rs_kind == TN_WK_PRIM;

  // handshakes
  // The resolve waits for an empty output register rather than for the
  // block walk's ready, which keeps that long ready chain out of this unit.
  wire resolve_go = ac_valid_q && ac_done_q && !st_bk_valid;
  wire ac_free = !ac_valid_q || !ac_done_q || resolve_go;
  assign st_state_req  = cur_valid && cur_state && ac_free;
  assign st_state_data = cur_data[TN_DS_USED_W-1:0];
  wire cur_step = cur_valid && ac_free && (!cur_state || is_state_take) &&
      (lp_busy_q || !cur_prim || box_near);
  wire cur_first = !lp_busy_q || lp_first_q;
  wire cur_done = cur_step && (!cur_prim || cur_final);
  wire lp_busy_next = cur_valid && !cur_done;

  // Coefficients come from the record in its arrival clock, because the
  // slot table is written at that same edge, and from the table after that.
  wire [65:0] cur_a = lp_busy_q ? tab_a_q[lp_slot_q] : in_a;
  wire [65:0] cur_b = lp_busy_q ? tab_b_q[lp_slot_q] : in_b;
  // The plane is kept modulo 2^ZW, so gradient bits shifted past it are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TN_GRAD_W-1:0] cur_gx = lp_busy_q ? tab_gx_q[lp_slot_q] : in_gx;
  wire [TN_GRAD_W-1:0] cur_gy = lp_busy_q ? tab_gy_q[lp_slot_q] : in_gy;
  /* verilator lint_on UNUSEDSIGNAL */

  // carry-save helpers at the widest accumulator
  function [ZW-1:0] csa_sum;
    input [ZW-1:0] a;
    input [ZW-1:0] b;
    input [ZW-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [ZW-1:0] csa_carry;
    input [ZW-1:0] a;
    input [ZW-1:0] b;
    input [ZW-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // Digit terms dx * X + dy * Y
  function [2*ZW-1:0] digit_terms;
    input [ZW-1:0] step_x;
    input [ZW-1:0] step_y;
    input [1:0] digit_x;
    input [1:0] digit_y;
    reg [ZW-1:0] t0, t1, t2, t3;
    reg [ZW-1:0] s1, c1;
    begin
      t0 = digit_x[0] ? step_x : {ZW{1'b0}};
      t1 = digit_x[1] ? step_x << 1 : {ZW{1'b0}};
      t2 = digit_y[0] ? step_y : {ZW{1'b0}};
      t3 = digit_y[1] ? step_y << 1 : {ZW{1'b0}};
      s1 = csa_sum(t0, t1, t2);
      c1 = csa_carry(t0, t1, t2);
      digit_terms = {csa_sum(s1, c1, t3), csa_carry(s1, c1, t3)};
    end
  endfunction

  // One accumulation: acc * 4 + terms
  function [2*ZW-1:0] accumulate;
    input [ZW-1:0] acc_s;
    input [ZW-1:0] acc_c;
    input [ZW-1:0] term_s;
    input [ZW-1:0] term_c;
    reg [ZW-1:0] s1, c1;
    begin
      s1 = csa_sum(acc_s << 2, acc_c << 2, term_s);
      c1 = csa_carry(acc_s << 2, acc_c << 2, term_s);
      accumulate = {csa_sum(s1, c1, term_c), csa_carry(s1, c1, term_c)};
    end
  endfunction

  wire [1:0] digit_x = cur_colx[2*cur_idx+:2];
  wire [1:0] digit_y = cur_rowy[2*cur_idx+:2];

  // digit terms
  wire [EW-1:0] term_es[0:2];
  wire [EW-1:0] term_ec[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge_terms
      wire [21:0] coef_a = cur_a[22*gi+:22];
      wire [21:0] coef_b = cur_b[22*gi+:22];
      wire [ZW-1:0] step_x = {{(ZW - 26) {coef_a[21]}}, coef_a, 4'd0};
      wire [ZW-1:0] step_y = {{(ZW - 26) {coef_b[21]}}, coef_b, 4'd0};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ZW-1:0] terms = digit_terms(step_x, step_y, digit_x, digit_y);
      /* verilator lint_on UNUSEDSIGNAL */
      assign term_es[gi] = terms[ZW+:EW];
      assign term_ec[gi] = terms[0+:EW];
    end
  endgenerate

  wire [2*ZW-1:0] term_z = digit_terms(
      {cur_gx[ZW-5:0], 4'd0}, {cur_gy[ZW-5:0], 4'd0}, digit_x, digit_y
  );

  // Accumulation. A first digit bypasses it, and the anchor value joins at
  // the resolve, which keeps the record's arrival path short.
  wire [EW-1:0] sum_es[0:2];
  wire [EW-1:0] sum_ec[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge_acc
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ZW-1:0] sum = accumulate(
          {
            {(ZW - EW) {1'b0}}, acc_es_q[gi]
          },
          {
            {(ZW - EW) {1'b0}}, acc_ec_q[gi]
          },
          {
            {(ZW - EW) {1'b0}}, term_es[gi]
          },
          {
            {(ZW - EW) {1'b0}}, term_ec[gi]
          }
      );
      /* verilator lint_on UNUSEDSIGNAL */
      assign sum_es[gi] = cur_first ? term_es[gi] : sum[ZW+:EW];
      assign sum_ec[gi] = cur_first ? term_ec[gi] : sum[0+:EW];
    end
  endgenerate

  wire [2*ZW-1:0] sum_z = accumulate(acc_zs_q, acc_zc_q, term_z[ZW+:ZW], term_z[0+:ZW]);
  wire [ZW-1:0] sum_zs = cur_first ? term_z[ZW+:ZW] : sum_z[ZW+:ZW];
  wire [ZW-1:0] sum_zc = cur_first ? term_z[0+:ZW] : sum_z[0+:ZW];

  // finished sum plus the anchor value
  wire [EW-1:0] fin_es[0:2];
  wire [EW-1:0] fin_ec[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge_fin
      wire [EW-1:0] anchor_e = ac_data_q[EW*gi+:EW];
      assign fin_es[gi] = acc_es_q[gi] ^ acc_ec_q[gi] ^ anchor_e;
      assign fin_ec[gi] = {
        (acc_es_q[gi][EW-2:0] & acc_ec_q[gi][EW-2:0]) | (acc_es_q[gi][EW-2:0] & anchor_e[EW-2:0]) |
            (acc_ec_q[gi][EW-2:0] & anchor_e[EW-2:0]),
        1'b0
      };
    end
  endgenerate
  wire [ZW-1:0] anchor_z = ac_data_q[3*EW+:ZW];
  wire [ZW-1:0] fin_zs = csa_sum(acc_zs_q, acc_zc_q, anchor_z);
  wire [ZW-1:0] fin_zc = csa_carry(acc_zs_q, acc_zc_q, anchor_z);

  // next ready: the term stage empty and a slot free for a primitive
  wire [7:0] release_bit = is_slot_release ? (8'd1 << is_slot_release_idx) : 8'd0;
  wire [7:0] alloc_bit = prim_go ? (8'd1 << free_slot) : 8'd0;
  wire [7:0] slot_busy_next = (slot_busy_q & ~release_bit) | alloc_bit;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= 8'd0;
      tile_x_q <= 8'd0;
      tile_y_q <= 8'd0;
      st_cfg_msaa <= 1'b0;
      st_cfg_depth_fmt <= 1'b0;
      ready_q <= 1'b0;
      lp_busy_q <= 1'b0;
      lp_kind_q <= TN_WK_TILE_BEGIN;
      lp_slot_q <= 3'd0;
      lp_idx_q <= 3'd0;
      lp_first_q <= 1'b0;
      ac_valid_q <= 1'b0;
      ac_done_q <= 1'b0;
      ac_kind_q <= IK_QUAD;
      ac_slot_q <= 3'd0;
      st_bk_valid <= 1'b0;
      st_bk_kind <= IK_QUAD;
      st_bk_slot <= 3'd0;
      st_bk_tile <= {TN_TD_W{1'b0}};
    end else begin
      slot_busy_q <= slot_busy_next;
      ready_q <= !lp_busy_next && !(&slot_busy_next);

      // Configuration is taken when a render begins, at its first tile.
      if (accept && wk_rs_kind == TN_WK_TILE_BEGIN) begin
        tile_x_q <= wk_rs_data[TN_TD_TX+:TN_TILE_XY_W];
        tile_y_q <= wk_rs_data[TN_TD_TY+:TN_TILE_XY_W];
        if (wk_rs_data[TN_TD_TX+:2*TN_TILE_XY_W] == 16'd0) begin
          st_cfg_msaa <= cfg_msaa;
          st_cfg_depth_fmt <= cfg_depth_fmt;
        end
      end

      // term stage
      lp_busy_q <= lp_busy_next;
      if (accept) begin
        lp_kind_q <= wk_rs_kind;
        lp_slot_q <= free_slot;
      end
      if (cur_step && !cur_done) lp_idx_q <= cur_idx - 3'd1;
      else if (accept) lp_idx_q <= top_digit;
      if (cur_step) lp_first_q <= 1'b0;
      else if (accept) lp_first_q <= 1'b1;

      // accumulation
      if (resolve_go) ac_valid_q <= 1'b0;
      if (cur_step) begin
        ac_valid_q <= 1'b1;
        ac_done_q  <= cur_done;
        ac_slot_q  <= cur_slot;
        case (cur_kind)
          TN_WK_PRIM: ac_kind_q <= IK_QUAD;
          TN_WK_TILE_BEGIN: ac_kind_q <= IK_TBEGIN;
          TN_WK_STATE: ac_kind_q <= IK_STATE;
          default: ac_kind_q <= IK_TEND;
        endcase
      end

      // output
      if (st_bk_valid && bk_st_ready) st_bk_valid <= 1'b0;
      if (resolve_go) begin
        st_bk_valid <= 1'b1;
        st_bk_kind  <= ac_kind_q;
        st_bk_slot  <= (ac_kind_q == IK_QUAD) ? ac_slot_q : 3'd0;
        st_bk_tile  <= ac_data_q[TN_TD_W-1:0];
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    if (accept) begin
      lp_colx_q <= {1'b0, off_x};
      lp_rowy_q <= {1'b0, off_y};
      lp_data_q <= in_data;
    end

    if (cur_step) begin
      for (k = 0; k < 3; k = k + 1) begin
        acc_es_q[k] <= sum_es[k];
        acc_ec_q[k] <= sum_ec[k];
      end
      acc_zs_q  <= sum_zs;
      acc_zc_q  <= sum_zc;
      ac_data_q <= cur_data;
    end

    // anchor added and low halves resolved here, high halves at the block walk
    if (resolve_go) begin
      for (k = 0; k < 3; k = k + 1) begin
        out_elo_q[k] <= {1'b0, fin_es[k][EL-1:0]} + {1'b0, fin_ec[k][EL-1:0]};
        out_ehs_q[k] <= fin_es[k][EW-1:EL];
        out_ehc_q[k] <= fin_ec[k][EW-1:EL];
      end
      out_zlo_q <= {1'b0, fin_zs[ZL-1:0]} + {1'b0, fin_zc[ZL-1:0]};
      out_zhs_q <= fin_zs[ZW-1:ZL];
      out_zhc_q <= fin_zc[ZW-1:ZL];
    end

    // slot write
    if (prim_go) begin
      tab_box_q[free_slot] <= {
        box_rel(box_y1[4:0]), box_rel(box_y0[4:0]), box_rel(box_x1[4:0]), box_rel(box_x0[4:0])
      };
      tab_a_q[free_slot] <= in_a;
      tab_b_q[free_slot] <= in_b;
      tab_gx_q[free_slot] <= in_gx;
      tab_gy_q[free_slot] <= in_gy;
      tab_handle_q[free_slot] <= wk_rs_data[TN_REC_HANDLE+:TN_HANDLE_W];
    end
  end

  // Facing and empty flags are read by control logic, so they are reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_facing_q <= 8'd0;
      tab_empty_q  <= 8'd0;
    end else if (prim_go) begin
      tab_facing_q[free_slot] <= wk_rs_data[TN_REC_FACING];
      tab_empty_q[free_slot]  <= box_empty;
    end
  end

  // views
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_pack
      assign st_bk_edge[EPACK*gi+:EPACK] = {out_ehc_q[gi], out_ehs_q[gi], out_elo_q[gi]};
    end
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_view
      assign slot_box[20*gi+:20]              = tab_box_q[gi];
      assign slot_a[66*gi+:66]                = tab_a_q[gi];
      assign slot_b[66*gi+:66]                = tab_b_q[gi];
      assign slot_gx[TN_GRAD_W*gi+:TN_GRAD_W] = tab_gx_q[gi];
      assign slot_gy[TN_GRAD_W*gi+:TN_GRAD_W] = tab_gy_q[gi];
      assign slot_handle[32*gi+:32]           = tab_handle_q[gi];
    end
  endgenerate

  assign st_bk_z     = {out_zhc_q, out_zhs_q, out_zlo_q};
  assign slot_facing = tab_facing_q;
  assign slot_empty  = tab_empty_q;

endmodule
