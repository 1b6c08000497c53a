// Tile handover control, save-area traffic and write arbitration
//
// Each new depth owner gets its save-area base by shift and add. A RELOAD
// tile then reads its 8 KiB back, depth words into the depth buffer behind the
// save pointer and color words into the spare buffer once writeback has read
// it out, so every read burst lands at full rate. The first tile of a render
// loads its color into the current buffer before its handover is accepted.
// Depth saves and color writeback share the write channel burst by burst,
// and render done waits for every write response.

module tn_tile_move (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] cfg_tiles_x_m1,
    input  wire [ 31:0] cfg_save_base,
    input  wire         cfg_depth_store,
    input  wire         ax_render_start,
    output wire         tile_allow,
    input  wire         tile_wait,
    input  wire [ 19:0] tile_wait_desc,
    input  wire         own_valid,
    input  wire [ 19:0] own_desc,
    input  wire         commit_new,
    input  wire [ 19:0] commit_desc,
    output wire         last_save,
    input  wire         save_start,
    input  wire         save_active,
    input  wire [  8:0] save_ptr,
    input  wire         sv_valid,
    output wire         sv_ready,
    input  wire [127:0] sv_data,
    input  wire         fill_busy,
    output wire         rl_z_valid,
    output wire         rl_c_valid,
    output wire         rl_c_cur,
    output wire [  7:0] rl_c_word,
    output wire         rl_err,
    input  wire         tok_take,
    input  wire [ 19:0] od_tok_tile,
    output wire         tok_allow,
    input  wire         wb_busy,
    input  wire         wb_idle,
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
  localparam [31:0] DEPTH_OFFSET = 32'd4096;
  localparam integer OWN_DEPTH = 8;
  localparam integer OWN_AW = 3;
  localparam integer OUTST_W = 10;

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

  // save-area base of the owner, by shift and add over ty
  reg base_busy_q;
  reg [2:0] base_bit_q;
  reg [7:0] base_ty_q;
  reg [31:0] base_mult_q;
  reg [31:0] own_base_q;
  reg base_reload_q;
  reg base_first_q;
  reg preload_q;
  reg rl_pending_q;
  reg rl_active_q;
  reg color_loaded_q;

  wire peek_go = tile_wait && !own_valid && tile_wait_desc[TN_TD_RELOAD] && !preload_q &&
      !base_busy_q && !rl_pending_q && !rl_active_q && !commit_new;
  wire commit_base = commit_new && !preload_q;
  wire base_go = peek_go || commit_base;
  wire [19:0] base_desc = commit_base ? commit_desc : tile_wait_desc;
  wire base_done = base_busy_q && (base_bit_q == 3'd7);
  wire [8:0] tiles_x = {1'b0, cfg_tiles_x_m1} + 9'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_busy_q <= 1'b0;
      preload_q   <= 1'b0;
    end else begin
      if (base_go) begin
        base_busy_q <= 1'b1;
      end else if (base_done) begin
        base_busy_q <= 1'b0;
      end
      if (ax_render_start || commit_new) begin
        preload_q <= 1'b0;
      end else if (peek_go) begin
        preload_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (base_go) begin
      own_base_q    <= cfg_save_base + ({24'd0, base_desc[TN_TD_TX+:8]} << SAVE_TILE_SHIFT);
      base_mult_q   <= {23'd0, tiles_x} << SAVE_TILE_SHIFT;
      base_ty_q     <= base_desc[TN_TD_TY+:8];
      base_bit_q    <= 3'd0;
      base_reload_q <= base_desc[TN_TD_RELOAD];
      base_first_q  <= peek_go;
    end else if (base_busy_q) begin
      if (base_ty_q[base_bit_q]) begin
        own_base_q <= own_base_q + base_mult_q;
      end
      base_mult_q <= {base_mult_q[30:0], 1'b0};
      base_bit_q  <= base_bit_q + 3'd1;
    end
  end

  // reload job of two 256-beat phases, color first only for a preload
  reg rl_color_first_q;
  reg rl_phase_q;
  reg [8:0] rl_ar_word_q;
  reg [31:0] rl_addr_q;
  reg [9:0] rl_r_count_q;
  reg ar_valid_q;
  reg [31:0] ar_addr_q;
  reg [7:0] ar_len_q;

  wire rl_start = rl_pending_q && !base_busy_q;
  wire phase_depth = rl_phase_q ^ !rl_color_first_q;
  wire [8:0] rl_to_4k = 9'd256 - {1'b0, rl_addr_q[11:4]};
  wire [8:0] rl_left = 9'd256 - rl_ar_word_q;
  wire [8:0] rl_cap = (rl_to_4k < rl_left) ? rl_to_4k : rl_left;
  wire [4:0] rl_beats = (rl_cap > 9'd16) ? 5'd16 : rl_cap[4:0];
  wire phase_open = rl_active_q && !rl_ar_word_q[8];
  wire phase_next = rl_active_q && rl_ar_word_q[8] && !rl_phase_q;

  // Depth bursts stay behind the save pointer and color bursts wait until
  // writeback has read the spare buffer out, so no beat ever waits for room.
  wire depth_gate = fill_busy && (!save_active || (save_ptr >= rl_ar_word_q + {4'd0, rl_beats}));
  wire color_gate = rl_color_first_q || !wb_busy;
  wire ar_load = phase_open && !ar_valid_q && (phase_depth ? depth_gate : color_gate);
  wire ar_take = tl_ar_valid && ax_tl_ar_ready;

  wire r_take = ax_tl_r_valid && tl_r_ready;
  wire r_depth = rl_r_count_q[8] ^ !rl_color_first_q;
  wire r_final = r_take && (rl_r_count_q == 10'd511);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_pending_q   <= 1'b0;
      rl_active_q    <= 1'b0;
      ar_valid_q     <= 1'b0;
      rl_r_count_q   <= 10'd0;
      color_loaded_q <= 1'b0;
    end else begin
      if (base_done && base_reload_q) begin
        rl_pending_q <= 1'b1;
      end else if (rl_start) begin
        rl_pending_q <= 1'b0;
      end

      if (rl_start) begin
        rl_active_q <= 1'b1;
      end else if (r_final) begin
        rl_active_q <= 1'b0;
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (ar_take) begin
        ar_valid_q <= 1'b0;
      end

      if (rl_start) begin
        rl_r_count_q <= 10'd0;
      end else if (r_take) begin
        rl_r_count_q <= rl_r_count_q + 10'd1;
      end

      if (ax_render_start || commit_base) begin
        color_loaded_q <= 1'b0;
      end else if (r_take && !r_depth && (rl_r_count_q[7:0] == 8'd255)) begin
        color_loaded_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rl_start) begin
      rl_color_first_q <= base_first_q;
      rl_phase_q       <= 1'b0;
      rl_ar_word_q     <= 9'd0;
      rl_addr_q        <= base_first_q ? own_base_q : own_base_q + DEPTH_OFFSET;
    end else if (phase_next) begin
      rl_phase_q   <= 1'b1;
      rl_ar_word_q <= 9'd0;
      rl_addr_q    <= rl_color_first_q ? own_base_q + DEPTH_OFFSET : own_base_q;
    end else if (ar_load) begin
      rl_ar_word_q <= rl_ar_word_q + {4'd0, rl_beats};
      rl_addr_q    <= rl_addr_q + {23'd0, rl_beats, 4'd0};
    end
    if (ar_load) begin
      ar_addr_q <= rl_addr_q;
      ar_len_q  <= {3'd0, rl_beats - 5'd1};
    end
  end

  assign tl_ar_valid = ar_valid_q;
  assign tl_ar_addr  = ar_addr_q;
  assign tl_ar_len   = ar_len_q;
  assign tl_r_ready  = run_q;
  assign rl_z_valid  = r_take && r_depth;
  assign rl_c_valid  = r_take && !r_depth;
  assign rl_c_cur    = rl_color_first_q;
  assign rl_c_word   = rl_r_count_q[7:0];
  assign rl_err      = (ax_tl_r_resp != TN_RESP_OKAY);

  // depth save addresses
  reg         sa_active_q;
  reg  [31:0] sa_addr_q;
  reg  [ 8:0] sa_left_q;
  wire [ 8:0] sa_to_4k = 9'd256 - {1'b0, sa_addr_q[11:4]};
  wire [ 8:0] sa_cap = (sa_to_4k < sa_left_q) ? sa_to_4k : sa_left_q;
  wire [ 4:0] sa_beats = (sa_cap > 9'd16) ? 5'd16 : sa_cap[4:0];
  wire        sa_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_active_q <= 1'b0;
    end else if (save_start) begin
      sa_active_q <= 1'b1;
    end else if (sa_take && (sa_left_q == {4'd0, sa_beats})) begin
      sa_active_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (save_start) begin
      sa_addr_q <= own_base_q + DEPTH_OFFSET;
      sa_left_q <= 9'd256;
    end else if (sa_take) begin
      sa_addr_q <= sa_addr_q + {23'd0, sa_beats, 4'd0};
      sa_left_q <= sa_left_q - {4'd0, sa_beats};
    end
  end

  // Address arbitration, depth saves first. The choice is held while an
  // address waits so that its payload stays stable.
  reg  [       4:0] own_q                                           [0:OWN_DEPTH-1];
  reg  [OWN_AW-1:0] own_wr_q;
  reg  [OWN_AW-1:0] own_rd_q;
  reg  [  OWN_AW:0] own_count_q;
  reg               aw_lock_q;
  reg               aw_sel_q;
  wire              own_full = (own_count_q == OWN_DEPTH[OWN_AW:0]);
  wire              aw_sel = aw_lock_q ? aw_sel_q : sa_active_q;
  wire              aw_take = tl_aw_valid && ax_tl_aw_ready;

  assign tl_aw_valid = (aw_sel ? sa_active_q : wb_aw_valid) && !own_full;
  assign tl_aw_addr  = aw_sel ? sa_addr_q : wb_aw_addr;
  assign tl_aw_len   = aw_sel ? {3'd0, sa_beats - 5'd1} : wb_aw_len;
  assign wb_aw_ready = ax_tl_aw_ready && !aw_sel && !own_full;
  assign sa_take     = aw_take && aw_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lock_q <= 1'b0;
      aw_sel_q  <= 1'b0;
    end else begin
      aw_lock_q <= tl_aw_valid && !ax_tl_aw_ready;
      aw_sel_q  <= aw_sel;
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

  // a token waits until the spare buffer is ready for the following tile
  reg  last_pending_q;
  wire save_busy = save_active || sa_active_q;
  wire last_ok = !last_pending_q && !base_busy_q && !save_busy;
  wire next_ok = !(own_valid && own_desc[TN_TD_RELOAD]) || ((bal_q == 2'd2) && color_loaded_q);
  // In a reloading render the token of an empty first tile can reach us before
  // that tile's handover, so hold it until the handover has loaded the buffer.
  wire first_pending = od_tok_tile[TN_TD_RELOAD] && !own_valid;
  assign tok_allow = !first_pending && (od_tok_tile[TN_TD_LAST] ? last_ok : next_ok);
  assign last_save = tok_take && od_tok_tile[TN_TD_LAST] && own_valid &&
      (own_desc[TN_TD_SAVE] || cfg_depth_store);

  // a new tile's handover waits for idle engines and a free spare buffer
  wire engines_idle = !base_busy_q && !rl_pending_q && !rl_active_q;
  wire first_ok = tile_wait_desc[TN_TD_RELOAD] ? (preload_q && color_loaded_q) : engines_idle;
  wire next_tile_ok = (!tile_wait_desc[TN_TD_RELOAD] || (bal_q <= 2'd1)) && engines_idle &&
      !sa_active_q && !last_pending_q;
  assign tile_allow = own_valid ? next_tile_ok : first_ok;

  // write responses and render done
  reg [OUTST_W-1:0] outstanding_q;
  reg done_q;
  wire b_take = ax_tl_b_valid && tl_b_ready;
  wire drained = wb_idle && !save_busy && !own_any && (outstanding_q == {OUTST_W{1'b0}});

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
