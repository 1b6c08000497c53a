// Walker front end: tile table and chunk chains
//
// The tile table is read ahead in long bursts, and a scanner picks the tiles
// to visit from it, passing over the empty tiles of a later partial render at
// one a clock. A fetcher takes each visited tile's entry, queues its marker
// for the decoder and reads its chunks into two chunk slots, following a link
// as soon as the chunk's last beat brings it in. The decoder turns the slots
// back into TILE_BEGIN, STATE, PRIM and TILE_END commands in list order, so
// the next tile's entry and first chunk are on chip before the current tile
// is decoded.

module tn_walk_list (
    input wire clk,
    input wire rst_n,

    // render control and pass bounds
    input wire        wk_start,
    input wire [ 1:0] wk_mode,
    input wire [ 7:0] wk_tiles_x_m1,
    input wire [16:0] wk_tile_count,
    input wire [31:0] wk_table_base,
    input wire [31:0] wk_pool_base,
    input wire [23:0] wk_pool_gran,
    input wire [23:0] wk_rec_count,
    input wire [23:0] wk_top_gran,

    // list memory port
    output wire         wk_lst_ar_valid,
    input  wire         ax_wkl_ar_ready,
    output wire [ 31:0] wk_lst_ar_addr,
    output wire [  7:0] wk_lst_ar_len,
    input  wire         ax_wkl_r_valid,
    output wire         wk_lst_r_ready,
    input  wire [127:0] ax_wkl_r_data,
    // only resp bit 1 marks an error, EXOKAY never comes back
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] ax_wkl_r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         ax_wkl_r_last,

    // commands to the record fetcher
    output reg         wk_cmd_valid,
    input  wire        wk_cmd_ready,
    output reg  [ 1:0] wk_cmd_kind,
    output reg  [35:0] wk_cmd_data,

    // errors
    output wire wk_err_pointer,
    output wire wk_err_chain,
    output wire wk_err_entry
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TBL_DEPTH = 16;
  localparam integer TBL_ADDR_W = 4;
  localparam integer TBL_BURST = 8;
  localparam integer ENTRY_W = 53;
  localparam integer TBL_W = 2 * ENTRY_W + 1;
  localparam integer CHUNK_BEATS = 4;
  localparam integer WORDS_W = 32 * TN_CHUNK_ENTRIES;
  localparam integer INFO_W = TN_TD_W + 1;
  localparam integer NCHUNK = 2;
  localparam integer VISIT_W = 1 + 4 * TN_TILE_XY_W + ENTRY_W;

  // entry fields inside one packed table entry
  localparam integer TE_HEAD = 0;
  localparam integer TE_VALID = 24;
  localparam integer TE_TAIL = 25;
  localparam integer TE_COUNT = 49;

  // fetcher states
  localparam [2:0] CF_IDLE = 3'd0;
  localparam [2:0] CF_ENTRY = 3'd1;
  localparam [2:0] CF_ADDR = 3'd2;
  localparam [2:0] CF_REQ = 3'd3;
  localparam [2:0] CF_WAIT = 3'd4;
  localparam [2:0] CF_LINK = 3'd5;

  // decoder states
  localparam [2:0] DC_IDLE = 3'd0;
  localparam [2:0] DC_TILE = 3'd1;
  localparam [2:0] DC_CHUNK = 3'd2;
  localparam [2:0] DC_DECODE = 3'd3;
  localparam [2:0] DC_LINK = 3'd4;
  localparam [2:0] DC_END = 3'd5;

  // how a chunk's list goes on after its last entry
  localparam [1:0] LK_NEXT = 2'd0;
  localparam [1:0] LK_STOP = 2'd1;
  localparam [1:0] LK_POINTER = 2'd2;
  localparam [1:0] LK_CHAIN = 2'd3;

  function automatic in_pool;
    input [23:0] granule;
    input [23:0] low;
    input [23:0] high;
    begin
      in_pool = (granule >= low) && (granule < high);
    end
  endfunction

  integer index;

  // fetcher state
  reg [2:0] wk_cf_q;
  reg [16:0] wk_cf_tile_q;
  reg wk_cf_last_q;
  reg [23:0] wk_cf_gran_q;
  reg [23:0] wk_cf_tail_q;
  reg [3:0] wk_cf_count_q;
  reg [31:0] wk_cf_addr_q;
  reg wk_cf_is_tail_q;
  reg wk_cf_first_q;
  reg [23:0] wk_chain_q;
  reg [23:0] wk_chain_limit_q;
  reg wk_cf_abort_q;
  reg [31:0] wk_link_q;
  reg wk_fill_slot_q;
  reg [1:0] wk_fill_beat_q;

  // chunk slots
  reg [NCHUNK-1:0] wk_ck_valid_q;
  reg [NCHUNK-1:0] wk_ck_done_q;
  reg [NCHUNK-1:0] wk_ck_err_q;
  reg [NCHUNK-1:0] wk_ck_closed_q;
  reg [NCHUNK-1:0] wk_ck_first_q;
  reg [1:0] wk_ck_link_q[0:NCHUNK-1];
  reg [3:0] wk_ck_used_q[0:NCHUNK-1];
  reg [WORDS_W-1:0] wk_ck_words_q[0:NCHUNK-1];
  reg wk_ck_wr_q;
  reg wk_ck_rd_q;

  // decoder state
  reg [2:0] wk_dc_q;
  reg [16:0] wk_dc_tile_q;
  reg [TN_TD_W-1:0] wk_desc_q;
  reg wk_dc_first_q;
  reg [3:0] wk_word_idx_q;
  reg [3:0] wk_ent_left_q;
  reg wk_err_pointer_q;
  reg wk_err_chain_q;
  reg wk_err_entry_q;

  // list port
  reg wk_r_ready_q;
  reg [15:0] wk_tb_left_q;
  reg [31:0] wk_tb_addr_q;
  reg [4:0] wk_tb_resv_q;
  reg wk_tb_step_q;
  reg wk_ar_valid_q;
  reg [31:0] wk_ar_addr_q;
  reg [7:0] wk_ar_len_q;

  // ---------------------------------------------------------------------------
  // table prefetch and the shared address register

  // beats per table burst: at most TBL_BURST, the table's rest, and what fits
  // before 4 KiB
  wire [3:0] wk_tb_to_page = (wk_tb_addr_q[11:4] > 8'd248) ? 4'd0 - wk_tb_addr_q[7:4] :
      TBL_BURST[3:0];
  wire [3:0] wk_tb_left_cap = (wk_tb_left_q > TBL_BURST[15:0]) ? TBL_BURST[3:0] : wk_tb_left_q[3:0];
  wire [3:0] wk_tb_len = (wk_tb_to_page < wk_tb_left_cap) ? wk_tb_to_page : wk_tb_left_cap;
  wire [4:0] wk_tb_free = TBL_DEPTH[4:0] - wk_tb_resv_q;
  wire wk_tb_want = (wk_tb_left_q != 16'd0) && (wk_tb_free >= {1'b0, wk_tb_len});

  wire wk_ord_full;
  wire wk_ord_empty;
  wire wk_ord_chunk;
  wire wk_ar_free = !wk_ar_valid_q || ax_wkl_ar_ready;
  wire wk_slot_free = !wk_ck_valid_q[wk_ck_wr_q];
  wire wk_load_ck = (wk_cf_q == CF_REQ) && !wk_cf_abort_q && wk_slot_free && wk_ar_free &&
                    !wk_ord_full;
  wire wk_load_tb = !wk_load_ck && (wk_cf_q != CF_IDLE) && wk_tb_want && !wk_tb_step_q && wk_ar_free &&
                    !wk_ord_full;

  wire wk_tbl_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ar_valid_q <= 1'b0;
      wk_ar_addr_q  <= 32'd0;
      wk_ar_len_q   <= 8'd0;
      wk_tb_left_q  <= 16'd0;
      wk_tb_addr_q  <= 32'd0;
      wk_tb_resv_q  <= 5'd0;
      wk_tb_step_q  <= 1'b0;
    end else if (wk_start) begin
      wk_ar_valid_q <= 1'b0;
      wk_tb_left_q  <= wk_tile_count[16:1] + {15'd0, wk_tile_count[0]};
      wk_tb_addr_q  <= wk_table_base;
      wk_tb_resv_q  <= 5'd0;
      wk_tb_step_q  <= 1'b0;
    end else begin
      if (wk_load_ck) begin
        wk_ar_valid_q <= 1'b1;
        wk_ar_addr_q  <= wk_cf_addr_q;
        wk_ar_len_q   <= CHUNK_BEATS[7:0] - 8'd1;
      end else if (wk_load_tb) begin
        wk_ar_valid_q <= 1'b1;
        wk_ar_addr_q  <= wk_tb_addr_q;
        wk_ar_len_q   <= {4'd0, wk_tb_len} - 8'd1;
      end else if (ax_wkl_ar_ready) begin
        wk_ar_valid_q <= 1'b0;
      end
      // The table count and address step one clock after a table burst, so
      // ax_wkl_ar_ready stays off their adders. The burst length is still the
      // same then, and no table burst follows right after another.
      wk_tb_step_q <= wk_load_tb;
      if (wk_tb_step_q) begin
        wk_tb_left_q <= wk_tb_left_q - {12'd0, wk_tb_len};
        wk_tb_addr_q <= wk_tb_addr_q + {24'd0, wk_tb_len, 4'd0};
      end
      wk_tb_resv_q <= wk_tb_resv_q + (wk_load_tb ? {1'b0, wk_tb_len} : 5'd0) - {4'd0, wk_tbl_pop};
    end
  end

  assign wk_lst_ar_valid = wk_ar_valid_q;
  assign wk_lst_ar_addr  = wk_ar_addr_q;
  assign wk_lst_ar_len   = wk_ar_len_q;

  // burst order on the list port: 1 for a chunk, 0 for table beats
  wire wk_r_beat = ax_wkl_r_valid && wk_r_ready_q && !wk_ord_empty;

  // Queue occupancy is covered by the reservation counters, so some FIFO
  // status pins are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  tn_walk_fifo #(
      .WIDTH (1),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_load_ck || wk_load_tb),
      .push_data(wk_load_ck),
      .pop      (wk_r_beat && ax_wkl_r_last),
      .head     (wk_ord_chunk),
      .empty    (wk_ord_empty),
      .full     (wk_ord_full),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // table entry queue

  wire wk_r_err = ax_wkl_r_resp[1];
  wire [63:0] wk_r_lo = ax_wkl_r_data[63:0];
  wire [63:0] wk_r_hi = ax_wkl_r_data[127:64];
  wire [TBL_W-1:0] wk_tbl_in = {
    wk_r_err,
    wk_r_hi[59:56],
    wk_r_hi[55:32],
    wk_r_hi[TN_LINK_VALID],
    wk_r_hi[23:0],
    wk_r_lo[59:56],
    wk_r_lo[55:32],
    wk_r_lo[TN_LINK_VALID],
    wk_r_lo[23:0]
  };
  wire [TBL_W-1:0] wk_tbl_head;
  wire wk_tbl_empty;

  tn_walk_fifo #(
      .WIDTH (TBL_W),
      .DEPTH (TBL_DEPTH),
      .ADDR_W(TBL_ADDR_W)
  ) u_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_r_beat && !wk_ord_chunk),
      .push_data(wk_tbl_in),
      .pop      (wk_tbl_pop),
      .head     (wk_tbl_head),
      .empty    (wk_tbl_empty),
      .full     (),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // scanner

  // A later partial render skips every tile whose list is empty, except tile
  // (0, 0) and the last tile. A visited tile waits in wk_pv until the next
  // visited tile is known, so that its marker can name that tile.
  reg [16:0] wk_sc_tile_q;
  reg [7:0] wk_sc_tx_q;
  reg [7:0] wk_sc_ty_q;
  reg wk_sc_done_q;
  reg wk_pv_valid_q;
  reg wk_pv_last_q;
  reg [7:0] wk_pv_tx_q;
  reg [7:0] wk_pv_ty_q;
  reg [ENTRY_W-1:0] wk_pv_entry_q;

  wire wk_vs_full;
  wire wk_skip_mode = wk_mode[TN_MODE_SAVE] && wk_mode[TN_MODE_RELOAD];
  wire [ENTRY_W-1:0] wk_sc_entry = wk_sc_tile_q[0] ? wk_tbl_head[ENTRY_W+:ENTRY_W] :
      wk_tbl_head[0+:ENTRY_W];
  wire wk_sc_ok = wk_sc_entry[TE_VALID] && !wk_tbl_head[TBL_W-1];
  wire wk_sc_last = (wk_sc_tile_q == wk_tile_count - 17'd1);
  wire wk_sc_visit = !wk_skip_mode || wk_sc_ok || (wk_sc_tile_q == 17'd0) || wk_sc_last;
  wire wk_sc_have = !wk_sc_done_q && !wk_tbl_empty;
  wire wk_sc_step = wk_sc_have && !(wk_sc_visit && wk_pv_valid_q && wk_vs_full);
  wire wk_sc_flush = wk_sc_done_q && wk_pv_valid_q && !wk_vs_full;
  wire wk_vs_push = (wk_sc_step && wk_sc_visit && wk_pv_valid_q) || wk_sc_flush;
  wire [7:0] wk_vs_next_tx = wk_sc_flush ? wk_pv_tx_q : wk_sc_tx_q;
  wire [7:0] wk_vs_next_ty = wk_sc_flush ? wk_pv_ty_q : wk_sc_ty_q;

  assign wk_tbl_pop = wk_sc_step && (wk_sc_tile_q[0] || wk_sc_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_sc_tile_q  <= 17'd0;
      wk_sc_tx_q    <= 8'd0;
      wk_sc_ty_q    <= 8'd0;
      wk_sc_done_q  <= 1'b1;
      wk_pv_valid_q <= 1'b0;
    end else if (wk_start) begin
      wk_sc_tile_q  <= 17'd0;
      wk_sc_tx_q    <= 8'd0;
      wk_sc_ty_q    <= 8'd0;
      wk_sc_done_q  <= 1'b0;
      wk_pv_valid_q <= 1'b0;
    end else begin
      if (wk_sc_step) begin
        wk_sc_tile_q <= wk_sc_tile_q + 17'd1;
        wk_sc_done_q <= wk_sc_last;
        if (wk_sc_tx_q == wk_tiles_x_m1) begin
          wk_sc_tx_q <= 8'd0;
          wk_sc_ty_q <= wk_sc_ty_q + 8'd1;
        end else begin
          wk_sc_tx_q <= wk_sc_tx_q + 8'd1;
        end
      end
      if (wk_sc_step && wk_sc_visit) begin
        wk_pv_valid_q <= 1'b1;
      end else if (wk_sc_flush) begin
        wk_pv_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wk_sc_step && wk_sc_visit) begin
      wk_pv_last_q  <= wk_sc_last;
      wk_pv_tx_q    <= wk_sc_tx_q;
      wk_pv_ty_q    <= wk_sc_ty_q;
      wk_pv_entry_q <= {wk_sc_entry[ENTRY_W-1:TE_VALID+1], wk_sc_ok, wk_sc_entry[TE_VALID-1:0]};
    end
  end

  // visited tiles for the fetcher
  wire [VISIT_W-1:0] wk_vs_head;
  wire wk_vs_empty;
  wire wk_vs_pop;

  tn_walk_fifo #(
      .WIDTH (VISIT_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_visit (
      .clk(clk),
      .rst_n(rst_n),
      .flush(wk_start),
      .push(wk_vs_push),
      .push_data({
        wk_pv_last_q, wk_vs_next_ty, wk_vs_next_tx, wk_pv_ty_q, wk_pv_tx_q, wk_pv_entry_q
      }),
      .pop(wk_vs_pop),
      .head(wk_vs_head),
      .empty(wk_vs_empty),
      .full(wk_vs_full),
      .count()
  );

  wire [ENTRY_W-1:0] wk_entry = wk_vs_head[0+:ENTRY_W];
  wire wk_entry_ok = wk_entry[TE_VALID];
  wire [7:0] wk_entry_tx = wk_vs_head[ENTRY_W+:8];
  wire [7:0] wk_entry_ty = wk_vs_head[ENTRY_W+8+:8];
  wire [15:0] wk_entry_next = wk_vs_head[ENTRY_W+16+:16];
  wire wk_entry_last = wk_vs_head[VISIT_W-1];
  wire wk_head_ok = in_pool(wk_entry[TE_HEAD+:24], wk_top_gran, wk_pool_gran);

  // ---------------------------------------------------------------------------
  // tile markers for the decoder

  wire wk_info_full;
  wire wk_info_empty;
  wire [INFO_W-1:0] wk_info_head;
  wire wk_info_pop;
  wire wk_take = (wk_cf_q == CF_ENTRY) && !wk_vs_empty && !wk_info_full;
  wire wk_cf_last = (wk_cf_q == CF_ENTRY) ? wk_entry_last : wk_cf_last_q;

  assign wk_vs_pop = wk_take;

  wire [TN_TD_W-1:0] wk_desc_now;

  assign wk_desc_now[TN_TD_TX+:8] = wk_entry_tx;
  assign wk_desc_now[TN_TD_TY+:8] = wk_entry_ty;
  assign wk_desc_now[TN_TD_LAST] = wk_cf_last;
  assign wk_desc_now[TN_TD_RELOAD] = wk_mode[1];
  assign wk_desc_now[TN_TD_SAVE] = wk_mode[0];
  assign wk_desc_now[TN_TD_EMPTY] = !wk_entry_ok;
  assign wk_desc_now[TN_TD_NEXT_TX+:16] = wk_entry_next;

  tn_walk_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_take),
      .push_data({wk_entry_ok && !wk_head_ok, wk_desc_now}),
      .pop      (wk_info_pop),
      .head     (wk_info_head),
      .empty    (wk_info_empty),
      .full     (wk_info_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // chunk fetcher

  wire wk_fill_beat = wk_r_beat && wk_ord_chunk;
  wire wk_fill_last = wk_fill_beat && ax_wkl_r_last;
  wire wk_link_ok = wk_link_q[TN_LINK_VALID] && in_pool(wk_link_q[23:0], wk_top_gran, wk_pool_gran);
  wire wk_fill_err = wk_ck_err_q[wk_fill_slot_q];

  reg [1:0] wk_cf_code;

  always @(*) begin
    if (wk_fill_err || wk_cf_is_tail_q || wk_cf_abort_q) begin
      wk_cf_code = LK_STOP;
    end else if (!wk_link_ok) begin
      wk_cf_code = LK_POINTER;
    end else if (wk_chain_q >= wk_chain_limit_q) begin
      wk_cf_code = LK_CHAIN;
    end else begin
      wk_cf_code = LK_NEXT;
    end
  end

  wire wk_cf_close = (wk_cf_q == CF_LINK);
  wire wk_cf_tile_done = (wk_take && !(wk_entry_ok && wk_head_ok)) ||
                         (wk_cf_close && (wk_cf_code != LK_NEXT)) ||
                         (wk_cf_abort_q && ((wk_cf_q == CF_ADDR) || (wk_cf_q == CF_REQ)));

  // The decoder ends a list early on a bad entry. We stop following that
  // tile's chain then, or a self-linked chunk would be read up to the limit.
  wire wk_dec_abort;
  wire wk_abort_hit = wk_dec_abort && (wk_dc_tile_q == wk_cf_tile_q) && (wk_cf_q != CF_ENTRY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_cf_q          <= CF_IDLE;
      wk_cf_tile_q     <= 17'd0;
      wk_cf_last_q     <= 1'b0;
      wk_cf_gran_q     <= 24'd0;
      wk_cf_tail_q     <= 24'd0;
      wk_cf_count_q    <= 4'd0;
      wk_cf_addr_q     <= 32'd0;
      wk_cf_is_tail_q  <= 1'b0;
      wk_cf_first_q    <= 1'b0;
      wk_chain_q       <= 24'd0;
      wk_chain_limit_q <= 24'd0;
      wk_cf_abort_q    <= 1'b0;
    end else if (wk_start) begin
      wk_cf_q          <= CF_ENTRY;
      wk_cf_tile_q     <= 17'd0;
      wk_cf_abort_q    <= 1'b0;
      wk_chain_limit_q <= (wk_pool_gran > wk_top_gran) ? wk_pool_gran - wk_top_gran : 24'd0;
    end else begin
      if (wk_cf_tile_done) begin
        wk_cf_tile_q <= wk_cf_tile_q + 17'd1;
        wk_cf_abort_q <= 1'b0;
        wk_cf_q <= wk_cf_last ? CF_IDLE : CF_ENTRY;
      end else begin
        if (wk_abort_hit) begin
          wk_cf_abort_q <= 1'b1;
        end
        case (wk_cf_q)
          CF_ENTRY: begin
            if (wk_take) begin
              wk_cf_gran_q  <= wk_entry[TE_HEAD+:24];
              wk_cf_tail_q  <= wk_entry[TE_TAIL+:24];
              wk_cf_count_q <= wk_entry[TE_COUNT+:4];
              wk_cf_last_q  <= wk_entry_last;
              wk_cf_first_q <= 1'b1;
              wk_chain_q    <= 24'd1;
              wk_cf_q       <= CF_ADDR;
            end
          end
          CF_ADDR: begin
            wk_cf_addr_q    <= wk_pool_base + {2'd0, wk_cf_gran_q, 6'd0};
            wk_cf_is_tail_q <= (wk_cf_gran_q == wk_cf_tail_q);
            wk_cf_q         <= CF_REQ;
          end
          CF_REQ: begin
            if (wk_load_ck) begin
              wk_cf_q <= CF_WAIT;
            end
          end
          CF_WAIT: begin
            if (wk_fill_last) begin
              wk_cf_q <= CF_LINK;
            end
          end
          CF_LINK: begin
            wk_cf_gran_q  <= wk_link_q[23:0];
            wk_cf_first_q <= 1'b0;
            wk_chain_q    <= wk_chain_q + 24'd1;
            wk_cf_q       <= CF_ADDR;
          end
          default: wk_cf_q <= CF_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // chunk slots

  wire wk_ck_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ck_valid_q  <= {NCHUNK{1'b0}};
      wk_ck_done_q   <= {NCHUNK{1'b0}};
      wk_ck_err_q    <= {NCHUNK{1'b0}};
      wk_ck_closed_q <= {NCHUNK{1'b0}};
      wk_ck_first_q  <= {NCHUNK{1'b0}};
      wk_ck_wr_q     <= 1'b0;
      wk_ck_rd_q     <= 1'b0;
      wk_fill_slot_q <= 1'b0;
      wk_fill_beat_q <= 2'd0;
      wk_r_ready_q   <= 1'b0;
      for (index = 0; index < NCHUNK; index = index + 1) begin
        wk_ck_link_q[index] <= LK_STOP;
        wk_ck_used_q[index] <= 4'd0;
      end
    end else begin
      wk_r_ready_q <= 1'b1;
      if (wk_start) begin
        wk_ck_valid_q <= {NCHUNK{1'b0}};
        wk_ck_wr_q    <= 1'b0;
        wk_ck_rd_q    <= 1'b0;
      end else begin
        if (wk_load_ck) begin
          wk_ck_valid_q[wk_ck_wr_q]  <= 1'b1;
          wk_ck_done_q[wk_ck_wr_q]   <= 1'b0;
          wk_ck_err_q[wk_ck_wr_q]    <= 1'b0;
          wk_ck_closed_q[wk_ck_wr_q] <= 1'b0;
          wk_ck_first_q[wk_ck_wr_q]  <= wk_cf_first_q;
          wk_ck_used_q[wk_ck_wr_q]   <= wk_cf_is_tail_q ? wk_cf_count_q : TN_CHUNK_ENTRIES[3:0];
          wk_ck_wr_q                 <= !wk_ck_wr_q;
          wk_fill_slot_q             <= wk_ck_wr_q;
          wk_fill_beat_q             <= 2'd0;
        end
        if (wk_fill_beat) begin
          wk_fill_beat_q <= wk_fill_beat_q + 2'd1;
          if (wk_r_err) begin
            wk_ck_err_q[wk_fill_slot_q] <= 1'b1;
          end
          if (ax_wkl_r_last) begin
            wk_ck_done_q[wk_fill_slot_q] <= 1'b1;
          end
        end
        if (wk_cf_close) begin
          wk_ck_closed_q[wk_fill_slot_q] <= 1'b1;
          wk_ck_link_q[wk_fill_slot_q]   <= wk_cf_code;
        end
        if (wk_ck_free) begin
          wk_ck_valid_q[wk_ck_rd_q] <= 1'b0;
          wk_ck_rd_q                <= !wk_ck_rd_q;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wk_fill_beat) begin
      if (wk_fill_beat_q == 2'd3) begin
        wk_ck_words_q[wk_fill_slot_q][384+:96] <= ax_wkl_r_data[95:0];
        wk_link_q                              <= ax_wkl_r_data[127:96];
      end else begin
        wk_ck_words_q[wk_fill_slot_q][wk_fill_beat_q*128+:128] <= ax_wkl_r_data;
      end
    end
  end

  assign wk_lst_r_ready = wk_r_ready_q;

  // ---------------------------------------------------------------------------
  // entry decode

  wire wk_head_valid = wk_ck_valid_q[wk_ck_rd_q] && wk_ck_done_q[wk_ck_rd_q];
  wire wk_head_first = wk_ck_first_q[wk_ck_rd_q];
  wire wk_head_err = wk_ck_err_q[wk_ck_rd_q];
  wire wk_head_closed = wk_ck_closed_q[wk_ck_rd_q];
  wire [1:0] wk_head_link = wk_ck_link_q[wk_ck_rd_q];
  wire [WORDS_W-1:0] wk_head_words = wk_ck_words_q[wk_ck_rd_q];

  wire [31:0] wk_word = wk_head_words[wk_word_idx_q*32+:32];
  wire [1:0] wk_word_type = wk_word[31:30];
  wire [23:0] wk_word_gran = wk_word[23:0];
  wire [6:0] wk_run_len = {1'b0, wk_word[29:24]} + 7'd1;
  wire [24:0] wk_run_avail = {1'b0, wk_rec_count} - {1'b0, wk_word_gran};
  wire wk_run_none = wk_run_avail[24] || (wk_run_avail == 25'd0);
  wire wk_run_clip = !wk_run_none && (wk_run_avail < {18'd0, wk_run_len});
  wire wk_state_ok = in_pool(wk_word_gran, wk_top_gran, wk_pool_gran);

  wire wk_dec_run = (wk_dc_q == DC_DECODE) && (wk_word_type == TN_ENT_RUN);
  wire wk_dec_state = (wk_dc_q == DC_DECODE) && (wk_word_type == TN_ENT_STATE);
  wire wk_dec_push = (wk_dec_run && !wk_run_none) || (wk_dec_state && wk_state_ok);
  wire wk_dec_go = (wk_dec_run || wk_dec_state) && (!wk_dec_push || wk_cmd_ready);
  wire wk_dec_bad = (wk_dc_q == DC_DECODE) &&
                    (!(wk_dec_run || wk_dec_state) || (wk_dec_state && !wk_state_ok));

  wire wk_chunk_discard = (wk_dc_q == DC_CHUNK) && wk_head_valid && wk_dc_first_q && !wk_head_first;
  wire wk_chunk_take = (wk_dc_q == DC_CHUNK) && wk_head_valid && !wk_chunk_discard;
  wire wk_link_take = (wk_dc_q == DC_LINK) && wk_head_closed;

  assign wk_dec_abort = wk_dec_bad;
  assign wk_ck_free = wk_chunk_discard || (wk_chunk_take && wk_head_err) || wk_dec_bad ||
                      wk_link_take;
  assign wk_info_pop = (wk_dc_q == DC_TILE) && !wk_info_empty && wk_cmd_ready;

  always @(*) begin
    wk_cmd_valid = 1'b0;
    wk_cmd_kind  = TN_WK_TILE_BEGIN;
    wk_cmd_data  = wk_info_head[TN_TD_W-1:0];
    case (wk_dc_q)
      DC_TILE: begin
        wk_cmd_valid = !wk_info_empty;
      end
      DC_DECODE: begin
        wk_cmd_valid = wk_dec_push;
        if (wk_dec_run) begin
          wk_cmd_kind = TN_WK_PRIM;
          wk_cmd_data = {5'd0, wk_run_clip ? wk_run_avail[6:0] : wk_run_len, wk_word_gran};
        end else begin
          wk_cmd_kind = TN_WK_STATE;
          wk_cmd_data = {12'd0, wk_word_gran};
        end
      end
      DC_END: begin
        wk_cmd_valid = 1'b1;
        wk_cmd_kind  = TN_WK_TILE_END;
        wk_cmd_data  = wk_desc_q;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // decoder

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_dc_q          <= DC_IDLE;
      wk_dc_tile_q     <= 17'd0;
      wk_desc_q        <= {TN_TD_W{1'b0}};
      wk_dc_first_q    <= 1'b0;
      wk_word_idx_q    <= 4'd0;
      wk_ent_left_q    <= 4'd0;
      wk_err_pointer_q <= 1'b0;
      wk_err_chain_q   <= 1'b0;
      wk_err_entry_q   <= 1'b0;
    end else begin
      wk_err_pointer_q <= 1'b0;
      wk_err_chain_q   <= 1'b0;
      wk_err_entry_q   <= 1'b0;
      if (wk_start) begin
        wk_dc_q      <= DC_TILE;
        wk_dc_tile_q <= 17'd0;
      end else begin
        case (wk_dc_q)
          DC_TILE: begin
            if (wk_info_pop) begin
              wk_desc_q     <= wk_info_head[TN_TD_W-1:0];
              wk_dc_first_q <= 1'b1;
              if (wk_info_head[TN_TD_W]) begin
                wk_err_pointer_q <= 1'b1;
                wk_dc_q          <= DC_END;
              end else if (wk_info_head[TN_TD_EMPTY]) begin
                wk_dc_q <= DC_END;
              end else begin
                wk_dc_q <= DC_CHUNK;
              end
            end
          end
          DC_CHUNK: begin
            if (wk_chunk_take) begin
              wk_dc_first_q <= 1'b0;
              wk_word_idx_q <= 4'd0;
              wk_ent_left_q <= wk_ck_used_q[wk_ck_rd_q];
              if (wk_head_err) begin
                wk_dc_q <= DC_END;
              end else if (wk_ck_used_q[wk_ck_rd_q] == 4'd0) begin
                wk_dc_q <= DC_LINK;
              end else begin
                wk_dc_q <= DC_DECODE;
              end
            end
          end
          DC_DECODE: begin
            if (wk_dec_bad) begin
              wk_err_entry_q   <= !(wk_dec_run || wk_dec_state);
              wk_err_pointer_q <= wk_dec_state;
              wk_dc_q          <= DC_END;
            end else if (wk_dec_go) begin
              wk_err_pointer_q <= wk_dec_run && (wk_run_none || wk_run_clip);
              wk_word_idx_q    <= wk_word_idx_q + 4'd1;
              wk_ent_left_q    <= wk_ent_left_q - 4'd1;
              if (wk_ent_left_q == 4'd1) begin
                wk_dc_q <= DC_LINK;
              end
            end
          end
          DC_LINK: begin
            if (wk_link_take) begin
              wk_err_pointer_q <= (wk_head_link == LK_POINTER);
              wk_err_chain_q   <= (wk_head_link == LK_CHAIN);
              wk_dc_q          <= (wk_head_link == LK_NEXT) ? DC_CHUNK : DC_END;
            end
          end
          DC_END: begin
            if (wk_cmd_ready) begin
              wk_dc_tile_q <= wk_dc_tile_q + 17'd1;
              wk_dc_q      <= wk_desc_q[TN_TD_LAST] ? DC_IDLE : DC_TILE;
            end
          end
          default: wk_dc_q <= DC_IDLE;
        endcase
      end
    end
  end

  assign wk_err_pointer = wk_err_pointer_q;
  assign wk_err_chain   = wk_err_chain_q;
  assign wk_err_entry   = wk_err_entry_q;

endmodule
