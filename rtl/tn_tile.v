// Tile unit: depth buffer, color ping-pong, writeback, save and reload

module tn_tile (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cfg_msaa,
    input  wire [  1:0] cfg_color_fmt,
    input  wire         cfg_depth_fmt,
    input  wire [ 11:0] cfg_width_m1,
    input  wire [ 11:0] cfg_height_m1,
    input  wire [  7:0] cfg_tiles_x_m1,
    input  wire [ 31:0] cfg_fb_base,
    input  wire [ 31:0] cfg_fb_pitch,
    input  wire [ 31:0] cfg_save_base,
    input  wire [ 31:0] cfg_clear_color,
    input  wire [ 31:0] cfg_clear_depth,
    input  wire         cfg_depth_store,
    input  wire         ax_render_start,
    input  wire         rs_zt_valid,
    output wire         tl_zr_ready,
    input  wire         rs_zt_kind,
    input  wire [  7:0] rs_zt_word,
    input  wire [  3:0] rs_zt_mask,
    input  wire [ 95:0] rs_zt_depth,
    input  wire [ 85:0] rs_zt_zs,
    input  wire         rs_zt_facing,
    input  wire [ 35:0] rs_zt_tile,
    output wire         tl_zr_valid,
    output wire [  3:0] tl_zr_pass,
    input  wire         rs_zn_valid,
    output wire         tl_zn_ready,
    input  wire [  3:0] rs_zn_block,
    input  wire [ 15:0] rs_zn_tile,
    output wire         tl_own_valid,
    output wire [ 15:0] tl_own_tile,
    output wire [ 15:0] tl_own_ready,
    output wire         tl_hand_done,
    input  wire         od_sb_any,
    input  wire         od_zt_valid,
    output wire         tl_zo_ready,
    input  wire         od_zt_kind,
    input  wire [  7:0] od_zt_word,
    input  wire [  3:0] od_zt_mask,
    input  wire [ 95:0] od_zt_depth,
    input  wire [ 85:0] od_zt_zs,
    input  wire         od_zt_facing,
    input  wire [ 35:0] od_zt_tile,
    output wire         tl_zo_valid,
    output wire [  3:0] tl_zo_pass,
    input  wire         od_ct_rd_valid,
    input  wire [  7:0] od_ct_rd_word,
    output wire         tl_ct_rd_valid,
    output wire [127:0] tl_ct_rd_data,
    input  wire         od_ct_wr_valid,
    input  wire [  7:0] od_ct_wr_word,
    input  wire [127:0] od_ct_wr_data,
    input  wire [  3:0] od_ct_wr_lanes,
    input  wire         od_tok_valid,
    output wire         tl_tok_ready,
    input  wire [ 19:0] od_tok_tile,
    output wire         tl_ar_valid,
    input  wire         ax_tl_ar_ready,
    output wire [ 31:0] tl_ar_addr,
    output wire [  7:0] tl_ar_len,
    input  wire         ax_tl_r_valid,
    output wire         tl_r_ready,
    input  wire [127:0] ax_tl_r_data,
    input  wire [  1:0] ax_tl_r_resp,
    input  wire         ax_tl_r_last,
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
    /* verilator lint_off UNUSEDSIGNAL */
    // tn_axi flags write errors itself.
    input  wire [  1:0] ax_tl_b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         tl_render_done
);

  // Configuration is taken again at every render start, so the register
  // block's outputs fan out to these flops only. They hold data, not
  // control state, so they have no reset.
  reg        msaa_q;
  reg [ 1:0] color_fmt_q;
  reg        depth_fmt_q;
  reg [11:0] width_m1_q;
  reg [11:0] height_m1_q;
  reg [ 7:0] tiles_x_m1_q;
  reg [31:0] fb_base_q;
  reg [31:0] fb_pitch_q;
  reg [31:0] save_base_q;
  reg [31:0] clear_color_q;
  reg [31:0] clear_depth_q;
  reg        depth_store_q;

  // Between renders, and in reset, the copies follow the register block.
  reg        rendering_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rendering_q <= 1'b0;
    end else if (ax_render_start) begin
      rendering_q <= 1'b1;
    end else if (tl_render_done) begin
      rendering_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ax_render_start || !rendering_q) begin
      msaa_q        <= cfg_msaa;
      color_fmt_q   <= cfg_color_fmt;
      depth_fmt_q   <= cfg_depth_fmt;
      width_m1_q    <= cfg_width_m1;
      height_m1_q   <= cfg_height_m1;
      tiles_x_m1_q  <= cfg_tiles_x_m1;
      fb_base_q     <= cfg_fb_base;
      fb_pitch_q    <= cfg_fb_pitch;
      save_base_q   <= cfg_save_base;
      clear_color_q <= cfg_clear_color;
      clear_depth_q <= cfg_clear_depth;
      depth_store_q <= cfg_depth_store;
    end
  end

  // buffer handover between writeback and the color buffers
  wire         swap;
  wire         spare_clear;
  wire         wb_rd_en;
  wire [  6:0] wb_rd_pair;
  wire [255:0] wb_rd_data;
  wire         tok_allow;
  wire         wb_busy;
  wire         wb_idle;
  wire         wb_read_all;
  wire [  7:0] wb_read_words;

  // writeback bursts on their way to the arbiter
  wire         wb_aw_valid;
  wire         wb_aw_ready;
  wire [ 31:0] wb_aw_addr;
  wire [  7:0] wb_aw_len;
  wire         wb_w_valid;
  wire         wb_w_ready;
  wire [127:0] wb_w_data;
  wire [ 15:0] wb_w_strb;
  wire         wb_w_last;

  // depth handover, save and reload
  wire         tile_allow;
  wire         tile_wait;
  wire [ 35:0] tile_wait_desc;
  wire         own_valid;
  wire [ 35:0] own_desc;
  wire         commit_new;
  wire [ 35:0] commit_desc;
  wire         last_save;
  wire         save_held;
  wire         save_busy;
  wire         fill_busy;
  wire         sa_valid;
  wire         sa_ready;
  wire [  3:0] sa_block;
  wire         fz_valid;
  wire         fz_ready;
  wire [  3:0] fz_block;
  wire         sv_valid;
  wire         sv_ready;
  wire [127:0] sv_data;
  wire         rl_z_valid;
  wire [  7:0] rl_z_word;
  wire [  7:0] refill_word;
  wire         refill_wait;
  wire         rl_c_valid;
  wire         rl_c_cur;
  wire [  7:0] rl_c_word;
  wire         rl_err;

  tn_tile_depth u_depth (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_msaa       (msaa_q),
      .cfg_depth_fmt  (depth_fmt_q),
      .cfg_clear_depth(clear_depth_q),
      .cfg_depth_store(depth_store_q),
      .ax_render_start(ax_render_start),
      .tile_allow     (tile_allow),
      .tile_wait      (tile_wait),
      .tile_wait_desc (tile_wait_desc),
      .own_valid      (own_valid),
      .own_desc       (own_desc),
      .commit_new     (commit_new),
      .commit_desc    (commit_desc),
      .tl_own_valid   (tl_own_valid),
      .tl_own_tile    (tl_own_tile),
      .tl_own_ready   (tl_own_ready),
      .tl_hand_done   (tl_hand_done),
      .rs_zn_valid    (rs_zn_valid),
      .tl_zn_ready    (tl_zn_ready),
      .rs_zn_block    (rs_zn_block),
      .rs_zn_tile     (rs_zn_tile),
      .od_sb_any      (od_sb_any),
      .last_save      (last_save),
      .save_held      (save_held),
      .save_busy      (save_busy),
      .fill_busy      (fill_busy),
      .sa_valid       (sa_valid),
      .sa_ready       (sa_ready),
      .sa_block       (sa_block),
      .fz_valid       (fz_valid),
      .fz_ready       (fz_ready),
      .fz_block       (fz_block),
      .sv_valid       (sv_valid),
      .sv_ready       (sv_ready),
      .sv_data        (sv_data),
      .rl_z_valid     (rl_z_valid),
      .rl_z_word      (rl_z_word),
      .refill_word    (refill_word),
      .refill_wait    (refill_wait),
      .rl_z_data      (ax_tl_r_data),
      .rl_z_err       (rl_err),
      .rs_zt_valid    (rs_zt_valid),
      .tl_zr_ready    (tl_zr_ready),
      .rs_zt_kind     (rs_zt_kind),
      .rs_zt_word     (rs_zt_word),
      .rs_zt_mask     (rs_zt_mask),
      .rs_zt_depth    (rs_zt_depth),
      .rs_zt_zs       (rs_zt_zs),
      .rs_zt_facing   (rs_zt_facing),
      .rs_zt_tile     (rs_zt_tile),
      .tl_zr_valid    (tl_zr_valid),
      .tl_zr_pass     (tl_zr_pass),
      .od_zt_valid    (od_zt_valid),
      .tl_zo_ready    (tl_zo_ready),
      .od_zt_kind     (od_zt_kind),
      .od_zt_word     (od_zt_word),
      .od_zt_mask     (od_zt_mask),
      .od_zt_depth    (od_zt_depth),
      .od_zt_zs       (od_zt_zs),
      .od_zt_facing   (od_zt_facing),
      .od_zt_tile     (od_zt_tile),
      .tl_zo_valid    (tl_zo_valid),
      .tl_zo_pass     (tl_zo_pass)
  );

  tn_tile_color u_color (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_clear_color(clear_color_q),
      .ax_render_start(ax_render_start),
      .swap           (swap),
      .spare_clear    (spare_clear),
      .od_ct_rd_valid (od_ct_rd_valid),
      .od_ct_rd_word  (od_ct_rd_word),
      .tl_ct_rd_valid (tl_ct_rd_valid),
      .tl_ct_rd_data  (tl_ct_rd_data),
      .od_ct_wr_valid (od_ct_wr_valid),
      .od_ct_wr_word  (od_ct_wr_word),
      .od_ct_wr_data  (od_ct_wr_data),
      .od_ct_wr_lanes (od_ct_wr_lanes),
      .rl_c_valid     (rl_c_valid),
      .rl_c_cur       (rl_c_cur),
      .rl_c_word      (rl_c_word),
      .rl_c_data      (ax_tl_r_data),
      .rl_c_err       (rl_err),
      .wb_rd_en       (wb_rd_en),
      .wb_rd_pair     (wb_rd_pair),
      .wb_rd_data     (wb_rd_data)
  );

  tn_tile_wb u_wb (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_msaa      (msaa_q),
      .cfg_color_fmt (color_fmt_q),
      .cfg_width_m1  (width_m1_q),
      .cfg_height_m1 (height_m1_q),
      .cfg_tiles_x_m1(tiles_x_m1_q),
      .cfg_fb_base   (fb_base_q),
      .cfg_fb_pitch  (fb_pitch_q),
      .cfg_save_base (save_base_q),
      .od_tok_valid  (od_tok_valid),
      .tl_tok_ready  (tl_tok_ready),
      .tok_allow     (tok_allow),
      .od_tok_tile   (od_tok_tile),
      .swap          (swap),
      .spare_clear   (spare_clear),
      .wb_rd_en      (wb_rd_en),
      .wb_rd_pair    (wb_rd_pair),
      .wb_rd_data    (wb_rd_data),
      .wb_busy       (wb_busy),
      .wb_idle       (wb_idle),
      .wb_read_all   (wb_read_all),
      .wb_read_words (wb_read_words),
      .wb_aw_valid   (wb_aw_valid),
      .wb_aw_ready   (wb_aw_ready),
      .wb_aw_addr    (wb_aw_addr),
      .wb_aw_len     (wb_aw_len),
      .wb_w_valid    (wb_w_valid),
      .wb_w_ready    (wb_w_ready),
      .wb_w_data     (wb_w_data),
      .wb_w_strb     (wb_w_strb),
      .wb_w_last     (wb_w_last)
  );

  tn_tile_move u_move (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_msaa       (msaa_q),
      .cfg_tiles_x_m1 (tiles_x_m1_q),
      .cfg_save_base  (save_base_q),
      .cfg_depth_store(depth_store_q),
      .ax_render_start(ax_render_start),
      .tile_allow     (tile_allow),
      .tile_wait      (tile_wait),
      .tile_wait_desc (tile_wait_desc),
      .own_valid      (own_valid),
      .own_desc       (own_desc),
      .commit_new     (commit_new),
      .commit_desc    (commit_desc),
      .last_save      (last_save),
      .save_held      (save_held),
      .save_busy      (save_busy),
      .fill_busy      (fill_busy),
      .sa_valid       (sa_valid),
      .sa_ready       (sa_ready),
      .sa_block       (sa_block),
      .fz_valid       (fz_valid),
      .fz_ready       (fz_ready),
      .fz_block       (fz_block),
      .sv_valid       (sv_valid),
      .sv_ready       (sv_ready),
      .sv_data        (sv_data),
      .rl_z_valid     (rl_z_valid),
      .rl_z_word      (rl_z_word),
      .refill_word    (refill_word),
      .refill_wait    (refill_wait),
      .rl_c_valid     (rl_c_valid),
      .rl_c_cur       (rl_c_cur),
      .rl_c_word      (rl_c_word),
      .rl_err         (rl_err),
      .tok_take       (swap),
      .od_tok_tile    (od_tok_tile),
      .tok_allow      (tok_allow),
      .wb_busy        (wb_busy),
      .wb_idle        (wb_idle),
      .wb_read_all    (wb_read_all),
      .wb_read_words  (wb_read_words),
      .wb_aw_valid    (wb_aw_valid),
      .wb_aw_ready    (wb_aw_ready),
      .wb_aw_addr     (wb_aw_addr),
      .wb_aw_len      (wb_aw_len),
      .wb_w_valid     (wb_w_valid),
      .wb_w_ready     (wb_w_ready),
      .wb_w_data      (wb_w_data),
      .wb_w_strb      (wb_w_strb),
      .wb_w_last      (wb_w_last),
      .tl_ar_valid    (tl_ar_valid),
      .ax_tl_ar_ready (ax_tl_ar_ready),
      .tl_ar_addr     (tl_ar_addr),
      .tl_ar_len      (tl_ar_len),
      .ax_tl_r_valid  (ax_tl_r_valid),
      .tl_r_ready     (tl_r_ready),
      .ax_tl_r_resp   (ax_tl_r_resp),
      .ax_tl_r_last   (ax_tl_r_last),
      .tl_aw_valid    (tl_aw_valid),
      .ax_tl_aw_ready (ax_tl_aw_ready),
      .tl_aw_addr     (tl_aw_addr),
      .tl_aw_len      (tl_aw_len),
      .tl_w_valid     (tl_w_valid),
      .ax_tl_w_ready  (ax_tl_w_ready),
      .tl_w_data      (tl_w_data),
      .tl_w_strb      (tl_w_strb),
      .tl_w_last      (tl_w_last),
      .ax_tl_b_valid  (ax_tl_b_valid),
      .tl_b_ready     (tl_b_ready),
      .tl_render_done (tl_render_done)
  );

endmodule
