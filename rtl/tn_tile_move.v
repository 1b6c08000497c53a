// Tile handover control, save-area traffic and write arbitration
//
// In a reloading render the color of the tile that the walker visits after
// the depth owner (named in the owner's descriptor) is read into the spare
// buffer burst by burst behind writeback's reads of that buffer, so the token
// finds it ready; a handover to another tile reads the right one again. Depth
// moves block by block as tn_tile_pending asks. Depth saves and writeback
// jobs take the write channel in the order they begin, and block fetches go
// ahead of color on the read channel. Render done waits for every write
// response.

module tn_tile_move (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cfg_msaa,
    input  wire [  7:0] cfg_tiles_x_m1,
    input  wire [ 31:0] cfg_save_base,
    input  wire         cfg_depth_store,
    input  wire         ax_render_start,
    output wire         tile_allow,
    input  wire         tile_wait,
    input  wire [ 35:0] tile_wait_desc,
    input  wire         own_valid,
    input  wire [ 35:0] own_desc,
    input  wire         commit_new,
    input  wire [ 35:0] commit_desc,
    output wire         last_save,
    output wire         save_held,
    input  wire         save_busy,
    input  wire         fill_busy,
    input  wire         sa_valid,
    output wire         sa_ready,
    input  wire [  3:0] sa_block,
    input  wire         fz_valid,
    output wire         fz_ready,
    input  wire [  3:0] fz_block,
    input  wire         sv_valid,
    output wire         sv_ready,
    input  wire [127:0] sv_data,
    output wire         rl_z_valid,
    output wire [  7:0] rl_z_word,
    output wire [  7:0] refill_word,
    input  wire         refill_wait,
    output wire         rl_c_valid,
    output wire         rl_c_cur,
    output wire [  7:0] rl_c_word,
    output wire         rl_err,
    input  wire         tok_take,
    input  wire [ 19:0] od_tok_tile,
    output wire         tok_allow,
    input  wire         wb_busy,
    input  wire         wb_idle,
    input  wire         wb_read_all,
    input  wire [  7:0] wb_read_words,
    input  wire         wb_aw_valid,
    output wire         wb_aw_ready,
    input  wire [ 31:0] wb_aw_addr,
    input  wire [  7:0] wb_aw_len,
    input  wire         wb_w_valid,
    output wire         wb_w_ready,
    input  wire [127:0] wb_w_data,
    input  wire [ 15:0] wb_w_strb,
    /* verilator lint_off UNUSEDSIGNAL */
    // The arbiter counts beats itself, and the checker compares the two.
    input  wire         wb_w_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         tl_ar_valid,
    input  wire         ax_tl_ar_ready,
    output wire [ 31:0] tl_ar_addr,
    output wire [  7:0] tl_ar_len,
    input  wire         ax_tl_r_valid,
    output wire         tl_r_ready,
    input  wire [  1:0] ax_tl_r_resp,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beats are counted, so the last flag only serves the checker.
    input  wire         ax_tl_r_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         tl_aw_valid,
    input  wire         ax_tl_aw_ready,
    output wire [ 31:0] tl_aw_addr,
    output wire [  7:0] tl_aw_len,
    output wire         tl_w_valid,
    input  wire         ax_tl_w_ready,
    output wire [127:0] tl_w_data,
    output wire [ 15:0] tl_w_strb,
    output wire         tl_w_last,
    input  wire         ax_tl_b_valid,
    output wire         tl_b_ready,
    output wire         tl_render_done
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines far more than one unit uses.
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SAVE_TILE_SHIFT = 13;  // 8 KiB of save area per tile
  localparam [31:0] SAVE_TILE_BYTES = 32'd8192;
  localparam [31:0] DEPTH_OFFSET = 32'd4096;
  localparam integer OWN_DEPTH = 8;
  localparam integer OWN_AW = 3;
  localparam integer OUTST_W = 10;
  localparam integer READ_DEPTH = 16;
  localparam integer READ_AW = 4;
  localparam integer READ_W = 15;  // depth, job, current buffer, length, first word
  localparam [3:0] BLOCK_BEATS_M1 = 4'd15;
  localparam [7:0] RUN_LEN = 8'd3;
  localparam [3:0] FETCH_GAP = 4'd15;
  localparam [3:0] COLOR_MAX = 4'd8;

  // first word of run r of a block, as tn_tile_pending numbers them
  function [7:0] run_word;
    input mode;
    input [3:0] block;
    input [1:0] run;
    begin
      run_word = mode ? {block[3:2], block[1], run, block[0], 2'd0} :
          {block[3:2], run, block[1:0], 2'd0};
    end
  endfunction

  // out of reset
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Handovers ahead of tokens in this render. Only reloading renders keep it
  // in 0 to 2, and only they look at it.
  reg [1:0] bal_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_q <= 2'd0;
    end else if (ax_render_start) begin
      bal_q <= 2'd0;
    end else begin
      bal_q <= bal_q + {1'b0, commit_new} - {1'b0, tok_take};
    end
  end

  // owner and the next tile visited after it
  wire own_reload = own_valid && own_desc[TN_TD_RELOAD];
  wire [7:0] own_tx = own_desc[TN_TD_TX+:8];
  wire [7:0] own_ty = own_desc[TN_TD_TY+:8];
  wire row_end = (own_tx == cfg_tiles_x_m1);
  wire [15:0] successor = row_end ? {own_ty + 8'd1, 8'd0} : {own_ty, own_tx + 8'd1};
  wire [15:0] next_tile = own_desc[TN_TD_NEXT_TX+:16];
  wire next_adjacent = (next_tile == successor);

  // save-area base of the next tile
  reg next_base_valid_q;
  reg [15:0] next_base_tile_q;
  reg [31:0] next_base_q;
  wire next_match = own_valid && next_base_valid_q &&
      (commit_desc[TN_TD_TX+:16] == next_base_tile_q);

  // Save-area base by shift and add over ty, for a new owner whose base is
  // not known, for the first tile's color, and for a next tile that is not
  // the successor.
  reg base_busy_q;
  reg base_own_q;
  reg base_next_q;
  reg [2:0] base_bit_q;
  reg [7:0] base_ty_q;
  reg [15:0] base_tile_q;
  reg [31:0] base_mult_q;
  reg [31:0] base_sum_q;
  reg [31:0] own_base_q;
  reg [31:0] save_base_q;

  reg cj_valid_q;
  reg cj_cur_q;
  reg [15:0] cj_tile_q;
  reg [31:0] cj_base_q;
  reg [8:0] cj_word_q;
  reg [8:0] cj_land_q;
  reg cj_id_q;
  reg cj_want_q;
  wire cj_done = cj_valid_q && cj_land_q[8];

  wire first_color = tile_wait && !own_valid && tile_wait_desc[TN_TD_RELOAD];
  wire first_loaded = cj_valid_q && cj_cur_q && (cj_tile_q == tile_wait_desc[TN_TD_TX+:16]);
  wire base_own = commit_new && !next_match;
  wire base_first = first_color && !first_loaded && !base_busy_q && !commit_new;
  wire own_base_ok = !(base_busy_q && base_own_q);
  wire next_base_want = own_valid && !own_desc[TN_TD_LAST] && !next_base_valid_q && !commit_new;
  wire next_base_step = next_base_want && next_adjacent && own_base_ok;
  wire base_next = next_base_want && !next_adjacent && !base_busy_q && !tile_wait;
  wire base_go = base_own || base_first || base_next;
  wire [15:0] base_desc = base_own ? commit_desc[15:0] :
      base_next ? next_tile : tile_wait_desc[15:0];
  wire base_done = base_busy_q && (base_bit_q == 3'd7);
  wire [8:0] tiles_x = {1'b0, cfg_tiles_x_m1} + 9'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_busy_q <= 1'b0;
    end else if (base_go) begin
      base_busy_q <= 1'b1;
    end else if (base_done) begin
      base_busy_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (base_go) begin
      base_sum_q  <= cfg_save_base + ({24'd0, base_desc[TN_TD_TX+:8]} << SAVE_TILE_SHIFT);
      base_mult_q <= {23'd0, tiles_x} << SAVE_TILE_SHIFT;
      base_ty_q   <= base_desc[TN_TD_TY+:8];
      base_tile_q <= base_desc[TN_TD_TX+:16];
      base_bit_q  <= 3'd0;
      base_own_q  <= base_own;
      base_next_q <= base_next;
    end else if (base_busy_q) begin
      if (base_ty_q[base_bit_q]) begin
        base_sum_q <= base_sum_q + base_mult_q;
      end
      base_mult_q <= {base_mult_q[30:0], 1'b0};
      base_bit_q  <= base_bit_q + 3'd1;
    end
  end

  // The old owner's base stays for its save. The next tile's base is the
  // owner's plus one tile for the successor, and it becomes the owner's base
  // when that tile is handed over.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base_valid_q <= 1'b0;
    end else if (ax_render_start || commit_new) begin
      next_base_valid_q <= 1'b0;
    end else if (next_base_step || (base_done && base_next_q)) begin
      next_base_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit_new || last_save) begin
      save_base_q <= own_base_q;
    end
    if (commit_new && next_match) begin
      own_base_q <= next_base_q;
    end else if (base_done && base_own_q) begin
      own_base_q <= base_sum_q;
    end
    if (next_base_step) begin
      next_base_q      <= own_base_q + SAVE_TILE_BYTES;
      next_base_tile_q <= next_tile;
    end else if (base_done && base_next_q) begin
      next_base_q      <= base_sum_q;
      next_base_tile_q <= next_tile;
    end
  end

  // Color job. The first tile loads into the current buffer, the successor
  // into the spare once bal_q says the spare is no longer the owner's, and a
  // handover to another tile corrects the spare. A new job leaves the beats
  // of an old one to land in the spare uncounted.
  wire cj_next = own_reload && !own_desc[TN_TD_LAST] && (bal_q == 2'd1) && next_base_valid_q &&
      !cj_want_q && !commit_new && (!cj_valid_q || cj_done) &&
      !(cj_valid_q && !cj_cur_q && (cj_tile_q == next_tile));
  wire cj_fix = cj_want_q && own_base_ok && !commit_new;
  wire cj_first = base_done && !base_own_q && !base_next_q;
  wire cj_start = cj_first || cj_fix || cj_next;
  wire cj_miss = own_valid && commit_desc[TN_TD_RELOAD] &&
      !(cj_valid_q && !cj_cur_q && (cj_tile_q == commit_desc[TN_TD_TX+:16]));

  // read tracking, one entry per color burst or depth block, in issue order
  reg [READ_W-1:0] rt_q[0:READ_DEPTH-1];
  reg [READ_AW-1:0] rt_wr_q;
  reg [READ_AW-1:0] rt_rd_q;
  reg [READ_AW:0] rt_count_q;
  reg [3:0] rt_beat_q;
  wire rt_room = (rt_count_q != READ_DEPTH[READ_AW:0]);

  // Depth block fetch, four bursts of four beats. Fetches go at most one
  // block per 16 clocks, the rate at which the read channel returns them, so
  // that a reload without a save still takes the blocks named meanwhile.
  // No block is fetched while its save waits for the write channel, because
  // the fetch would hold the read channel until the save reads its runs.
  reg dg_active_q;
  reg [3:0] dg_block_q;
  reg [1:0] dg_run_q;
  reg [3:0] fz_gap_q;
  assign fz_ready = !dg_active_q && rt_room && own_base_ok && run_q && (fz_gap_q == 4'd0) &&
      !save_held;
  wire fz_take = fz_valid && fz_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fz_gap_q <= 4'd0;
    end else if (fz_take) begin
      fz_gap_q <= FETCH_GAP;
    end else if (fz_gap_q != 4'd0) begin
      fz_gap_q <= fz_gap_q - 4'd1;
    end
  end

  // color bursts
  reg ar_valid_q;
  reg [31:0] ar_addr_q;
  reg [7:0] ar_len_q;
  wire [31:0] cj_addr = cj_base_q + {19'd0, cj_word_q, 4'd0};
  wire [8:0] cj_to_4k = 9'd256 - {1'b0, cj_addr[11:4]};
  wire [8:0] cj_left = 9'd256 - cj_word_q;
  wire [8:0] cj_cap = (cj_to_4k < cj_left) ? cj_to_4k : cj_left;
  wire [4:0] cj_beats = (cj_cap > 9'd16) ? 5'd16 : cj_cap[4:0];
  // Color reads wait until every block of the owner has been asked for,
  // because a color burst ahead of a block delays it by 16 beats, and at
  // most eight are in flight, so a handover waits behind 128 color beats at
  // most. A run of a block is read once the save has read its last word.
  // A burst into the spare waits until writeback has read every word it
  // writes. Sixteen words, the longest burst, keep the 4 KiB split off this
  // compare.
  reg [3:0] color_out_q;
  wire ar_take = tl_ar_valid && ax_tl_ar_ready;
  wire fetch_due = !save_held && (fz_valid || (own_reload && save_busy));
  wire spare_read = wb_read_all || ({1'b0, cj_word_q[7:0]} + 9'd16 <= {1'b0, wb_read_words});
  wire color_ok = cj_valid_q && !cj_word_q[8] && (cj_cur_q || spare_read) && rt_room &&
      !fetch_due && (color_out_q != COLOR_MAX);
  assign refill_word = run_word(cfg_msaa, dg_block_q, dg_run_q) | 8'd3;
  wire ar_depth = dg_active_q && (!ar_valid_q || ar_take) && !refill_wait;
  wire ar_color = color_ok && !ar_valid_q && !dg_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cj_valid_q  <= 1'b0;
      cj_want_q   <= 1'b0;
      cj_id_q     <= 1'b0;
      dg_active_q <= 1'b0;
      ar_valid_q  <= 1'b0;
    end else begin
      if (ax_render_start) begin
        cj_valid_q <= 1'b0;
        cj_want_q  <= 1'b0;
      end else begin
        if (cj_start) begin
          cj_valid_q <= 1'b1;
          cj_id_q    <= ~cj_id_q;
        end
        if (commit_new) begin
          cj_want_q <= cj_miss;
        end else if (cj_fix) begin
          cj_want_q <= 1'b0;
        end
      end

      if (fz_take) begin
        dg_active_q <= 1'b1;
      end else if (ar_depth && (dg_run_q == 2'd3)) begin
        dg_active_q <= 1'b0;
      end

      if (ar_depth || ar_color) begin
        ar_valid_q <= 1'b1;
      end else if (ar_take) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cj_start) begin
      cj_cur_q  <= cj_first;
      cj_tile_q <= cj_first ? base_tile_q : cj_fix ? own_desc[TN_TD_TX+:16] : next_tile;
      cj_base_q <= cj_first ? base_sum_q : cj_fix ? own_base_q : next_base_q;
      cj_word_q <= 9'd0;
    end else if (ar_color) begin
      cj_word_q <= cj_word_q + {4'd0, cj_beats};
    end
    if (fz_take) begin
      dg_block_q <= fz_block;
      dg_run_q   <= 2'd0;
    end else if (ar_depth) begin
      dg_run_q <= dg_run_q + 2'd1;
    end
    if (ar_depth) begin
      ar_addr_q <= own_base_q + DEPTH_OFFSET + {20'd0, run_word(
          cfg_msaa, dg_block_q, dg_run_q
      ), 4'd0};
      ar_len_q <= RUN_LEN;
    end else if (ar_color) begin
      ar_addr_q <= cj_addr;
      ar_len_q  <= {3'd0, cj_beats - 5'd1};
    end
  end

  assign tl_ar_valid = ar_valid_q;
  assign tl_ar_addr  = ar_addr_q;
  assign tl_ar_len   = ar_len_q;

  // read data, steered by the oldest entry
  wire r_take = ax_tl_r_valid && tl_r_ready;
  wire [READ_W-1:0] rt_head = rt_q[rt_rd_q];
  wire head_depth = rt_head[14];
  wire head_job = rt_head[13];
  wire head_cur = rt_head[12];
  wire [3:0] head_len = rt_head[11:8];
  wire [7:0] head_word = rt_head[7:0];
  wire r_end = r_take && (rt_beat_q == head_len);
  wire rt_push = fz_take || ar_color;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_wr_q    <= {READ_AW{1'b0}};
      rt_rd_q    <= {READ_AW{1'b0}};
      rt_count_q <= {(READ_AW + 1) {1'b0}};
      rt_beat_q  <= 4'd0;
    end else begin
      rt_count_q <= rt_count_q + {{READ_AW{1'b0}}, rt_push} - {{READ_AW{1'b0}}, r_end};
      if (rt_push) begin
        rt_wr_q <= rt_wr_q + 1'b1;
      end
      if (r_end) begin
        rt_rd_q   <= rt_rd_q + 1'b1;
        rt_beat_q <= 4'd0;
      end else if (r_take) begin
        rt_beat_q <= rt_beat_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (fz_take) begin
      rt_q[rt_wr_q] <= {1'b1, cj_id_q, 1'b0, BLOCK_BEATS_M1, 4'd0, fz_block};
    end else if (ar_color) begin
      rt_q[rt_wr_q] <= {1'b0, cj_id_q, cj_cur_q, cj_beats[3:0] - 4'd1, cj_word_q[7:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cj_land_q <= 9'd0;
    end else if (cj_start) begin
      cj_land_q <= 9'd0;
    end else if (r_take && !head_depth && (head_job == cj_id_q)) begin
      cj_land_q <= cj_land_q + 9'd1;
    end
  end

  // color bursts in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      color_out_q <= 4'd0;
    end else begin
      color_out_q <= color_out_q + {3'd0, ar_color} - {3'd0, r_end && !head_depth};
    end
  end

  assign tl_r_ready = run_q;
  assign rl_z_valid = r_take && head_depth;
  assign rl_z_word  = run_word(cfg_msaa, head_word[3:0], rt_beat_q[3:2]) | {6'd0, rt_beat_q[1:0]};
  assign rl_c_valid = r_take && !head_depth;
  assign rl_c_cur   = head_cur;
  assign rl_c_word  = head_word + {4'd0, rt_beat_q};
  assign rl_err     = (ax_tl_r_resp != TN_RESP_OKAY);

  // depth save addresses, four bursts per block
  reg  [3:0] sa_q                                   [0:1];
  reg        sa_wr_q;
  reg        sa_rd_q;
  reg  [1:0] sa_count_q;
  reg  [1:0] sa_run_q;
  wire       sa_busy = (sa_count_q != 2'd0);
  wire       sa_take;
  wire       sa_end = sa_take && (sa_run_q == 2'd3);
  wire [3:0] sa_head = sa_q[sa_rd_q];

  assign sa_ready = (sa_count_q != 2'd2);
  wire sa_push = sa_valid && sa_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_wr_q    <= 1'b0;
      sa_rd_q    <= 1'b0;
      sa_count_q <= 2'd0;
      sa_run_q   <= 2'd0;
    end else begin
      sa_count_q <= sa_count_q + {1'b0, sa_push} - {1'b0, sa_end};
      if (sa_push) begin
        sa_wr_q <= ~sa_wr_q;
      end
      if (sa_end) begin
        sa_rd_q <= ~sa_rd_q;
      end
      if (sa_take) begin
        sa_run_q <= sa_run_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (sa_push) begin
      sa_q[sa_wr_q] <= sa_block;
    end
  end

  wire save_all = save_busy || sa_busy;
  reg  wb_first_q;
  assign save_held = wb_first_q && save_all;
  wire [31:0] sa_addr = save_base_q + DEPTH_OFFSET + {20'd0, run_word(
      cfg_msaa, sa_head, sa_run_q
  ), 4'd0};

  // Address arbitration. A depth save and a writeback job take the channel
  // in the order they begin. A save normally begins first, at the handover
  // before the old tile's token, and then no test waits behind color beats.
  // A save that begins during a writeback, after a short tile, waits for its
  // last burst, because the next tile needs that color as much as its depth.
  // The choice is held while an address waits so that its payload stays
  // stable.
  reg [4:0] own_q[0:OWN_DEPTH-1];
  reg [OWN_AW-1:0] own_wr_q;
  reg [OWN_AW-1:0] own_rd_q;
  reg [OWN_AW:0] own_count_q;
  reg aw_lock_q;
  reg aw_sel_q;
  wire own_full = (own_count_q == OWN_DEPTH[OWN_AW:0]);
  wire aw_sel = aw_lock_q ? aw_sel_q : (save_all && !wb_first_q);
  wire aw_take = tl_aw_valid && ax_tl_aw_ready;

  assign tl_aw_valid = (aw_sel ? sa_busy : wb_aw_valid) && !own_full;
  assign tl_aw_addr  = aw_sel ? sa_addr : wb_aw_addr;
  assign tl_aw_len   = aw_sel ? RUN_LEN : wb_aw_len;
  assign wb_aw_ready = ax_tl_aw_ready && !aw_sel && !own_full;
  assign sa_take     = aw_take && aw_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lock_q  <= 1'b0;
      aw_sel_q   <= 1'b0;
      wb_first_q <= 1'b0;
    end else begin
      aw_lock_q  <= tl_aw_valid && !ax_tl_aw_ready;
      aw_sel_q   <= aw_sel;
      wb_first_q <= wb_busy && (wb_first_q || !save_all);
    end
  end

  // write data follows the address order
  reg  [3:0] w_beat_q;
  wire [4:0] own_head = own_q[own_rd_q];
  wire       head_save = own_head[4];
  wire       own_any = (own_count_q != {(OWN_AW + 1) {1'b0}});
  wire       w_take = tl_w_valid && ax_tl_w_ready;
  wire       w_end = w_take && tl_w_last;

  assign tl_w_valid = own_any && (head_save ? sv_valid : wb_w_valid);
  assign tl_w_data  = head_save ? sv_data : wb_w_data;
  assign tl_w_strb  = head_save ? {TN_AXI_STRB_W{1'b1}} : wb_w_strb;
  assign tl_w_last  = (w_beat_q == own_head[3:0]);
  assign wb_w_ready = own_any && !head_save && ax_tl_w_ready;
  assign sv_ready   = own_any && head_save && ax_tl_w_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_wr_q    <= {OWN_AW{1'b0}};
      own_rd_q    <= {OWN_AW{1'b0}};
      own_count_q <= {(OWN_AW + 1) {1'b0}};
      w_beat_q    <= 4'd0;
    end else begin
      own_count_q <= own_count_q + {{OWN_AW{1'b0}}, aw_take} - {{OWN_AW{1'b0}}, w_end};
      if (aw_take) begin
        own_wr_q <= own_wr_q + 1'b1;
      end
      if (w_end) begin
        own_rd_q <= own_rd_q + 1'b1;
        w_beat_q <= 4'd0;
      end else if (w_take) begin
        w_beat_q <= w_beat_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      own_q[own_wr_q] <= {aw_sel, tl_aw_len[3:0]};
    end
  end

  // a token waits until the spare buffer holds the next owner's color
  reg last_pending_q;
  // the last tile's depth store waits for its reload to finish
  wire last_ok = !last_pending_q && !base_busy_q && !save_all && !fill_busy;
  wire next_ok = !own_reload || ((bal_q == 2'd2) && !cj_want_q && cj_done && !cj_cur_q &&
      (cj_tile_q == own_desc[TN_TD_TX+:16]));
  // In a reloading render the token of an empty first tile can reach us before
  // that tile's handover, so hold it until the handover has loaded the buffer.
  wire first_pending = od_tok_tile[TN_TD_RELOAD] && !own_valid;
  assign tok_allow = !first_pending && (od_tok_tile[TN_TD_LAST] ? last_ok : next_ok);
  assign last_save = tok_take && od_tok_tile[TN_TD_LAST] && own_valid &&
      (own_desc[TN_TD_SAVE] || cfg_depth_store);

  // a new tile's handover waits for the last one's base and saves
  wire first_ok = tile_wait_desc[TN_TD_RELOAD] ? (first_loaded && cj_done) : !base_busy_q;
  wire next_tile_ok = (!tile_wait_desc[TN_TD_RELOAD] || (bal_q <= 2'd1)) && !base_busy_q &&
      !cj_want_q && !sa_busy && !dg_active_q && !last_pending_q;
  assign tile_allow = own_valid ? next_tile_ok : first_ok;

  // write responses and render done
  reg [OUTST_W-1:0] outstanding_q;
  reg done_q;
  wire b_take = ax_tl_b_valid && tl_b_ready;
  wire reads_idle = (rt_count_q == {(READ_AW + 1) {1'b0}}) && !ar_valid_q && !dg_active_q;
  wire drained = wb_idle && !save_all && !own_any && reads_idle &&
      (outstanding_q == {OUTST_W{1'b0}});

  assign tl_b_ready = run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= {OUTST_W{1'b0}};
      last_pending_q <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + {{(OUTST_W - 1) {1'b0}}, aw_take} -
          {{(OUTST_W - 1) {1'b0}}, b_take};
      done_q <= 1'b0;
      if (tok_take && od_tok_tile[TN_TD_LAST]) begin
        last_pending_q <= 1'b1;
      end else if (last_pending_q && drained) begin
        last_pending_q <= 1'b0;
        done_q         <= 1'b1;
      end
    end
  end

  assign tl_render_done = done_q;

endmodule
