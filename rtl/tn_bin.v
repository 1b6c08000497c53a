// Binner: tile range of each triangle's box and the exact tile overlap test
//
// A walker steps over the box in tile units, adding the edge coefficients as
// it moves, and feeds a two-stage sign test at one tile per clock. Boxes wider
// than one 4x4-tile block test a whole block row first and then visit only
// the blocks that passed, so a long thin triangle costs about one clock per
// block instead of one per tile. Each edge's block test is linear in the
// block column, so the blocks that pass in a row are contiguous and the tile
// walk runs from the first to the last with no gap to skip. Results leave in raster order through a small
// FIFO as REC, APPEND and TRI_END items. When tn_list marks a triangle as
// large at its REC, the record is held until its TRI_END leaves, so the list
// unit can write it again if an overflow splits the triangle's appends.

module tn_bin (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cfg_msaa,
    input  wire [  7:0] cfg_tiles_x_m1,
    input  wire         su_bin_valid,
    output wire         bn_su_ready,
    input  wire [  1:0] su_bin_kind,
    input  wire [511:0] su_bin_record,
    input  wire [  1:0] su_bin_slot,
    output wire         bn_lst_valid,
    input  wire         ls_bn_ready,
    input  wire         ls_bn_keep,
    output wire [  1:0] bn_lst_kind,
    output wire [511:0] bn_lst_record,
    output wire [  1:0] bn_lst_slot,
    output wire [ 15:0] bn_lst_tile,
    output wire [ 16:0] bn_lst_ntiles
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Edge values are tested in units of one tile step (256 * tile size), so
  // the anchor value is floored by that shift and every step is a plain
  // coefficient. The sign of E + step * K equals the sign of floor(E / step) + K.
  localparam integer TEST_W = 35;
  localparam integer TEST_LO_W = 18;
  localparam integer TEST_HI_W = TEST_W - TEST_LO_W;
  localparam integer STEP_W = 31;
  localparam integer COEF_W = 22;
  localparam integer ADJ_W = 26;
  localparam integer MAX_BLOCKS = 64;
  localparam integer BX_W = 6;
  localparam integer OUT_DEPTH = 8;
  localparam [3:0] OUT_DEPTH_4 = 4'd8;
  localparam integer OUT_W = 2 + TN_SLOT_W + TN_TILE_IDX_W;
  localparam integer SHIFT_1X = 13;
  localparam integer SHIFT_4X = 12;

  // walker states
  localparam [2:0] WK_IDLE = 3'd0;
  localparam [2:0] WK_PREP = 3'd1;
  localparam [2:0] WK_BLOCK = 3'd2;
  localparam [2:0] WK_DRAIN = 3'd3;
  localparam [2:0] WK_TILE = 3'd4;
  localparam [2:0] WK_END = 3'd5;

  // test pipeline tokens
  localparam [2:0] TOK_REC = 3'd0;
  localparam [2:0] TOK_TILE = 3'd1;
  localparam [2:0] TOK_BLOCK = 3'd2;
  localparam [2:0] TOK_END = 3'd3;
  localparam [2:0] TOK_EOF = 3'd4;

  // pending triangle
  reg bn_pend_valid;
  reg bn_pend_taken;
  reg bn_pend_keep;
  reg [1:0] bn_pend_kind;
  reg [TN_RECORD_W-1:0] bn_pend_record;
  reg [TN_SLOT_W-1:0] bn_pend_slot;

  // walker
  reg [2:0] bn_state_s0;
  reg [TN_SLOT_W-1:0] bn_slot_s0;
  reg [7:0] bn_tx_min_s0;
  reg [7:0] bn_ty_min_s0;
  reg [7:0] bn_ntx_m1_s0;
  reg [7:0] bn_nty_m1_s0;
  reg [BX_W-1:0] bn_nbx_m1_s0;
  reg [8:0] bn_dtx_s0;
  reg [7:0] bn_dty_s0;
  reg [BX_W-1:0] bn_bx_s0;
  reg [1:0] bn_sub_s0;
  reg [BX_W-1:0] bn_bfirst_s0;
  reg [BX_W-1:0] bn_blast_s0;
  reg [TN_TILE_IDX_W-1:0] bn_row_idx_s0;
  reg [MAX_BLOCKS-1:0] bn_mask_s0;
  reg [16:0] bn_ntiles;
  reg [3*COEF_W-1:0] bn_coef_a_s0;
  reg [3*COEF_W-1:0] bn_coef_b_s0;
  reg [3*TEST_W-1:0] bn_edge_s0;
  reg [3*ADJ_W-1:0] bn_tile_adj_s0;
  reg [3*STEP_W-1:0] bn_col_s0;
  reg [3*STEP_W-1:0] bn_row_s0;
  reg [3*STEP_W-1:0] bn_col_start_s0;

  // test stage 1
  reg bn_valid_s1;
  reg [2:0] bn_tok_s1;
  reg [TN_SLOT_W-1:0] bn_slot_s1;
  reg [TN_TILE_IDX_W-1:0] bn_tile_s1;
  reg [BX_W-1:0] bn_bx_s1;
  reg [3*STEP_W-1:0] bn_col_s1;
  reg [2:0] bn_carry_s1;
  reg [3*TEST_HI_W-1:0] bn_sum_hi_s1;
  reg [3*TEST_HI_W-1:0] bn_car_hi_s1;

  // test stage 2
  reg bn_valid_s2;
  reg [2:0] bn_tok_s2;
  reg [TN_SLOT_W-1:0] bn_slot_s2;
  reg [TN_TILE_IDX_W-1:0] bn_tile_s2;
  reg [BX_W-1:0] bn_bx_s2;
  reg [3*STEP_W-1:0] bn_col_s2;
  reg bn_pass_s2;

  // output FIFO
  wire bn_out_push;
  // The credit check keeps the output FIFO from overflowing, and the
  // checker asserts it, so the FIFO's own ready is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire bn_out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] bn_out_in_data;
  wire [OUT_W-1:0] bn_out_data;
  wire [$clog2(OUT_DEPTH+1)-1:0] bn_out_level;
  wire bn_out_pop = bn_lst_valid && ls_bn_ready;
  wire bn_rec_pop = bn_out_pop && (bn_lst_kind == TN_LST_REC);
  wire bn_end_pop = bn_out_pop && (bn_lst_kind == TN_LST_TRI_END);
  wire bn_pend_done = bn_rec_pop && !ls_bn_keep || bn_end_pop && bn_pend_keep;

  // input hold
  assign bn_su_ready = !bn_pend_valid;

  // credit for tokens that may push an item
  wire bn_push_s1 = bn_valid_s1 && (bn_tok_s1 != TOK_BLOCK);
  wire bn_push_s2 = bn_valid_s2 && (bn_tok_s2 != TOK_BLOCK);
  wire [3:0] bn_committed = {{(4 - $clog2(
      OUT_DEPTH + 1
  )) {1'b0}}, bn_out_level} + {3'b000, bn_push_s1} + {3'b000, bn_push_s2};
  wire bn_credit = (bn_committed < OUT_DEPTH_4);

  // walker decode
  wire bn_box_one_block = (bn_nbx_m1_s0 == {BX_W{1'b0}});
  wire bn_last_in_block = (bn_sub_s0 == 2'd3) || (bn_dtx_s0[7:0] == bn_ntx_m1_s0);
  wire bn_tile_issue = (bn_state_s0 == WK_TILE) && bn_credit;
  wire bn_block_done = bn_tile_issue && bn_last_in_block;
  wire bn_row_done = bn_block_done && (bn_bx_s0 == bn_blast_s0);
  wire bn_last_row = (bn_dty_s0 == bn_nty_m1_s0);
  wire bn_last_row_in_block = (bn_dty_s0[1:0] == 2'b11);
  wire bn_drained = !bn_valid_s1 && !bn_valid_s2;
  wire bn_mask_any = |bn_mask_s0;

  wire bn_load = (bn_state_s0 == WK_IDLE) && bn_pend_valid && !bn_pend_taken
                 && (bn_pend_kind == TN_BIN_TRI);
  wire bn_eof_issue = (bn_state_s0 == WK_IDLE) && bn_pend_valid && !bn_pend_taken
                      && (bn_pend_kind == TN_BIN_EOF) && bn_credit;
  wire bn_rec_issue = (bn_state_s0 == WK_PREP) && bn_credit;
  wire bn_end_issue = (bn_state_s0 == WK_END) && bn_credit;
  wire bn_block_issue = (bn_state_s0 == WK_BLOCK);

  // first and last passing block
  reg [BX_W-1:0] bn_mask_first;
  reg [BX_W-1:0] bn_mask_last;
  integer i;
  always @(*) begin
    bn_mask_first = {BX_W{1'b0}};
    bn_mask_last  = {BX_W{1'b0}};
    for (i = MAX_BLOCKS - 1; i >= 0; i = i - 1) begin
      if (bn_mask_s0[i]) bn_mask_first = i[BX_W-1:0];
    end
    for (i = 0; i < MAX_BLOCKS; i = i + 1) begin
      if (bn_mask_s0[i]) bn_mask_last = i[BX_W-1:0];
    end
  end

  // token into the test pipeline
  reg       bn_issue;
  reg [2:0] bn_issue_tok;
  always @(*) begin
    bn_issue     = 1'b0;
    bn_issue_tok = TOK_TILE;
    if (bn_eof_issue) begin
      bn_issue     = 1'b1;
      bn_issue_tok = TOK_EOF;
    end else if (bn_rec_issue) begin
      bn_issue     = 1'b1;
      bn_issue_tok = TOK_REC;
    end else if (bn_block_issue) begin
      bn_issue     = 1'b1;
      bn_issue_tok = TOK_BLOCK;
    end else if (bn_tile_issue) begin
      bn_issue     = 1'b1;
      bn_issue_tok = TOK_TILE;
    end else if (bn_end_issue) begin
      bn_issue     = 1'b1;
      bn_issue_tok = TOK_END;
    end
  end

  wire [TN_TILE_IDX_W-1:0] bn_issue_tile = bn_row_idx_s0 + {8'd0, bn_dtx_s0[7:0]};

  // pending triangle register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bn_pend_valid <= 1'b0;
      bn_pend_taken <= 1'b0;
      bn_pend_keep  <= 1'b0;
      bn_pend_kind  <= TN_BIN_TRI;
      bn_pend_slot  <= {TN_SLOT_W{1'b0}};
    end else begin
      if (su_bin_valid && bn_su_ready) begin
        bn_pend_valid <= 1'b1;
        bn_pend_taken <= 1'b0;
        bn_pend_kind  <= su_bin_kind;
        bn_pend_slot  <= su_bin_slot;
      end else if (bn_eof_issue || bn_pend_done) begin
        bn_pend_valid <= 1'b0;
        bn_pend_taken <= 1'b0;
      end else if (bn_load) begin
        bn_pend_taken <= 1'b1;
      end
      if (bn_rec_pop) begin
        bn_pend_keep <= ls_bn_keep;
      end else if (bn_end_pop) begin
        bn_pend_keep <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (su_bin_valid && bn_su_ready) begin
      bn_pend_record <= su_bin_record;
    end
  end

  // Sample mode and row length are copied while the binner is idle, so the
  // register block drives one flop each and the copy holds through a frame.
  reg       bn_msaa_q;
  reg [8:0] bn_tiles_x_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bn_msaa_q    <= 1'b0;
      bn_tiles_x_q <= 9'd1;
    end else if ((bn_state_s0 == WK_IDLE) && !bn_pend_valid) begin
      bn_msaa_q    <= cfg_msaa;
      bn_tiles_x_q <= {1'b0, cfg_tiles_x_m1} + 9'd1;
    end
  end

  // box in tiles
  wire [7:0] bn_xmin = bn_pend_record[TN_REC_XMIN+4+:8];
  wire [7:0] bn_ymin = bn_pend_record[TN_REC_YMIN+4+:8];
  wire [7:0] bn_xmax = bn_pend_record[TN_REC_XMAX+4+:8];
  wire [7:0] bn_ymax = bn_pend_record[TN_REC_YMAX+4+:8];
  wire [7:0] bn_txmin = bn_msaa_q ? bn_xmin : {1'b0, bn_xmin[7:1]};
  wire [7:0] bn_tymin = bn_msaa_q ? bn_ymin : {1'b0, bn_ymin[7:1]};
  wire [7:0] bn_txmax = bn_msaa_q ? bn_xmax : {1'b0, bn_xmax[7:1]};
  wire [7:0] bn_tymax = bn_msaa_q ? bn_ymax : {1'b0, bn_ymax[7:1]};

  // per-edge terms
  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_edge
      wire [TN_EDGE_W-1:0] edge_at_anchor = bn_pend_record[TN_REC_E0+k*TN_EDGE_W+:TN_EDGE_W];
      wire [TEST_W-1:0] edge_floor = bn_msaa_q
          ? {{(TEST_W - TN_EDGE_W + SHIFT_4X) {edge_at_anchor[TN_EDGE_W-1]}},
             edge_at_anchor[TN_EDGE_W-1:SHIFT_4X]}
          : {{(TEST_W - TN_EDGE_W + SHIFT_1X) {edge_at_anchor[TN_EDGE_W-1]}},
             edge_at_anchor[TN_EDGE_W-1:SHIFT_1X]};
      wire signed [COEF_W-1:0] coef_a = bn_coef_a_s0[k*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] coef_b = bn_coef_b_s0[k*COEF_W+:COEF_W];
      wire [ADJ_W-1:0] pos_a = coef_a[COEF_W-1] ? {ADJ_W{1'b0}}
                                                : {{(ADJ_W - COEF_W) {1'b0}}, coef_a};
      wire [ADJ_W-1:0] pos_b = coef_b[COEF_W-1] ? {ADJ_W{1'b0}}
                                                : {{(ADJ_W - COEF_W) {1'b0}}, coef_b};
      wire [ADJ_W-1:0] tile_adj = pos_a + pos_b;
      wire [STEP_W-1:0] step_a = {{(STEP_W - COEF_W) {coef_a[COEF_W-1]}}, coef_a};
      wire [STEP_W-1:0] step_b = {{(STEP_W - COEF_W) {coef_b[COEF_W-1]}}, coef_b};
      wire [STEP_W-1:0] col = bn_col_s0[k*STEP_W+:STEP_W];
      wire [STEP_W-1:0] row = bn_row_s0[k*STEP_W+:STEP_W];

      // walker steps
      always @(posedge clk) begin
        if (bn_load) begin
          bn_coef_a_s0[k*COEF_W+:COEF_W] <= bn_pend_record[TN_REC_A0+2*k*COEF_W+:COEF_W];
          bn_coef_b_s0[k*COEF_W+:COEF_W] <= bn_pend_record[TN_REC_B0+2*k*COEF_W+:COEF_W];
          bn_edge_s0[k*TEST_W+:TEST_W]   <= edge_floor[TEST_W-1:0];
        end
        if (bn_state_s0 == WK_PREP) begin
          bn_tile_adj_s0[k*ADJ_W+:ADJ_W] <= tile_adj;
          bn_col_s0[k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
          bn_row_s0[k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
          bn_col_start_s0[k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
        end else if (bn_block_issue) begin
          bn_col_s0[k*STEP_W+:STEP_W] <= col + {step_a[STEP_W-3:0], 2'b00};
        end else if (bn_state_s0 == WK_DRAIN) begin
          if (bn_drained && bn_mask_any) begin
            bn_col_s0[k*STEP_W+:STEP_W] <= bn_col_start_s0[k*STEP_W+:STEP_W];
          end else if (bn_drained) begin
            bn_col_s0[k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
            bn_row_s0[k*STEP_W+:STEP_W] <= row + {step_b[STEP_W-3:0], 2'b00};
          end
        end else if (bn_row_done) begin
          bn_row_s0[k*STEP_W+:STEP_W] <= row + step_b;
          bn_col_s0[k*STEP_W+:STEP_W] <= bn_last_row_in_block ? {STEP_W{1'b0}}
                                                              : bn_col_start_s0[k*STEP_W+:STEP_W];
        end else if (bn_tile_issue) begin
          bn_col_s0[k*STEP_W+:STEP_W] <= col + step_a;
        end

        // column of the first passing block in this block row
        if (bn_state_s0 == WK_BLOCK && bn_bx_s0 == {BX_W{1'b0}}) begin
          bn_col_start_s0[k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
        end else if (bn_valid_s2 && bn_tok_s2 == TOK_BLOCK && bn_pass_s2 && !bn_mask_any) begin
          bn_col_start_s0[k*STEP_W+:STEP_W] <= bn_col_s2[k*STEP_W+:STEP_W];
        end
      end

      // stage 1: 4:2 compression and low half of the add
      wire [TEST_W-1:0] term_edge = bn_edge_s0[k*TEST_W+:TEST_W];
      wire [ADJ_W-1:0] adj = (bn_state_s0 == WK_BLOCK) ? {bn_tile_adj_s0[k*ADJ_W+:ADJ_W-2], 2'b00}
                                                       : bn_tile_adj_s0[k*ADJ_W+:ADJ_W];
      wire [TEST_W-1:0] term_adj = {{(TEST_W - ADJ_W) {1'b0}}, adj};
      wire [TEST_W-1:0] term_col = {{(TEST_W - STEP_W) {col[STEP_W-1]}}, col};
      wire [TEST_W-1:0] term_row = {{(TEST_W - STEP_W) {row[STEP_W-1]}}, row};
      wire [TEST_W-1:0] sum_a = term_edge ^ term_adj ^ term_col;
      wire [TEST_W-1:0] car_a = {
        (term_edge[TEST_W-2:0] & term_adj[TEST_W-2:0])
                                 | (term_edge[TEST_W-2:0] & term_col[TEST_W-2:0])
                                 | (term_adj[TEST_W-2:0] & term_col[TEST_W-2:0]),
        1'b0
      };
      wire [TEST_W-1:0] sum_b = sum_a ^ car_a ^ term_row;
      wire [TEST_W-1:0] car_b = {
        (sum_a[TEST_W-2:0] & car_a[TEST_W-2:0])
                                 | (sum_a[TEST_W-2:0] & term_row[TEST_W-2:0])
                                 | (car_a[TEST_W-2:0] & term_row[TEST_W-2:0]),
        1'b0
      };
      wire [TEST_LO_W:0] low_sum = {1'b0, sum_b[TEST_LO_W-1:0]} + {1'b0, car_b[TEST_LO_W-1:0]};

      always @(posedge clk) begin
        bn_carry_s1[k] <= low_sum[TEST_LO_W];
        bn_sum_hi_s1[k*TEST_HI_W+:TEST_HI_W] <= sum_b[TEST_W-1:TEST_LO_W];
        bn_car_hi_s1[k*TEST_HI_W+:TEST_HI_W] <= car_b[TEST_W-1:TEST_LO_W];
      end

      // stage 2: high half, sign only
      wire [TEST_HI_W-1:0] high_sum = bn_sum_hi_s1[k*TEST_HI_W+:TEST_HI_W]
                                      + bn_car_hi_s1[k*TEST_HI_W+:TEST_HI_W]
                                      + {{(TEST_HI_W - 1) {1'b0}}, bn_carry_s1[k]};
      wire non_negative = !high_sum[TEST_HI_W-1];
    end
  endgenerate

  wire bn_pass_s1 = g_edge[0].non_negative && g_edge[1].non_negative && g_edge[2].non_negative;

  // walker control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bn_state_s0   <= WK_IDLE;
      bn_slot_s0    <= {TN_SLOT_W{1'b0}};
      bn_tx_min_s0  <= 8'd0;
      bn_ty_min_s0  <= 8'd0;
      bn_ntx_m1_s0  <= 8'd0;
      bn_nty_m1_s0  <= 8'd0;
      bn_nbx_m1_s0  <= {BX_W{1'b0}};
      bn_dtx_s0     <= 9'd0;
      bn_dty_s0     <= 8'd0;
      bn_bx_s0      <= {BX_W{1'b0}};
      bn_sub_s0     <= 2'd0;
      bn_bfirst_s0  <= {BX_W{1'b0}};
      bn_blast_s0   <= {BX_W{1'b0}};
      bn_row_idx_s0 <= {TN_TILE_IDX_W{1'b0}};
      bn_mask_s0    <= {MAX_BLOCKS{1'b0}};
      bn_ntiles     <= 17'd0;
    end else begin
      case (bn_state_s0)
        WK_IDLE: begin
          if (bn_load) begin
            bn_state_s0  <= WK_PREP;
            bn_slot_s0   <= bn_pend_slot;
            bn_tx_min_s0 <= bn_txmin;
            bn_ty_min_s0 <= bn_tymin;
            bn_ntx_m1_s0 <= bn_txmax - bn_txmin;
            bn_nty_m1_s0 <= bn_tymax - bn_tymin;
          end
        end

        WK_PREP: begin
          bn_ntiles <= ({9'd0, bn_ntx_m1_s0} + 17'd1) * ({9'd0, bn_nty_m1_s0} + 17'd1);
          bn_row_idx_s0 <= bn_ty_min_s0 * {7'd0, bn_tiles_x_q} + {8'd0, bn_tx_min_s0};
          bn_nbx_m1_s0 <= bn_ntx_m1_s0[7:2];
          bn_dtx_s0 <= 9'd0;
          bn_dty_s0 <= 8'd0;
          bn_bx_s0 <= {BX_W{1'b0}};
          bn_sub_s0 <= 2'd0;
          if (bn_rec_issue) begin
            if (bn_ntx_m1_s0[7:2] == {BX_W{1'b0}}) begin
              bn_state_s0  <= WK_TILE;
              bn_mask_s0   <= {{(MAX_BLOCKS - 1) {1'b0}}, 1'b1};
              bn_bfirst_s0 <= {BX_W{1'b0}};
              bn_blast_s0  <= {BX_W{1'b0}};
            end else begin
              bn_state_s0 <= WK_BLOCK;
              bn_mask_s0  <= {MAX_BLOCKS{1'b0}};
            end
          end
        end

        WK_BLOCK: begin
          bn_bx_s0 <= bn_bx_s0 + 1'b1;
          if (bn_bx_s0 == bn_nbx_m1_s0) begin
            bn_state_s0 <= WK_DRAIN;
          end
        end

        WK_DRAIN: begin
          if (bn_drained && bn_mask_any) begin
            bn_state_s0  <= WK_TILE;
            bn_bfirst_s0 <= bn_mask_first;
            bn_blast_s0  <= bn_mask_last;
            bn_bx_s0     <= bn_mask_first;
            bn_dtx_s0    <= {1'b0, bn_mask_first, 2'b00};
            bn_sub_s0    <= 2'd0;
          end else if (bn_drained) begin
            // no block of this block row passed, so skip its four tile rows
            if (bn_nty_m1_s0 - bn_dty_s0 < 8'd4) begin
              bn_state_s0 <= WK_END;
            end else begin
              bn_state_s0   <= WK_BLOCK;
              bn_dty_s0     <= bn_dty_s0 + 8'd4;
              bn_row_idx_s0 <= bn_row_idx_s0 + {5'd0, bn_tiles_x_q, 2'b00};
              bn_bx_s0      <= {BX_W{1'b0}};
            end
          end
        end

        WK_TILE: begin
          if (bn_row_done) begin
            if (bn_last_row) begin
              bn_state_s0 <= WK_END;
            end else begin
              bn_dty_s0     <= bn_dty_s0 + 8'd1;
              bn_row_idx_s0 <= bn_row_idx_s0 + {7'd0, bn_tiles_x_q};
              bn_sub_s0     <= 2'd0;
              if (bn_last_row_in_block && !bn_box_one_block) begin
                bn_state_s0 <= WK_BLOCK;
                bn_mask_s0  <= {MAX_BLOCKS{1'b0}};
                bn_bx_s0    <= {BX_W{1'b0}};
                bn_dtx_s0   <= 9'd0;
              end else begin
                bn_bx_s0  <= bn_bfirst_s0;
                bn_dtx_s0 <= {1'b0, bn_bfirst_s0, 2'b00};
              end
            end
          end else if (bn_tile_issue) begin
            bn_dtx_s0 <= bn_dtx_s0 + 9'd1;
            if (bn_last_in_block) begin
              bn_bx_s0  <= bn_bx_s0 + 1'b1;
              bn_sub_s0 <= 2'd0;
            end else begin
              bn_sub_s0 <= bn_sub_s0 + 2'd1;
            end
          end
        end

        WK_END: begin
          if (bn_end_issue) begin
            bn_state_s0 <= WK_IDLE;
          end
        end

        default: bn_state_s0 <= WK_IDLE;
      endcase

      // block results
      if (bn_valid_s2 && bn_tok_s2 == TOK_BLOCK && bn_pass_s2) begin
        bn_mask_s0[bn_bx_s2] <= 1'b1;
      end
    end
  end

  // test pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bn_valid_s1 <= 1'b0;
      bn_valid_s2 <= 1'b0;
      bn_tok_s1   <= TOK_TILE;
      bn_tok_s2   <= TOK_TILE;
      bn_pass_s2  <= 1'b0;
    end else begin
      bn_valid_s1 <= bn_issue;
      bn_tok_s1   <= bn_issue_tok;
      bn_valid_s2 <= bn_valid_s1;
      bn_tok_s2   <= bn_tok_s1;
      bn_pass_s2  <= bn_pass_s1;
    end
  end

  always @(posedge clk) begin
    bn_slot_s1 <= bn_eof_issue ? bn_pend_slot : bn_slot_s0;
    bn_tile_s1 <= bn_issue_tile;
    bn_bx_s1   <= bn_bx_s0;
    bn_col_s1  <= bn_col_s0;
    bn_slot_s2 <= bn_slot_s1;
    bn_tile_s2 <= bn_tile_s1;
    bn_bx_s2   <= bn_bx_s1;
    bn_col_s2  <= bn_col_s1;
  end

  // items to the list unit
  reg [1:0] bn_out_kind;
  always @(*) begin
    case (bn_tok_s2)
      TOK_REC: bn_out_kind = TN_LST_REC;
      TOK_END: bn_out_kind = TN_LST_TRI_END;
      TOK_EOF: bn_out_kind = TN_LST_EOF;
      default: bn_out_kind = TN_LST_APPEND;
    endcase
  end

  assign bn_out_push = bn_valid_s2 && (bn_tok_s2 != TOK_BLOCK)
                       && ((bn_tok_s2 != TOK_TILE) || bn_pass_s2);
  assign bn_out_in_data = {bn_out_kind, bn_slot_s2, bn_tile_s2};

  tn_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .OUT_REG(1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bn_out_push),
      .in_ready (bn_out_in_ready),
      .in_data  (bn_out_in_data),
      .out_valid(bn_lst_valid),
      .out_ready(ls_bn_ready),
      .out_data (bn_out_data),
      .level    (bn_out_level)
  );

  assign bn_lst_kind   = bn_out_data[OUT_W-1-:2];
  assign bn_lst_slot   = bn_out_data[TN_TILE_IDX_W+:TN_SLOT_W];
  assign bn_lst_tile   = bn_out_data[TN_TILE_IDX_W-1:0];
  assign bn_lst_record = bn_pend_record;
  assign bn_lst_ntiles = bn_ntiles;

endmodule
