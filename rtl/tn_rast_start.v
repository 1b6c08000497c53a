// Rasterizer front end: walker intake, primitive start values and slot table
//
// A primitive takes a slot at intake, where its coefficients, box and handle
// are written straight from the walker record. Its edge and depth values are
// then moved from the anchor to the first segment of its box in this tile by
// a radix-4 Horner loop over the quad-column and quad-row offsets, kept in
// carry-save form, so a primitive near its anchor needs one or two clocks.
// Draw states go straight to the issue stage, which sends them to tn_order.

module tn_rast_start (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,

    input  wire         wk_rs_valid,
    output wire         rs_wk_ready,
    input  wire [  1:0] wk_rs_kind,
    input  wire [511:0] wk_rs_data,

    output reg          st_bk_valid,
    input  wire         bk_st_ready,
    output reg  [  2:0] st_bk_kind,
    output reg  [  2:0] st_bk_slot,
    output reg  [ 19:0] st_bk_tile,
    output wire [191:0] st_bk_edge,
    output wire [ 57:0] st_bk_z,

    output wire         st_state_req,
    output wire [151:0] st_state_data,
    input  wire         is_state_take,

    input wire       is_slot_release,
    input wire [2:0] is_slot_release_idx,

    output wire [8*48-1:0] slot_box,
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

  // edge values are E >> 5; depth is kept modulo 2^ZW, which covered samples never leave
  localparam integer EW = 42;
  localparam integer EL = 21;
  localparam integer EH = EW - EL;
  localparam integer ZW = TN_ZP_W;
  localparam integer ZL = 29;
  localparam integer ZH = ZW - ZL;
  localparam integer EPACK = EL + 1 + 2 * EH;

  integer k;
  genvar gi;

  reg [7:0] slot_busy_q;
  reg [7:0] tile_x_q;
  reg [7:0] tile_y_q;

  // Horner loop
  reg lp_busy_q;
  reg [2:0] lp_slot_q;
  reg [2:0] lp_idx_q;
  reg [11:0] lp_colx_q;
  reg [11:0] lp_rowy_q;
  reg [EW-1:0] lp_e_q[0:2];
  reg [ZW-1:0] lp_za_q;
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
  reg [47:0] tab_box_q[0:7];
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
  wire [TN_PIX_W-1:0] in_xmin = wk_rs_data[TN_REC_XMIN+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_ymin = wk_rs_data[TN_REC_YMIN+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_xmax = wk_rs_data[TN_REC_XMAX+:TN_PIX_W];
  wire [TN_PIX_W-1:0] in_ymax = wk_rs_data[TN_REC_YMAX+:TN_PIX_W];

  // box inside the current tile
  wire [TN_PIX_W-1:0] tile_px0 = cfg_msaa ? {tile_x_q, 4'd0} : {tile_x_q[6:0], 5'd0};
  wire [TN_PIX_W-1:0] tile_py0 = cfg_msaa ? {tile_y_q, 4'd0} : {tile_y_q[6:0], 5'd0};
  wire [TN_PIX_W-1:0] tile_px1 = tile_px0 | (cfg_msaa ? 12'd15 : 12'd31);
  wire [TN_PIX_W-1:0] tile_py1 = tile_py0 | (cfg_msaa ? 12'd15 : 12'd31);
  wire [TN_PIX_W-1:0] box_x0 = (in_xmin > tile_px0) ? in_xmin : tile_px0;
  wire [TN_PIX_W-1:0] box_x1 = (in_xmax < tile_px1) ? in_xmax : tile_px1;
  wire [TN_PIX_W-1:0] box_y0 = (in_ymin > tile_py0) ? in_ymin : tile_py0;
  wire [TN_PIX_W-1:0] box_y1 = (in_ymax < tile_py1) ? in_ymax : tile_py1;
  wire box_empty = (box_x0 > box_x1) || (box_y0 > box_y1);

  // Offsets from the anchor in quad columns and quad rows
  wire [10:0] anchor_col = cfg_msaa ? {in_xmin[11:4], 3'd0} : {in_xmin[11:5], 4'd0};
  wire [10:0] anchor_row = cfg_msaa ? {in_ymin[11:4], 3'd0} : {in_ymin[11:5], 4'd0};
  wire [10:0] off_x = box_empty ? 11'd0 : box_x0[11:1] - anchor_col;
  wire [10:0] off_y = box_empty ? 11'd0 : box_y0[11:1] - anchor_row;

  // highest radix-4 digit of either offset
  wire [11:0] off_any = {1'b0, off_x} | {1'b0, off_y};
  reg [2:0] top_digit;
  always @(*) begin
    top_digit = 3'd0;
    for (k = 1; k < 6; k = k + 1) begin
      if (off_any[2*k+:2] != 2'd0) top_digit = k[2:0];
    end
  end

  // handshakes
  wire out_free = !st_bk_valid || bk_st_ready;
  wire have_slot = ~&slot_busy_q;
  wire is_prim = wk_rs_kind == TN_WK_PRIM;
  wire is_state = wk_rs_kind == TN_WK_STATE;
  wire lp_final = lp_idx_q == 3'd0;
  wire lp_done = lp_busy_q && lp_final && out_free;
  wire marker_ok = !lp_busy_q && out_free;
  assign st_state_req  = wk_rs_valid && is_state && marker_ok;
  assign st_state_data = wk_rs_data[TN_DS_USED_W-1:0];
  wire take_marker = !is_prim && marker_ok && (!is_state || is_state_take);
  wire take_prim = is_prim && have_slot && (!lp_busy_q || lp_done);
  assign rs_wk_ready = take_marker || take_prim;
  wire accept = wk_rs_valid && rs_wk_ready;
  wire prim_go = accept && is_prim;

  reg [2:0] free_slot;
  always @(*) begin
    free_slot = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (!slot_busy_q[k]) free_slot = k[2:0];
    end
  end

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

  // One Horner step: acc * 4 + dx * X + dy * Y, plus the anchor value on the
  // last digit. Seven terms reduce to a carry-save pair in four levels.
  function [2*ZW-1:0] horner;
    input [ZW-1:0] acc_s;
    input [ZW-1:0] acc_c;
    input [ZW-1:0] step_x;
    input [ZW-1:0] step_y;
    input [1:0] digit_x;
    input [1:0] digit_y;
    input [ZW-1:0] anchor;
    reg [ZW-1:0] t0, t1, t2, t3, t4, t5;
    reg [ZW-1:0] s1, c1, s2, c2, s3, c3, s4, c4;
    begin
      t0 = acc_s << 2;
      t1 = acc_c << 2;
      t2 = digit_x[0] ? step_x : {ZW{1'b0}};
      t3 = digit_x[1] ? step_x << 1 : {ZW{1'b0}};
      t4 = digit_y[0] ? step_y : {ZW{1'b0}};
      t5 = digit_y[1] ? step_y << 1 : {ZW{1'b0}};
      s1 = csa_sum(t0, t1, t2);
      c1 = csa_carry(t0, t1, t2);
      s2 = csa_sum(t3, t4, t5);
      c2 = csa_carry(t3, t4, t5);
      s3 = csa_sum(s1, c1, s2);
      c3 = csa_carry(s1, c1, s2);
      s4 = csa_sum(s3, c3, c2);
      c4 = csa_carry(s3, c3, c2);
      horner = {csa_sum(s4, c4, anchor), csa_carry(s4, c4, anchor)};
    end
  endfunction

  wire [1:0] digit_x = lp_colx_q[2*lp_idx_q+:2];
  wire [1:0] digit_y = lp_rowy_q[2*lp_idx_q+:2];

  wire [EW-1:0] step_es[0:2];
  wire [EW-1:0] step_ec[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge
      wire [21:0] coef_a = tab_a_q[lp_slot_q][22*gi+:22];
      wire [21:0] coef_b = tab_b_q[lp_slot_q][22*gi+:22];
      wire [ZW-1:0] step_x = {{(ZW - 26) {coef_a[21]}}, coef_a, 4'd0};
      wire [ZW-1:0] step_y = {{(ZW - 26) {coef_b[21]}}, coef_b, 4'd0};
      wire [ZW-1:0] anchor = lp_final ? {{(ZW - EW) {lp_e_q[gi][EW-1]}}, lp_e_q[gi]} : {ZW{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ZW-1:0] step = horner(
          {
            {(ZW - EW) {1'b0}}, acc_es_q[gi]
          },
          {
            {(ZW - EW) {1'b0}}, acc_ec_q[gi]
          },
          step_x,
          step_y,
          digit_x,
          digit_y,
          anchor
      );
      /* verilator lint_on UNUSEDSIGNAL */
      assign step_es[gi] = step[ZW+:EW];
      assign step_ec[gi] = step[0+:EW];
    end
  endgenerate

  // The plane is kept modulo 2^ZW, so gradient bits shifted past it are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TN_GRAD_W-1:0] lp_gx = tab_gx_q[lp_slot_q];
  wire [TN_GRAD_W-1:0] lp_gy = tab_gy_q[lp_slot_q];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*ZW-1:0] step_z = horner(
      acc_zs_q,
      acc_zc_q,
      {
        lp_gx[ZW-5:0], 4'd0
      },
      {
        lp_gy[ZW-5:0], 4'd0
      },
      digit_x,
      digit_y,
      lp_final ? lp_za_q : {ZW{1'b0}}
  );
  wire [ZW-1:0] step_zs = step_z[ZW+:ZW];
  wire [ZW-1:0] step_zc = step_z[0+:ZW];

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= 8'd0;
      tile_x_q    <= 8'd0;
      tile_y_q    <= 8'd0;
      lp_busy_q   <= 1'b0;
      lp_slot_q   <= 3'd0;
      lp_idx_q    <= 3'd0;
      st_bk_valid <= 1'b0;
      st_bk_kind  <= IK_QUAD;
      st_bk_slot  <= 3'd0;
      st_bk_tile  <= {TN_TD_W{1'b0}};
    end else begin
      if (st_bk_valid && bk_st_ready) st_bk_valid <= 1'b0;

      // slot ownership
      if (is_slot_release) slot_busy_q[is_slot_release_idx] <= 1'b0;
      if (prim_go) slot_busy_q[free_slot] <= 1'b1;

      // markers
      if (accept && !is_prim) begin
        st_bk_valid <= 1'b1;
        st_bk_slot  <= 3'd0;
        st_bk_tile  <= wk_rs_data[TN_TD_W-1:0];
        case (wk_rs_kind)
          TN_WK_TILE_BEGIN: st_bk_kind <= IK_TBEGIN;
          TN_WK_STATE: st_bk_kind <= IK_STATE;
          default: st_bk_kind <= IK_TEND;
        endcase
        if (wk_rs_kind == TN_WK_TILE_BEGIN) begin
          tile_x_q <= wk_rs_data[TN_TD_TX+:TN_TILE_XY_W];
          tile_y_q <= wk_rs_data[TN_TD_TY+:TN_TILE_XY_W];
        end
      end

      // loop
      if (lp_busy_q && !lp_final) lp_idx_q <= lp_idx_q - 3'd1;
      if (lp_done) begin
        lp_busy_q   <= 1'b0;
        st_bk_valid <= 1'b1;
        st_bk_kind  <= IK_QUAD;
        st_bk_slot  <= lp_slot_q;
      end
      if (prim_go) begin
        lp_busy_q <= 1'b1;
        lp_slot_q <= free_slot;
        lp_idx_q  <= top_digit;
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    if (prim_go) begin
      for (k = 0; k < 3; k = k + 1) begin
        lp_e_q[k]   <= {{(EW - TN_EDGE_W + 5) {in_e[k][TN_EDGE_W-1]}}, in_e[k][TN_EDGE_W-1:5]};
        acc_es_q[k] <= {EW{1'b0}};
        acc_ec_q[k] <= {EW{1'b0}};
      end
      lp_za_q   <= wk_rs_data[TN_REC_ZA+:TN_ZP_W];
      acc_zs_q  <= {ZW{1'b0}};
      acc_zc_q  <= {ZW{1'b0}};
      lp_colx_q <= {1'b0, off_x};
      lp_rowy_q <= {1'b0, off_y};
    end else if (lp_busy_q && !lp_final) begin
      for (k = 0; k < 3; k = k + 1) begin
        acc_es_q[k] <= step_es[k];
        acc_ec_q[k] <= step_ec[k];
      end
      acc_zs_q <= step_zs;
      acc_zc_q <= step_zc;
    end

    // low halves resolved here, high halves at the block walk
    if (lp_done) begin
      for (k = 0; k < 3; k = k + 1) begin
        out_elo_q[k] <= {1'b0, step_es[k][EL-1:0]} + {1'b0, step_ec[k][EL-1:0]};
        out_ehs_q[k] <= step_es[k][EW-1:EL];
        out_ehc_q[k] <= step_ec[k][EW-1:EL];
      end
      out_zlo_q <= {1'b0, step_zs[ZL-1:0]} + {1'b0, step_zc[ZL-1:0]};
      out_zhs_q <= step_zs[ZW-1:ZL];
      out_zhc_q <= step_zc[ZW-1:ZL];
    end

    // slot write
    if (prim_go) begin
      tab_box_q[free_slot] <= {box_y1, box_y0, box_x1, box_x0};
      tab_a_q[free_slot] <= in_a;
      tab_b_q[free_slot] <= in_b;
      tab_gx_q[free_slot] <= wk_rs_data[TN_REC_GX+:TN_GRAD_W];
      tab_gy_q[free_slot] <= wk_rs_data[TN_REC_GY+:TN_GRAD_W];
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
      assign slot_box[48*gi+:48]              = tab_box_q[gi];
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
