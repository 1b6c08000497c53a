// Rasterizer front end: walker intake, primitive start values and slot table
//
// Every primitive gets one of four slots. Its edge and depth values are moved
// from the anchor to the first segment of its box inside the current tile by
// shift-and-add over the bits of the offset, one bit per clock, in deferred-
// carry accumulators. Draw states go to a four-entry ring that the issue
// stage walks with its own pointers.

module tn_rast_start (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,

    input  wire         wk_rs_valid,
    output wire         rs_wk_ready,
    input  wire [  1:0] wk_rs_kind,
    input  wire [511:0] wk_rs_data,

    output reg         st_bk_valid,
    input  wire        bk_st_ready,
    output reg  [ 2:0] st_bk_kind,
    output reg  [ 1:0] st_bk_slot,
    output reg  [19:0] st_bk_tile,

    input wire       is_slot_release,
    input wire [1:0] is_slot_release_idx,
    input wire       is_state_release,

    output wire [ 4*48-1:0] slot_box,
    output wire [ 4*96-1:0] slot_e32,
    output wire [ 4*66-1:0] slot_a,
    output wire [ 4*66-1:0] slot_b,
    output wire [ 4*72-1:0] slot_a3,
    output wire [ 4*58-1:0] slot_zt,
    output wire [ 4*39-1:0] slot_gx,
    output wire [ 4*39-1:0] slot_gy,
    output wire [ 4*41-1:0] slot_gx3,
    output wire [4*176-1:0] slot_zoff,
    output wire [ 4*32-1:0] slot_handle,
    output wire [      3:0] slot_facing,
    output wire [      3:0] slot_empty,
    output wire [4*256-1:0] state_ring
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

  localparam integer EW = 42;
  localparam integer EL = 21;
  localparam integer ZW = TN_ZP_W;
  localparam integer ZL = 29;
  localparam integer ZOFF_W = 44;
  localparam integer ZOFF_L = 22;
  localparam integer G3_W = 41;
  localparam integer G3_L = 21;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_STEP = 2'd1;
  localparam [1:0] ST_FIN1 = 2'd2;
  localparam [1:0] ST_FIN2 = 2'd3;

  integer k;
  genvar gi;

  reg [1:0] state_q;
  reg [3:0] slot_busy_q;
  reg [1:0] cur_slot_q;
  reg [2:0] ring_used_q;
  reg [1:0] ring_wr_q;
  reg [7:0] tile_x_q;
  reg [7:0] tile_y_q;

  // record fields
  reg [TN_DELTA_W-1:0] rec_a_q[0:2];
  reg [TN_DELTA_W-1:0] rec_b_q[0:2];
  reg [TN_GRAD_W-1:0] rec_gx_q;
  reg [TN_GRAD_W-1:0] rec_gy_q;
  reg [TN_HANDLE_W-1:0] rec_handle_q;
  reg rec_facing_q;
  reg [TN_PIX_W-1:0] rec_x0_q;
  reg [TN_PIX_W-1:0] rec_x1_q;
  reg [TN_PIX_W-1:0] rec_y0_q;
  reg [TN_PIX_W-1:0] rec_y1_q;
  reg rec_empty_q;

  // shift-and-add state
  reg [8:0] step_x_q;
  reg [10:0] step_y_q;
  reg [EW-1:0] add_x_q[0:2];
  reg [EW-1:0] add_y_q[0:2];
  reg [ZW-1:0] add_gx_q;
  reg [ZW-1:0] add_gy_q;
  reg [EW-EL-1:0] acc_e_hi_q[0:2];
  reg [EL-1:0] acc_e_lo_q[0:2];
  reg acc_e_cy_q[0:2];
  reg [ZW-ZL-1:0] acc_z_hi_q;
  reg [ZL-1:0] acc_z_lo_q;
  reg acc_z_cy_q;

  // low halves of the per-primitive constants
  reg [ZOFF_L-1:0] zoff_lo_q[0:3];
  reg zoff_cy_q[0:3];
  reg [G3_L-1:0] gx3_lo_q;
  reg gx3_cy_q;

  // slot table
  reg [47:0] tab_box_q[0:3];
  reg [95:0] tab_e32_q[0:3];
  reg [65:0] tab_a_q[0:3];
  reg [65:0] tab_b_q[0:3];
  reg [71:0] tab_a3_q[0:3];
  reg [57:0] tab_zt_q[0:3];
  reg [38:0] tab_gx_q[0:3];
  reg [38:0] tab_gy_q[0:3];
  reg [40:0] tab_gx3_q[0:3];
  reg [175:0] tab_zoff_q[0:3];
  reg [31:0] tab_handle_q[0:3];
  reg [3:0] tab_facing_q;
  reg [3:0] tab_empty_q;
  reg [255:0] ring_q[0:3];

  // walker record view
  wire [TN_EDGE_W-1:0] in_e[0:2];
  wire [TN_DELTA_W-1:0] in_a[0:2];
  wire [TN_DELTA_W-1:0] in_b[0:2];
  assign in_e[0] = wk_rs_data[TN_REC_E0+:TN_EDGE_W];
  assign in_e[1] = wk_rs_data[TN_REC_E1+:TN_EDGE_W];
  assign in_e[2] = wk_rs_data[TN_REC_E2+:TN_EDGE_W];
  assign in_a[0] = wk_rs_data[TN_REC_A0+:TN_DELTA_W];
  assign in_a[1] = wk_rs_data[TN_REC_A1+:TN_DELTA_W];
  assign in_a[2] = wk_rs_data[TN_REC_A2+:TN_DELTA_W];
  assign in_b[0] = wk_rs_data[TN_REC_B0+:TN_DELTA_W];
  assign in_b[1] = wk_rs_data[TN_REC_B1+:TN_DELTA_W];
  assign in_b[2] = wk_rs_data[TN_REC_B2+:TN_DELTA_W];

  wire [TN_ZP_W-1:0] in_za = wk_rs_data[TN_REC_ZA+:TN_ZP_W];
  wire [TN_GRAD_W-1:0] in_gx = wk_rs_data[TN_REC_GX+:TN_GRAD_W];
  wire [TN_GRAD_W-1:0] in_gy = wk_rs_data[TN_REC_GY+:TN_GRAD_W];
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

  // Offsets from the anchor in segments (8 pixels) and quad rows. The anchor
  // tile corner is a multiple of 16 pixels, so both divisions are exact.
  wire [8:0] anchor_seg = cfg_msaa ? {in_xmin[11:4], 1'b0} : {in_xmin[11:5], 2'b00};
  wire [10:0] anchor_row = cfg_msaa ? {in_ymin[11:4], 3'd0} : {in_ymin[11:5], 4'd0};
  wire [8:0] off_x = box_x0[11:3] - anchor_seg;
  wire [10:0] off_y = box_y0[11:1] - anchor_row;

  // handshakes
  wire out_free = !st_bk_valid || bk_st_ready;
  wire ring_full = ring_used_q[2];
  wire have_slot = ~&slot_busy_q;
  wire is_prim = wk_rs_kind == TN_WK_PRIM;
  wire is_state = wk_rs_kind == TN_WK_STATE;
  wire take_marker = (state_q == ST_IDLE) && !is_prim && out_free && !(is_state && ring_full);
  wire take_prim = (state_q == ST_IDLE) && is_prim && have_slot;
  assign rs_wk_ready = take_marker || take_prim;
  wire accept = wk_rs_valid && rs_wk_ready;
  wire prim_go = accept && is_prim;
  wire finish = (state_q == ST_FIN2) && out_free;

  reg [1:0] free_slot;
  always @(*) begin
    free_slot = 2'd0;
    for (k = 3; k >= 0; k = k - 1) begin
      if (!slot_busy_q[k]) free_slot = k[1:0];
    end
  end

  // deferred-carry accumulate, three inputs through one CSA level
  wire [EW-1:0] step_ax[0:2];
  wire [EW-1:0] step_by[0:2];
  wire [EW-1:0] csa_e_s[0:2];
  wire [EW-1:0] csa_e_c[0:2];
  wire [EL:0] sum_e_lo[0:2];
  wire [EW-EL-1:0] sum_e_hi[0:2];
  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_edge_acc
      wire [EW-1:0] acc = {acc_e_hi_q[gi], acc_e_lo_q[gi]};
      assign step_ax[gi] = step_x_q[0] ? add_x_q[gi] : {EW{1'b0}};
      assign step_by[gi] = step_y_q[0] ? add_y_q[gi] : {EW{1'b0}};
      assign csa_e_s[gi] = acc ^ step_ax[gi] ^ step_by[gi];
      assign csa_e_c[gi] = {
        (acc[EW-2:0] & step_ax[gi][EW-2:0]) |
            (acc[EW-2:0] & step_by[gi][EW-2:0]) |
            (step_ax[gi][EW-2:0] & step_by[gi][EW-2:0]),
        1'b0
      };
      assign sum_e_lo[gi] = {1'b0, csa_e_s[gi][EL-1:0]} + {1'b0, csa_e_c[gi][EL-1:0]};
      assign sum_e_hi[gi] = csa_e_s[gi][EW-1:EL] + csa_e_c[gi][EW-1:EL] +
          {{(EW - EL - 1) {1'b0}}, acc_e_cy_q[gi]};
    end
  endgenerate

  wire [ZW-1:0] acc_z = {acc_z_hi_q, acc_z_lo_q};
  wire [ZW-1:0] step_gx = step_x_q[0] ? add_gx_q : {ZW{1'b0}};
  wire [ZW-1:0] step_gy = step_y_q[0] ? add_gy_q : {ZW{1'b0}};
  wire [ZW-1:0] csa_z_s = acc_z ^ step_gx ^ step_gy;
  wire [ZW-1:0] csa_z_c = {
    (acc_z[ZW-2:0] & step_gx[ZW-2:0]) | (acc_z[ZW-2:0] & step_gy[ZW-2:0]) |
        (step_gx[ZW-2:0] & step_gy[ZW-2:0]),
    1'b0
  };
  wire [ZL:0] sum_z_lo = {1'b0, csa_z_s[ZL-1:0]} + {1'b0, csa_z_c[ZL-1:0]};
  wire [ZW-ZL-1:0] sum_z_hi = csa_z_s[ZW-1:ZL] + csa_z_c[ZW-1:ZL] +
      {{(ZW - ZL - 1) {1'b0}}, acc_z_cy_q};

  // Sample offsets in eighths of a pixel, from the sample table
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

  // Depth offset of each sample, c_x*Gx + c_y*Gy plus the rounding half.
  // The sum is formed twice from the stable record, low half in FIN1 and
  // high half in FIN2, so only the low half and its carry are registered.
  wire [ZOFF_W-1:0] gx_ext = {{(ZOFF_W - TN_GRAD_W) {rec_gx_q[TN_GRAD_W-1]}}, rec_gx_q};
  wire [ZOFF_W-1:0] gy_ext = {{(ZOFF_W - TN_GRAD_W) {rec_gy_q[TN_GRAD_W-1]}}, rec_gy_q};
  wire [ZOFF_W-1:0] zoff_s[0:3];
  wire [ZOFF_W-1:0] zoff_c[0:3];
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_zoff
      wire [5:0] offset = sample_offset(cfg_msaa, gi[1:0]);
      wire [ZOFF_W-1:0] t0 = offset[5] ? gx_ext << 2 : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] t1 = offset[4] ? gx_ext << 1 : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] t2 = offset[3] ? gx_ext : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] t3 = offset[2] ? gy_ext << 2 : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] t4 = offset[1] ? gy_ext << 1 : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] t5 = offset[0] ? gy_ext : {ZOFF_W{1'b0}};
      wire [ZOFF_W-1:0] round = {{(ZOFF_W - 18) {1'b0}}, 18'h20000};
      wire [ZOFF_W-1:0] s1 = t0 ^ t1 ^ t2;
      wire [ZOFF_W-1:0] c1 = {
        (t0[ZOFF_W-2:0] & t1[ZOFF_W-2:0]) | (t0[ZOFF_W-2:0] & t2[ZOFF_W-2:0]) |
                              (t1[ZOFF_W-2:0] & t2[ZOFF_W-2:0]),
        1'b0
      };
      wire [ZOFF_W-1:0] s2 = t3 ^ t4 ^ t5;
      wire [ZOFF_W-1:0] c2 = {
        (t3[ZOFF_W-2:0] & t4[ZOFF_W-2:0]) | (t3[ZOFF_W-2:0] & t5[ZOFF_W-2:0]) |
                              (t4[ZOFF_W-2:0] & t5[ZOFF_W-2:0]),
        1'b0
      };
      wire [ZOFF_W-1:0] s3 = s1 ^ c1 ^ s2;
      wire [ZOFF_W-1:0] c3 = {
        (s1[ZOFF_W-2:0] & c1[ZOFF_W-2:0]) | (s1[ZOFF_W-2:0] & s2[ZOFF_W-2:0]) |
                              (c1[ZOFF_W-2:0] & s2[ZOFF_W-2:0]),
        1'b0
      };
      wire [ZOFF_W-1:0] s4 = s3 ^ c3 ^ c2;
      wire [ZOFF_W-1:0] c4 = {
        (s3[ZOFF_W-2:0] & c3[ZOFF_W-2:0]) | (s3[ZOFF_W-2:0] & c2[ZOFF_W-2:0]) |
                              (c3[ZOFF_W-2:0] & c2[ZOFF_W-2:0]),
        1'b0
      };
      assign zoff_s[gi] = s4 ^ c4 ^ round;
      assign zoff_c[gi] = {
        (s4[ZOFF_W-2:0] & c4[ZOFF_W-2:0]) | (s4[ZOFF_W-2:0] & round[ZOFF_W-2:0]) |
                           (c4[ZOFF_W-2:0] & round[ZOFF_W-2:0]),
        1'b0
      };
    end
  endgenerate

  wire [G3_W-1:0] gx3_a = {{(G3_W - TN_GRAD_W) {rec_gx_q[TN_GRAD_W-1]}}, rec_gx_q};
  wire [G3_W-1:0] gx3_b = gx3_a << 1;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      slot_busy_q <= 4'd0;
      cur_slot_q  <= 2'd0;
      ring_used_q <= 3'd0;
      ring_wr_q   <= 2'd0;
      tile_x_q    <= 8'd0;
      tile_y_q    <= 8'd0;
      st_bk_valid <= 1'b0;
      st_bk_kind  <= IK_QUAD;
      st_bk_slot  <= 2'd0;
      st_bk_tile  <= {TN_TD_W{1'b0}};
      step_x_q    <= 9'd0;
      step_y_q    <= 11'd0;
    end else begin
      if (st_bk_valid && bk_st_ready) st_bk_valid <= 1'b0;

      // slot ownership
      if (is_slot_release) slot_busy_q[is_slot_release_idx] <= 1'b0;
      if (prim_go) begin
        slot_busy_q[free_slot] <= 1'b1;
        cur_slot_q <= free_slot;
      end

      // draw-state ring
      if (accept && is_state) ring_wr_q <= ring_wr_q + 2'd1;
      ring_used_q <= ring_used_q + {2'd0, accept && is_state} - {2'd0, is_state_release};

      // markers
      if (accept && !is_prim) begin
        st_bk_valid <= 1'b1;
        st_bk_slot  <= 2'd0;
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

      // primitive sequence
      case (state_q)
        ST_IDLE: begin
          if (prim_go) begin
            step_x_q <= box_empty ? 9'd0 : off_x;
            step_y_q <= box_empty ? 11'd0 : off_y;
            state_q  <= ST_STEP;
          end
        end
        ST_STEP: begin
          step_x_q <= step_x_q >> 1;
          step_y_q <= step_y_q >> 1;
          if (step_x_q[8:1] == 8'd0 && step_y_q[10:1] == 10'd0) state_q <= ST_FIN1;
        end
        ST_FIN1: state_q <= ST_FIN2;
        default: begin
          if (finish) begin
            state_q     <= ST_IDLE;
            st_bk_valid <= 1'b1;
            st_bk_kind  <= IK_QUAD;
            st_bk_slot  <= cur_slot_q;
          end
        end
      endcase
    end
  end

  // datapath
  always @(posedge clk) begin
    if (prim_go) begin
      for (k = 0; k < 3; k = k + 1) begin
        rec_a_q[k] <= in_a[k];
        rec_b_q[k] <= in_b[k];
        add_x_q[k] <= {{(EW - TN_DELTA_W) {in_a[k][TN_DELTA_W-1]}}, in_a[k]} << 6;
        add_y_q[k] <= {{(EW - TN_DELTA_W) {in_b[k][TN_DELTA_W-1]}}, in_b[k]} << 4;
        {acc_e_hi_q[k], acc_e_lo_q[k]} <= {
          {(EW - TN_EDGE_W + 5) {in_e[k][TN_EDGE_W-1]}}, in_e[k][TN_EDGE_W-1:5]
        };
        acc_e_cy_q[k] <= 1'b0;
      end
      rec_gx_q <= in_gx;
      rec_gy_q <= in_gy;
      add_gx_q <= {{(ZW - TN_GRAD_W) {in_gx[TN_GRAD_W-1]}}, in_gx} << 6;
      add_gy_q <= {{(ZW - TN_GRAD_W) {in_gy[TN_GRAD_W-1]}}, in_gy} << 4;
      {acc_z_hi_q, acc_z_lo_q} <= in_za;
      acc_z_cy_q <= 1'b0;
      rec_handle_q <= wk_rs_data[TN_REC_HANDLE+:TN_HANDLE_W];
      rec_facing_q <= wk_rs_data[TN_REC_FACING];
      rec_x0_q <= box_x0;
      rec_x1_q <= box_x1;
      rec_y0_q <= box_y0;
      rec_y1_q <= box_y1;
      rec_empty_q <= box_empty;
    end

    // one offset bit of each axis per clock
    if (state_q == ST_STEP) begin
      for (k = 0; k < 3; k = k + 1) begin
        acc_e_lo_q[k] <= sum_e_lo[k][EL-1:0];
        acc_e_cy_q[k] <= sum_e_lo[k][EL];
        acc_e_hi_q[k] <= sum_e_hi[k];
        add_x_q[k] <= add_x_q[k] << 1;
        add_y_q[k] <= add_y_q[k] << 1;
      end
      acc_z_lo_q <= sum_z_lo[ZL-1:0];
      acc_z_cy_q <= sum_z_lo[ZL];
      acc_z_hi_q <= sum_z_hi;
      add_gx_q   <= add_gx_q << 1;
      add_gy_q   <= add_gy_q << 1;
    end

    // carry resolve and constant low halves
    if (state_q == ST_FIN1) begin
      for (k = 0; k < 3; k = k + 1) begin
        acc_e_hi_q[k] <= acc_e_hi_q[k] + {{(EW - EL - 1) {1'b0}}, acc_e_cy_q[k]};
        acc_e_cy_q[k] <= 1'b0;
      end
      acc_z_hi_q <= acc_z_hi_q + {{(ZW - ZL - 1) {1'b0}}, acc_z_cy_q};
      acc_z_cy_q <= 1'b0;
      for (k = 0; k < 4; k = k + 1) begin
        {zoff_cy_q[k], zoff_lo_q[k]} <= {1'b0, zoff_s[k][ZOFF_L-1:0]} +
            {1'b0, zoff_c[k][ZOFF_L-1:0]};
      end
      {gx3_cy_q, gx3_lo_q} <= {1'b0, gx3_a[G3_L-1:0]} + {1'b0, gx3_b[G3_L-1:0]};
    end

    // slot write
    if (finish) begin
      tab_box_q[cur_slot_q] <= {rec_y1_q, rec_y0_q, rec_x1_q, rec_x0_q};
      for (k = 0; k < 3; k = k + 1) begin
        tab_e32_q[cur_slot_q][32*k+:32] <= saturate32({acc_e_hi_q[k], acc_e_lo_q[k]});
        tab_a_q[cur_slot_q][22*k+:22] <= rec_a_q[k];
        tab_b_q[cur_slot_q][22*k+:22] <= rec_b_q[k];
        tab_a3_q[cur_slot_q][24*k+:24] <= {{2{rec_a_q[k][21]}}, rec_a_q[k]} +
            {rec_a_q[k][21], rec_a_q[k], 1'b0};
      end
      tab_zt_q[cur_slot_q] <= {acc_z_hi_q, acc_z_lo_q};
      tab_gx_q[cur_slot_q] <= rec_gx_q;
      tab_gy_q[cur_slot_q] <= rec_gy_q;
      tab_gx3_q[cur_slot_q] <= {
        gx3_a[G3_W-1:G3_L] + gx3_b[G3_W-1:G3_L] + {{(G3_W - G3_L - 1) {1'b0}}, gx3_cy_q}, gx3_lo_q
      };
      for (k = 0; k < 4; k = k + 1) begin
        tab_zoff_q[cur_slot_q][ZOFF_W*k+:ZOFF_W] <= {
          zoff_s[k][ZOFF_W-1:ZOFF_L] + zoff_c[k][ZOFF_W-1:ZOFF_L] +
              {{(ZOFF_W - ZOFF_L - 1) {1'b0}}, zoff_cy_q[k]},
          zoff_lo_q[k]
        };
      end
      tab_handle_q[cur_slot_q] <= rec_handle_q;
    end

    if (accept && is_state) ring_q[ring_wr_q] <= wk_rs_data[TN_STATE_W-1:0];
  end

  // Facing and empty flags are read by control logic, so they are reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_facing_q <= 4'd0;
      tab_empty_q  <= 4'd0;
    end else if (finish) begin
      tab_facing_q[cur_slot_q] <= rec_facing_q;
      tab_empty_q[cur_slot_q]  <= rec_empty_q;
    end
  end

  function [31:0] saturate32;
    input [EW-1:0] value;
    begin
      if (value[EW-1] == 1'b0 && value[EW-2:31] != {(EW - 32) {1'b0}}) saturate32 = 32'h7fff_ffff;
      else if (value[EW-1] == 1'b1 && value[EW-2:31] != {(EW - 32) {1'b1}})
        saturate32 = 32'h8000_0000;
      else saturate32 = value[31:0];
    end
  endfunction

  // table views
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_view
      assign slot_box[48*gi+:48]     = tab_box_q[gi];
      assign slot_e32[96*gi+:96]     = tab_e32_q[gi];
      assign slot_a[66*gi+:66]       = tab_a_q[gi];
      assign slot_b[66*gi+:66]       = tab_b_q[gi];
      assign slot_a3[72*gi+:72]      = tab_a3_q[gi];
      assign slot_zt[58*gi+:58]      = tab_zt_q[gi];
      assign slot_gx[39*gi+:39]      = tab_gx_q[gi];
      assign slot_gy[39*gi+:39]      = tab_gy_q[gi];
      assign slot_gx3[41*gi+:41]     = tab_gx3_q[gi];
      assign slot_zoff[176*gi+:176]  = tab_zoff_q[gi];
      assign slot_handle[32*gi+:32]  = tab_handle_q[gi];
      assign state_ring[256*gi+:256] = ring_q[gi];
    end
  endgenerate

  assign slot_facing = tab_facing_q;
  assign slot_empty  = tab_empty_q;

endmodule
