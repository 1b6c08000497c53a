// Walker front end: tile table and chunk chains
//
// The tile table is prefetched in 4-beat bursts into a small queue, two
// entries per beat. For each tile in raster order we send TILE_BEGIN, walk
// the tile's chunk chain one chunk at a time, decode its entries into STATE
// and RUN commands for the record fetcher, and close with TILE_END. Every
// granule read from memory is checked against the pass's allocations, and a
// chain is cut off after as many chunks as the pass can have allocated.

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
    input wire [23:0] ls_rec_count,
    input wire [23:0] ls_top_granule,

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
    output reg  [30:0] wk_cmd_data,

    // errors
    output wire wk_err_pointer,
    output wire wk_err_chain,
    output wire wk_err_entry
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TBL_DEPTH = 8;
  localparam integer TBL_ADDR_W = 3;
  localparam integer ENTRY_W = 53;
  localparam integer TBL_W = 2 * ENTRY_W + 1;
  localparam integer CHUNK_BEATS = 4;
  localparam integer WORDS_W = 32 * TN_CHUNK_ENTRIES;

  // entry fields inside one packed table entry
  localparam integer TE_HEAD = 0;
  localparam integer TE_VALID = 24;
  localparam integer TE_TAIL = 25;
  localparam integer TE_COUNT = 49;

  localparam [3:0] FE_IDLE = 4'd0;
  localparam [3:0] FE_ENTRY = 4'd1;
  localparam [3:0] FE_HEAD = 4'd2;
  localparam [3:0] FE_ADDR = 4'd3;
  localparam [3:0] FE_REQ = 4'd4;
  localparam [3:0] FE_WAIT = 4'd5;
  localparam [3:0] FE_DECODE = 4'd6;
  localparam [3:0] FE_LINK = 4'd7;
  localparam [3:0] FE_END = 4'd8;

  reg [3:0] wk_fe_q;
  reg [16:0] wk_tile_q;
  reg [7:0] wk_tx_q;
  reg [7:0] wk_ty_q;
  reg [TN_TD_W-1:0] wk_desc_q;
  reg wk_cur_valid_q;
  reg [23:0] wk_cur_head_q;
  reg [23:0] wk_cur_tail_q;
  reg [3:0] wk_cur_count_q;
  reg [23:0] wk_chunk_gran_q;
  reg [31:0] wk_chunk_addr_q;
  reg wk_is_tail_q;
  reg [23:0] wk_chain_q;
  reg [23:0] wk_chain_limit_q;
  reg [3:0] wk_ent_left_q;
  reg [WORDS_W-1:0] wk_words_q;
  reg [31:0] wk_link_q;
  reg [1:0] wk_ck_beat_q;
  reg wk_ck_err_q;
  reg wk_ck_done_q;
  reg wk_err_pointer_q;
  reg wk_err_chain_q;
  reg wk_err_entry_q;
  reg wk_r_ready_q;

  reg [15:0] wk_tb_left_q;
  reg [31:0] wk_tb_addr_q;
  reg [3:0] wk_tb_resv_q;
  reg wk_ar_valid_q;
  reg [31:0] wk_ar_addr_q;
  reg [7:0] wk_ar_len_q;

  wire wk_last_tile = (wk_tile_q == wk_tile_count - 17'd1);

  // ---------------------------------------------------------------------------
  // table prefetch and the shared address register

  wire [2:0] wk_tb_len = (wk_tb_left_q > 16'd4) ? 3'd4 : wk_tb_left_q[2:0];
  wire [3:0] wk_tb_free = TBL_DEPTH[3:0] - wk_tb_resv_q;
  wire wk_tb_want = (wk_tb_left_q != 16'd0) && (wk_tb_free >= {1'b0, wk_tb_len});

  wire wk_ord_full;
  wire wk_ord_empty;
  wire wk_ord_chunk;
  wire wk_ar_free = !wk_ar_valid_q || ax_wkl_ar_ready;
  wire wk_load_ck = (wk_fe_q == FE_REQ) && wk_ar_free && !wk_ord_full;
  wire wk_load_tb = !wk_load_ck && (wk_fe_q != FE_IDLE) && wk_tb_want && wk_ar_free && !wk_ord_full;

  wire wk_tbl_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ar_valid_q <= 1'b0;
      wk_ar_addr_q  <= 32'd0;
      wk_ar_len_q   <= 8'd0;
      wk_tb_left_q  <= 16'd0;
      wk_tb_addr_q  <= 32'd0;
      wk_tb_resv_q  <= 4'd0;
    end else if (wk_start) begin
      wk_ar_valid_q <= 1'b0;
      wk_tb_left_q  <= wk_tile_count[16:1] + {15'd0, wk_tile_count[0]};
      wk_tb_addr_q  <= wk_table_base;
      wk_tb_resv_q  <= 4'd0;
    end else begin
      if (wk_load_ck) begin
        wk_ar_valid_q <= 1'b1;
        wk_ar_addr_q  <= wk_chunk_addr_q;
        wk_ar_len_q   <= CHUNK_BEATS[7:0] - 8'd1;
      end else if (wk_load_tb) begin
        wk_ar_valid_q <= 1'b1;
        wk_ar_addr_q  <= wk_tb_addr_q;
        wk_ar_len_q   <= {5'd0, wk_tb_len} - 8'd1;
      end else if (ax_wkl_ar_ready) begin
        wk_ar_valid_q <= 1'b0;
      end
      if (wk_load_tb) begin
        wk_tb_left_q <= wk_tb_left_q - {13'd0, wk_tb_len};
        wk_tb_addr_q <= wk_tb_addr_q + {25'd0, wk_tb_len, 4'd0};
      end
      wk_tb_resv_q <= wk_tb_resv_q + (wk_load_tb ? {1'b0, wk_tb_len} : 4'd0) - {3'd0, wk_tbl_pop};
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
      .DEPTH (4),
      .ADDR_W(2)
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
  /* verilator lint_on PINCONNECTEMPTY */

  wire [ENTRY_W-1:0] wk_entry     = wk_tile_q[0] ? wk_tbl_head[ENTRY_W+:ENTRY_W] :
                                                   wk_tbl_head[0+:ENTRY_W];
  wire wk_entry_err = wk_tbl_head[TBL_W-1];
  wire wk_entry_ok = wk_entry[TE_VALID] && !wk_entry_err;
  wire wk_take = (wk_fe_q == FE_ENTRY) && !wk_tbl_empty && wk_cmd_ready;

  assign wk_tbl_pop = wk_take && (wk_tile_q[0] || wk_last_tile);

  wire [TN_TD_W-1:0] wk_desc_now;

  assign wk_desc_now[TN_TD_TX+:8]  = wk_tx_q;
  assign wk_desc_now[TN_TD_TY+:8]  = wk_ty_q;
  assign wk_desc_now[TN_TD_LAST]   = wk_last_tile;
  assign wk_desc_now[TN_TD_RELOAD] = wk_mode[1];
  assign wk_desc_now[TN_TD_SAVE]   = wk_mode[0];
  assign wk_desc_now[TN_TD_EMPTY]  = !wk_entry_ok;

  // ---------------------------------------------------------------------------
  // chunk buffer

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ck_beat_q <= 2'd0;
      wk_ck_err_q  <= 1'b0;
      wk_ck_done_q <= 1'b0;
      wk_r_ready_q <= 1'b0;
    end else begin
      wk_r_ready_q <= 1'b1;
      if (wk_load_ck || wk_start) begin
        wk_ck_beat_q <= 2'd0;
        wk_ck_err_q  <= 1'b0;
        wk_ck_done_q <= 1'b0;
      end else if (wk_r_beat && wk_ord_chunk) begin
        wk_ck_beat_q <= wk_ck_beat_q + 2'd1;
        wk_ck_err_q  <= wk_ck_err_q || wk_r_err;
        wk_ck_done_q <= ax_wkl_r_last;
      end
    end
  end

  assign wk_lst_r_ready = wk_r_ready_q;

  wire wk_shift;

  always @(posedge clk) begin
    if (wk_r_beat && wk_ord_chunk) begin
      if (wk_ck_beat_q == 2'd3) begin
        wk_words_q[384+:96] <= ax_wkl_r_data[95:0];
        wk_link_q           <= ax_wkl_r_data[127:96];
      end else begin
        wk_words_q[wk_ck_beat_q*128+:128] <= ax_wkl_r_data;
      end
    end else if (wk_shift) begin
      wk_words_q <= {32'd0, wk_words_q[WORDS_W-1:32]};
    end
  end

  // ---------------------------------------------------------------------------
  // entry decode

  function automatic in_pool;
    input [23:0] granule;
    input [23:0] low;
    input [23:0] high;
    begin
      in_pool = (granule >= low) && (granule < high);
    end
  endfunction

  wire [31:0] wk_word = wk_words_q[31:0];
  wire [1:0] wk_word_type = wk_word[31:30];
  wire [23:0] wk_word_gran = wk_word[23:0];
  wire [6:0] wk_run_len = {1'b0, wk_word[29:24]} + 7'd1;
  wire [24:0] wk_run_avail = {1'b0, ls_rec_count} - {1'b0, wk_word_gran};
  wire wk_run_none = wk_run_avail[24] || (wk_run_avail == 25'd0);
  wire wk_run_clip = !wk_run_none && (wk_run_avail < {18'd0, wk_run_len});
  wire wk_state_ok = in_pool(wk_word_gran, ls_top_granule, wk_pool_gran);
  wire wk_link_ok = wk_link_q[TN_LINK_VALID] && in_pool(
      wk_link_q[23:0], ls_top_granule, wk_pool_gran
  );

  wire wk_dec_run = (wk_fe_q == FE_DECODE) && (wk_word_type == TN_ENT_RUN);
  wire wk_dec_state = (wk_fe_q == FE_DECODE) && (wk_word_type == TN_ENT_STATE);
  wire wk_dec_push = (wk_dec_run && !wk_run_none) || (wk_dec_state && wk_state_ok);
  wire wk_dec_go = (wk_dec_run || wk_dec_state) && (!wk_dec_push || wk_cmd_ready);

  assign wk_shift = wk_dec_go;

  always @(*) begin
    wk_cmd_valid = 1'b0;
    wk_cmd_kind  = TN_WK_TILE_BEGIN;
    wk_cmd_data  = {11'd0, wk_desc_now};
    case (wk_fe_q)
      FE_ENTRY: begin
        wk_cmd_valid = !wk_tbl_empty;
      end
      FE_DECODE: begin
        wk_cmd_valid = wk_dec_push;
        if (wk_dec_run) begin
          wk_cmd_kind = TN_WK_PRIM;
          wk_cmd_data = {wk_run_clip ? wk_run_avail[6:0] : wk_run_len, wk_word_gran};
        end else begin
          wk_cmd_kind = TN_WK_STATE;
          wk_cmd_data = {7'd0, wk_word_gran};
        end
      end
      FE_END: begin
        wk_cmd_valid = 1'b1;
        wk_cmd_kind  = TN_WK_TILE_END;
        wk_cmd_data  = {11'd0, wk_desc_q};
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // walk state machine

  wire [3:0] wk_tail_used = wk_cur_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_fe_q          <= FE_IDLE;
      wk_tile_q        <= 17'd0;
      wk_tx_q          <= 8'd0;
      wk_ty_q          <= 8'd0;
      wk_desc_q        <= {TN_TD_W{1'b0}};
      wk_cur_valid_q   <= 1'b0;
      wk_cur_head_q    <= 24'd0;
      wk_cur_tail_q    <= 24'd0;
      wk_cur_count_q   <= 4'd0;
      wk_chunk_gran_q  <= 24'd0;
      wk_chunk_addr_q  <= 32'd0;
      wk_is_tail_q     <= 1'b0;
      wk_chain_q       <= 24'd0;
      wk_chain_limit_q <= 24'd0;
      wk_ent_left_q    <= 4'd0;
      wk_err_pointer_q <= 1'b0;
      wk_err_chain_q   <= 1'b0;
      wk_err_entry_q   <= 1'b0;
    end else begin
      wk_err_pointer_q <= 1'b0;
      wk_err_chain_q   <= 1'b0;
      wk_err_entry_q   <= 1'b0;
      if (wk_start) begin
        wk_fe_q <= FE_ENTRY;
        wk_tile_q <= 17'd0;
        wk_tx_q <= 8'd0;
        wk_ty_q <= 8'd0;
        wk_chain_limit_q <= (wk_pool_gran > ls_top_granule) ? wk_pool_gran - ls_top_granule : 24'd0;
      end else begin
        case (wk_fe_q)
          FE_ENTRY: begin
            if (wk_take) begin
              wk_desc_q      <= wk_desc_now;
              wk_cur_valid_q <= wk_entry_ok;
              wk_cur_head_q  <= wk_entry[TE_HEAD+:24];
              wk_cur_tail_q  <= wk_entry[TE_TAIL+:24];
              wk_cur_count_q <= wk_entry[TE_COUNT+:4];
              wk_fe_q        <= FE_HEAD;
            end
          end
          FE_HEAD: begin
            if (!wk_cur_valid_q) begin
              wk_fe_q <= FE_END;
            end else if (!in_pool(wk_cur_head_q, ls_top_granule, wk_pool_gran)) begin
              wk_err_pointer_q <= 1'b1;
              wk_fe_q          <= FE_END;
            end else begin
              wk_chunk_gran_q <= wk_cur_head_q;
              wk_chain_q      <= 24'd1;
              wk_fe_q         <= FE_ADDR;
            end
          end
          FE_ADDR: begin
            wk_chunk_addr_q <= wk_pool_base + {2'd0, wk_chunk_gran_q, 6'd0};
            wk_is_tail_q    <= (wk_chunk_gran_q == wk_cur_tail_q);
            wk_fe_q         <= FE_REQ;
          end
          FE_REQ: begin
            if (wk_load_ck) begin
              wk_fe_q <= FE_WAIT;
            end
          end
          FE_WAIT: begin
            if (wk_ck_done_q) begin
              if (wk_ck_err_q) begin
                wk_fe_q <= FE_END;
              end else begin
                wk_ent_left_q <= wk_is_tail_q ? wk_tail_used : TN_CHUNK_ENTRIES[3:0];
                wk_fe_q       <= (wk_is_tail_q && (wk_tail_used == 4'd0)) ? FE_LINK : FE_DECODE;
              end
            end
          end
          FE_DECODE: begin
            if (!(wk_dec_run || wk_dec_state)) begin
              wk_err_entry_q <= 1'b1;
              wk_fe_q        <= FE_END;
            end else if (wk_dec_state && !wk_state_ok) begin
              wk_err_pointer_q <= 1'b1;
              wk_fe_q          <= FE_END;
            end else if (wk_dec_go) begin
              wk_err_pointer_q <= wk_dec_run && (wk_run_none || wk_run_clip);
              wk_ent_left_q    <= wk_ent_left_q - 4'd1;
              if (wk_ent_left_q == 4'd1) begin
                wk_fe_q <= FE_LINK;
              end
            end
          end
          FE_LINK: begin
            if (wk_is_tail_q) begin
              wk_fe_q <= FE_END;
            end else if (!wk_link_ok) begin
              wk_err_pointer_q <= 1'b1;
              wk_fe_q          <= FE_END;
            end else if (wk_chain_q >= wk_chain_limit_q) begin
              wk_err_chain_q <= 1'b1;
              wk_fe_q        <= FE_END;
            end else begin
              wk_chunk_gran_q <= wk_link_q[23:0];
              wk_chain_q      <= wk_chain_q + 24'd1;
              wk_fe_q         <= FE_ADDR;
            end
          end
          FE_END: begin
            if (wk_cmd_ready) begin
              wk_tile_q <= wk_tile_q + 17'd1;
              if (wk_tx_q == wk_tiles_x_m1) begin
                wk_tx_q <= 8'd0;
                wk_ty_q <= wk_ty_q + 8'd1;
              end else begin
                wk_tx_q <= wk_tx_q + 8'd1;
              end
              wk_fe_q <= wk_desc_q[TN_TD_LAST] ? FE_IDLE : FE_ENTRY;
            end
          end
          default: wk_fe_q <= FE_IDLE;
        endcase
      end
    end
  end

  assign wk_err_pointer = wk_err_pointer_q;
  assign wk_err_chain   = wk_err_chain_q;
  assign wk_err_entry   = wk_err_entry_q;

endmodule
