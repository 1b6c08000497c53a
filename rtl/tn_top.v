// Tineo-TBR top level: instances and wires only

module tn_top (
    input wire clk,
    input wire rst_n,

    // geometry packets
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,

    // APB registers
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [ 7:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // shader cluster requests
    output wire        sh_req_valid,
    input  wire        sh_req_ready,
    output wire [ 5:0] sh_req_tag,
    output wire [11:0] sh_req_x,
    output wire [11:0] sh_req_y,
    output wire [15:0] sh_req_mask,
    output wire [31:0] sh_req_handle,
    output wire        sh_req_facing,
    output wire        sh_req_late,

    // shader cluster returns
    input  wire         sh_ret_valid,
    output wire         sh_ret_ready,
    input  wire [  5:0] sh_ret_tag,
    input  wire [159:0] sh_ret_color,
    input  wire [  3:0] sh_ret_discard,
    input  wire         sh_ret_late,

    // AXI4 master
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // interrupts
    output wire irq_frame_done,
    output wire irq_overflow
);


  // reset
  wire         rst_sync_n;

  // configuration and sequencing
  wire [ 11:0] cfg_width_m1;
  wire [ 11:0] cfg_height_m1;
  wire [  7:0] cfg_tiles_x_m1;
  wire [  7:0] cfg_tiles_y_m1;
  wire [ 16:0] cfg_tile_count;
  wire         cfg_msaa;
  wire [  1:0] cfg_color_fmt;
  wire         cfg_depth_fmt;
  wire [ 31:0] cfg_pb_base;
  wire [ 31:0] cfg_pb_size;
  wire [ 31:0] cfg_fb_base;
  wire [ 31:0] cfg_fb_pitch;
  wire [ 31:0] cfg_save_base;
  wire [ 31:0] cfg_clear_color;
  wire [ 31:0] cfg_clear_depth;
  wire         cfg_depth_store;
  wire         ax_bin_start;
  wire         ax_bin_resume;
  wire         ax_render_start;
  wire [  1:0] ax_render_mode;

  // setup to bin
  wire         su_bin_valid;
  wire         bn_su_ready;
  wire [  1:0] su_bin_kind;
  wire [511:0] su_bin_record;
  wire [  1:0] su_bin_slot;

  // setup and list: early probe and draw-state slots
  wire         su_probe_valid;
  wire         ls_probe_ready;
  wire [ 15:0] su_probe_tile;
  wire         su_slot_load;
  wire [  1:0] su_slot_load_idx;
  wire [  1:0] ls_slot_sel;
  wire [255:0] su_slot_state;
  wire         ls_slot_release;
  wire [  1:0] ls_slot_release_idx;

  // bin to list
  wire         bn_lst_valid;
  wire         ls_bn_ready;
  wire [  1:0] bn_lst_kind;
  wire [511:0] bn_lst_record;
  wire [  1:0] bn_lst_slot;
  wire [ 15:0] bn_lst_tile;
  wire [ 16:0] bn_lst_ntiles;

  // list status
  wire         ls_bin_done;
  wire         ls_overflow;
  wire         ls_bn_keep;
  wire [ 23:0] ls_rec_count;
  wire [ 23:0] ls_top_granule;

  // walk to rast
  wire         wk_rs_valid;
  wire         rs_wk_ready;
  wire [  1:0] wk_rs_kind;
  wire [511:0] wk_rs_data;

  // rast to order
  wire         rs_od_valid;
  wire         od_rs_ready;
  wire [  1:0] rs_od_kind;
  wire [ 11:0] rs_od_x;
  wire [ 11:0] rs_od_y;
  wire [ 15:0] rs_od_mask;
  wire [ 31:0] rs_od_handle;
  wire         rs_od_facing;
  wire         rs_od_late;
  wire [  1:0] rs_od_state_idx;
  wire [  2:0] rs_od_grad_idx;
  wire [ 42:0] rs_od_zq;
  wire [255:0] rs_od_state;
  wire [ 42:0] rs_od_gx;
  wire [ 42:0] rs_od_gy;
  wire [ 19:0] rs_od_tile;
  wire [  3:0] od_state_free;
  wire [  7:0] od_grad_free;

  // late-quad scoreboard
  wire         rs_sb_inc;
  wire [  7:0] rs_sb_inc_pos;
  wire [  7:0] rs_sb_query_pos;
  wire         od_sb_busy;
  wire         od_sb_any;

  // depth port, rasterizer side
  wire         rs_zt_valid;
  wire         tl_zr_ready;
  wire         rs_zt_kind;
  wire [  7:0] rs_zt_word;
  wire [  3:0] rs_zt_mask;
  wire [ 95:0] rs_zt_depth;
  wire [ 85:0] rs_zt_zs;
  wire         rs_zt_facing;
  wire [ 35:0] rs_zt_tile;
  wire         tl_zr_valid;
  wire [  3:0] tl_zr_pass;

  // depth owner, its ready blocks and the blocks tn_rast needs first
  wire         rs_zn_valid;
  wire         tl_zn_ready;
  wire [  3:0] rs_zn_block;
  wire [ 15:0] rs_zn_tile;
  wire         tl_own_valid;
  wire [ 15:0] tl_own_tile;
  wire [ 15:0] tl_own_ready;
  wire         tl_hand_done;

  // depth port, release side
  wire         od_zt_valid;
  wire         tl_zo_ready;
  wire         od_zt_kind;
  wire [  7:0] od_zt_word;
  wire [  3:0] od_zt_mask;
  wire [ 95:0] od_zt_depth;
  wire [ 85:0] od_zt_zs;
  wire         od_zt_facing;
  wire [ 35:0] od_zt_tile;
  wire         tl_zo_valid;
  wire [  3:0] tl_zo_pass;

  // color port and tile token
  wire         od_ct_rd_valid;
  wire [  7:0] od_ct_rd_word;
  wire         tl_ct_rd_valid;
  wire [127:0] tl_ct_rd_data;
  wire         od_ct_wr_valid;
  wire [  7:0] od_ct_wr_word;
  wire [127:0] od_ct_wr_data;
  wire [  3:0] od_ct_wr_lanes;
  wire         od_tok_valid;
  wire         tl_tok_ready;
  wire [ 19:0] od_tok_tile;
  wire         tl_render_done;

  // list memory client
  wire         ls_ar_valid;
  wire         ax_ls_ar_ready;
  wire [ 31:0] ls_ar_addr;
  wire [  7:0] ls_ar_len;
  wire         ax_ls_r_valid;
  wire         ls_r_ready;
  wire [127:0] ax_ls_r_data;
  wire [  1:0] ax_ls_r_resp;
  wire         ax_ls_r_last;
  wire         ls_aw_valid;
  wire         ax_ls_aw_ready;
  wire [ 31:0] ls_aw_addr;
  wire [  7:0] ls_aw_len;
  wire         ls_w_valid;
  wire         ax_ls_w_ready;
  wire [127:0] ls_w_data;
  wire [ 15:0] ls_w_strb;
  wire         ls_w_last;
  wire         ax_ls_b_valid;
  wire         ls_b_ready;
  wire [  1:0] ax_ls_b_resp;

  // walker memory clients
  wire         wk_lst_ar_valid;
  wire         ax_wkl_ar_ready;
  wire [ 31:0] wk_lst_ar_addr;
  wire [  7:0] wk_lst_ar_len;
  wire         ax_wkl_r_valid;
  wire         wk_lst_r_ready;
  wire [127:0] ax_wkl_r_data;
  wire [  1:0] ax_wkl_r_resp;
  wire         ax_wkl_r_last;
  wire         wk_rec_ar_valid;
  wire         ax_wkr_ar_ready;
  wire [ 31:0] wk_rec_ar_addr;
  wire [  7:0] wk_rec_ar_len;
  wire         ax_wkr_r_valid;
  wire         wk_rec_r_ready;
  wire [127:0] ax_wkr_r_data;
  wire [  1:0] ax_wkr_r_resp;
  wire         ax_wkr_r_last;

  // tile memory client
  wire         tl_ar_valid;
  wire         ax_tl_ar_ready;
  wire [ 31:0] tl_ar_addr;
  wire [  7:0] tl_ar_len;
  wire         ax_tl_r_valid;
  wire         tl_r_ready;
  wire [127:0] ax_tl_r_data;
  wire [  1:0] ax_tl_r_resp;
  wire         ax_tl_r_last;
  wire         tl_aw_valid;
  wire         ax_tl_aw_ready;
  wire [ 31:0] tl_aw_addr;
  wire [  7:0] tl_aw_len;
  wire         tl_w_valid;
  wire         ax_tl_w_ready;
  wire [127:0] tl_w_data;
  wire [ 15:0] tl_w_strb;
  wire         tl_w_last;
  wire         ax_tl_b_valid;
  wire         tl_b_ready;
  wire [  1:0] ax_tl_b_resp;

  // counters and errors
  wire         su_cnt_tri_in;
  wire         su_cnt_culled;
  wire         su_err_packet;
  wire         su_err_coord;
  wire         ls_cnt_binned;
  wire         wk_err_pointer;
  wire         wk_err_chain;
  wire         wk_err_entry;
  wire         od_cnt_issued;
  wire         od_cnt_released;
  wire         od_cnt_stray;
  wire         od_err_late;

  tn_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  tn_setup u_setup (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_width_m1       (cfg_width_m1),
      .cfg_height_m1      (cfg_height_m1),
      .cfg_tiles_x_m1     (cfg_tiles_x_m1),
      .cfg_msaa           (cfg_msaa),
      .ax_bin_start       (ax_bin_start),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .su_bin_valid       (su_bin_valid),
      .bn_su_ready        (bn_su_ready),
      .su_bin_kind        (su_bin_kind),
      .su_bin_record      (su_bin_record),
      .su_bin_slot        (su_bin_slot),
      .su_probe_valid     (su_probe_valid),
      .ls_probe_ready     (ls_probe_ready),
      .su_probe_tile      (su_probe_tile),
      .su_slot_load       (su_slot_load),
      .su_slot_load_idx   (su_slot_load_idx),
      .ls_slot_sel        (ls_slot_sel),
      .su_slot_state      (su_slot_state),
      .ls_slot_release    (ls_slot_release),
      .ls_slot_release_idx(ls_slot_release_idx),
      .su_cnt_tri_in      (su_cnt_tri_in),
      .su_cnt_culled      (su_cnt_culled),
      .su_err_packet      (su_err_packet),
      .su_err_coord       (su_err_coord)
  );

  tn_bin u_bin (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg_msaa      (cfg_msaa),
      .cfg_tiles_x_m1(cfg_tiles_x_m1),
      .su_bin_valid  (su_bin_valid),
      .bn_su_ready   (bn_su_ready),
      .su_bin_kind   (su_bin_kind),
      .su_bin_record (su_bin_record),
      .su_bin_slot   (su_bin_slot),
      .bn_lst_valid  (bn_lst_valid),
      .ls_bn_ready   (ls_bn_ready),
      .ls_bn_keep    (ls_bn_keep),
      .bn_lst_kind   (bn_lst_kind),
      .bn_lst_record (bn_lst_record),
      .bn_lst_slot   (bn_lst_slot),
      .bn_lst_tile   (bn_lst_tile),
      .bn_lst_ntiles (bn_lst_ntiles)
  );

  tn_list u_list (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_pb_base        (cfg_pb_base),
      .cfg_pb_size        (cfg_pb_size),
      .cfg_tile_count     (cfg_tile_count),
      .ax_bin_start       (ax_bin_start),
      .ax_bin_resume      (ax_bin_resume),
      .bn_lst_valid       (bn_lst_valid),
      .ls_bn_ready        (ls_bn_ready),
      .bn_lst_kind        (bn_lst_kind),
      .bn_lst_record      (bn_lst_record),
      .bn_lst_slot        (bn_lst_slot),
      .bn_lst_tile        (bn_lst_tile),
      .bn_lst_ntiles      (bn_lst_ntiles),
      .ls_bn_keep         (ls_bn_keep),
      .su_probe_valid     (su_probe_valid),
      .ls_probe_ready     (ls_probe_ready),
      .su_probe_tile      (su_probe_tile),
      .su_slot_load       (su_slot_load),
      .su_slot_load_idx   (su_slot_load_idx),
      .ls_slot_sel        (ls_slot_sel),
      .su_slot_state      (su_slot_state),
      .ls_slot_release    (ls_slot_release),
      .ls_slot_release_idx(ls_slot_release_idx),
      .ls_ar_valid        (ls_ar_valid),
      .ax_ls_ar_ready     (ax_ls_ar_ready),
      .ls_ar_addr         (ls_ar_addr),
      .ls_ar_len          (ls_ar_len),
      .ax_ls_r_valid      (ax_ls_r_valid),
      .ls_r_ready         (ls_r_ready),
      .ax_ls_r_data       (ax_ls_r_data),
      .ax_ls_r_resp       (ax_ls_r_resp),
      .ax_ls_r_last       (ax_ls_r_last),
      .ls_aw_valid        (ls_aw_valid),
      .ax_ls_aw_ready     (ax_ls_aw_ready),
      .ls_aw_addr         (ls_aw_addr),
      .ls_aw_len          (ls_aw_len),
      .ls_w_valid         (ls_w_valid),
      .ax_ls_w_ready      (ax_ls_w_ready),
      .ls_w_data          (ls_w_data),
      .ls_w_strb          (ls_w_strb),
      .ls_w_last          (ls_w_last),
      .ax_ls_b_valid      (ax_ls_b_valid),
      .ls_b_ready         (ls_b_ready),
      .ax_ls_b_resp       (ax_ls_b_resp),
      .ls_bin_done        (ls_bin_done),
      .ls_overflow        (ls_overflow),
      .ls_rec_count       (ls_rec_count),
      .ls_top_granule     (ls_top_granule),
      .ls_cnt_binned      (ls_cnt_binned)
  );

  tn_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_pb_base    (cfg_pb_base),
      .cfg_pb_size    (cfg_pb_size),
      .cfg_tiles_x_m1 (cfg_tiles_x_m1),
      .cfg_tiles_y_m1 (cfg_tiles_y_m1),
      .ax_render_start(ax_render_start),
      .ax_render_mode (ax_render_mode),
      .ls_rec_count   (ls_rec_count),
      .ls_top_granule (ls_top_granule),
      .wk_lst_ar_valid(wk_lst_ar_valid),
      .ax_wkl_ar_ready(ax_wkl_ar_ready),
      .wk_lst_ar_addr (wk_lst_ar_addr),
      .wk_lst_ar_len  (wk_lst_ar_len),
      .ax_wkl_r_valid (ax_wkl_r_valid),
      .wk_lst_r_ready (wk_lst_r_ready),
      .ax_wkl_r_data  (ax_wkl_r_data),
      .ax_wkl_r_resp  (ax_wkl_r_resp),
      .ax_wkl_r_last  (ax_wkl_r_last),
      .wk_rec_ar_valid(wk_rec_ar_valid),
      .ax_wkr_ar_ready(ax_wkr_ar_ready),
      .wk_rec_ar_addr (wk_rec_ar_addr),
      .wk_rec_ar_len  (wk_rec_ar_len),
      .ax_wkr_r_valid (ax_wkr_r_valid),
      .wk_rec_r_ready (wk_rec_r_ready),
      .ax_wkr_r_data  (ax_wkr_r_data),
      .ax_wkr_r_resp  (ax_wkr_r_resp),
      .ax_wkr_r_last  (ax_wkr_r_last),
      .wk_rs_valid    (wk_rs_valid),
      .rs_wk_ready    (rs_wk_ready),
      .wk_rs_kind     (wk_rs_kind),
      .wk_rs_data     (wk_rs_data),
      .wk_err_pointer (wk_err_pointer),
      .wk_err_chain   (wk_err_chain),
      .wk_err_entry   (wk_err_entry)
  );

  tn_rast u_rast (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_msaa       (cfg_msaa),
      .cfg_depth_fmt  (cfg_depth_fmt),
      .wk_rs_valid    (wk_rs_valid),
      .rs_wk_ready    (rs_wk_ready),
      .wk_rs_kind     (wk_rs_kind),
      .wk_rs_data     (wk_rs_data),
      .rs_od_valid    (rs_od_valid),
      .od_rs_ready    (od_rs_ready),
      .rs_od_kind     (rs_od_kind),
      .rs_od_x        (rs_od_x),
      .rs_od_y        (rs_od_y),
      .rs_od_mask     (rs_od_mask),
      .rs_od_handle   (rs_od_handle),
      .rs_od_facing   (rs_od_facing),
      .rs_od_late     (rs_od_late),
      .rs_od_state_idx(rs_od_state_idx),
      .rs_od_grad_idx (rs_od_grad_idx),
      .rs_od_zq       (rs_od_zq),
      .rs_od_state    (rs_od_state),
      .rs_od_gx       (rs_od_gx),
      .rs_od_gy       (rs_od_gy),
      .rs_od_tile     (rs_od_tile),
      .od_state_free  (od_state_free),
      .od_grad_free   (od_grad_free),
      .rs_sb_inc      (rs_sb_inc),
      .rs_sb_inc_pos  (rs_sb_inc_pos),
      .rs_sb_query_pos(rs_sb_query_pos),
      .od_sb_busy     (od_sb_busy),
      .od_sb_any      (od_sb_any),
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
      .rs_zn_valid    (rs_zn_valid),
      .tl_zn_ready    (tl_zn_ready),
      .rs_zn_block    (rs_zn_block),
      .rs_zn_tile     (rs_zn_tile),
      .tl_own_valid   (tl_own_valid),
      .tl_own_tile    (tl_own_tile),
      .tl_own_ready   (tl_own_ready)
  );

  tn_order u_order (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_msaa       (cfg_msaa),
      .cfg_color_fmt  (cfg_color_fmt),
      .cfg_depth_fmt  (cfg_depth_fmt),
      .rs_od_valid    (rs_od_valid),
      .od_rs_ready    (od_rs_ready),
      .rs_od_kind     (rs_od_kind),
      .rs_od_x        (rs_od_x),
      .rs_od_y        (rs_od_y),
      .rs_od_mask     (rs_od_mask),
      .rs_od_handle   (rs_od_handle),
      .rs_od_facing   (rs_od_facing),
      .rs_od_late     (rs_od_late),
      .rs_od_state_idx(rs_od_state_idx),
      .rs_od_grad_idx (rs_od_grad_idx),
      .rs_od_zq       (rs_od_zq),
      .rs_od_state    (rs_od_state),
      .rs_od_gx       (rs_od_gx),
      .rs_od_gy       (rs_od_gy),
      .rs_od_tile     (rs_od_tile),
      .od_state_free  (od_state_free),
      .od_grad_free   (od_grad_free),
      .rs_sb_inc      (rs_sb_inc),
      .rs_sb_inc_pos  (rs_sb_inc_pos),
      .rs_sb_query_pos(rs_sb_query_pos),
      .od_sb_busy     (od_sb_busy),
      .od_sb_any      (od_sb_any),
      .tl_hand_done   (tl_hand_done),
      .sh_req_valid   (sh_req_valid),
      .sh_req_ready   (sh_req_ready),
      .sh_req_tag     (sh_req_tag),
      .sh_req_x       (sh_req_x),
      .sh_req_y       (sh_req_y),
      .sh_req_mask    (sh_req_mask),
      .sh_req_handle  (sh_req_handle),
      .sh_req_facing  (sh_req_facing),
      .sh_req_late    (sh_req_late),
      .sh_ret_valid   (sh_ret_valid),
      .sh_ret_ready   (sh_ret_ready),
      .sh_ret_tag     (sh_ret_tag),
      .sh_ret_color   (sh_ret_color),
      .sh_ret_discard (sh_ret_discard),
      .sh_ret_late    (sh_ret_late),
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
      .tl_zo_pass     (tl_zo_pass),
      .od_ct_rd_valid (od_ct_rd_valid),
      .od_ct_rd_word  (od_ct_rd_word),
      .tl_ct_rd_valid (tl_ct_rd_valid),
      .tl_ct_rd_data  (tl_ct_rd_data),
      .od_ct_wr_valid (od_ct_wr_valid),
      .od_ct_wr_word  (od_ct_wr_word),
      .od_ct_wr_data  (od_ct_wr_data),
      .od_ct_wr_lanes (od_ct_wr_lanes),
      .od_tok_valid   (od_tok_valid),
      .tl_tok_ready   (tl_tok_ready),
      .od_tok_tile    (od_tok_tile),
      .od_cnt_issued  (od_cnt_issued),
      .od_cnt_released(od_cnt_released),
      .od_cnt_stray   (od_cnt_stray),
      .od_err_late    (od_err_late)
  );

  tn_tile u_tile (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_msaa       (cfg_msaa),
      .cfg_color_fmt  (cfg_color_fmt),
      .cfg_depth_fmt  (cfg_depth_fmt),
      .cfg_width_m1   (cfg_width_m1),
      .cfg_height_m1  (cfg_height_m1),
      .cfg_tiles_x_m1 (cfg_tiles_x_m1),
      .cfg_fb_base    (cfg_fb_base),
      .cfg_fb_pitch   (cfg_fb_pitch),
      .cfg_save_base  (cfg_save_base),
      .cfg_clear_color(cfg_clear_color),
      .cfg_clear_depth(cfg_clear_depth),
      .cfg_depth_store(cfg_depth_store),
      .ax_render_start(ax_render_start),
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
      .rs_zn_valid    (rs_zn_valid),
      .tl_zn_ready    (tl_zn_ready),
      .rs_zn_block    (rs_zn_block),
      .rs_zn_tile     (rs_zn_tile),
      .tl_own_valid   (tl_own_valid),
      .tl_own_tile    (tl_own_tile),
      .tl_own_ready   (tl_own_ready),
      .tl_hand_done   (tl_hand_done),
      .od_sb_any      (od_sb_any),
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
      .tl_zo_pass     (tl_zo_pass),
      .od_ct_rd_valid (od_ct_rd_valid),
      .od_ct_rd_word  (od_ct_rd_word),
      .tl_ct_rd_valid (tl_ct_rd_valid),
      .tl_ct_rd_data  (tl_ct_rd_data),
      .od_ct_wr_valid (od_ct_wr_valid),
      .od_ct_wr_word  (od_ct_wr_word),
      .od_ct_wr_data  (od_ct_wr_data),
      .od_ct_wr_lanes (od_ct_wr_lanes),
      .od_tok_valid   (od_tok_valid),
      .tl_tok_ready   (tl_tok_ready),
      .od_tok_tile    (od_tok_tile),
      .tl_ar_valid    (tl_ar_valid),
      .ax_tl_ar_ready (ax_tl_ar_ready),
      .tl_ar_addr     (tl_ar_addr),
      .tl_ar_len      (tl_ar_len),
      .ax_tl_r_valid  (ax_tl_r_valid),
      .tl_r_ready     (tl_r_ready),
      .ax_tl_r_data   (ax_tl_r_data),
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
      .ax_tl_b_resp   (ax_tl_b_resp),
      .tl_render_done (tl_render_done)
  );

  tn_axi u_axi (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .cfg_width_m1   (cfg_width_m1),
      .cfg_height_m1  (cfg_height_m1),
      .cfg_tiles_x_m1 (cfg_tiles_x_m1),
      .cfg_tiles_y_m1 (cfg_tiles_y_m1),
      .cfg_tile_count (cfg_tile_count),
      .cfg_msaa       (cfg_msaa),
      .cfg_color_fmt  (cfg_color_fmt),
      .cfg_depth_fmt  (cfg_depth_fmt),
      .cfg_pb_base    (cfg_pb_base),
      .cfg_pb_size    (cfg_pb_size),
      .cfg_fb_base    (cfg_fb_base),
      .cfg_fb_pitch   (cfg_fb_pitch),
      .cfg_save_base  (cfg_save_base),
      .cfg_clear_color(cfg_clear_color),
      .cfg_clear_depth(cfg_clear_depth),
      .cfg_depth_store(cfg_depth_store),
      .ax_bin_start   (ax_bin_start),
      .ax_bin_resume  (ax_bin_resume),
      .ax_render_start(ax_render_start),
      .ax_render_mode (ax_render_mode),
      .ls_bin_done    (ls_bin_done),
      .ls_overflow    (ls_overflow),
      .tl_render_done (tl_render_done),
      .su_cnt_tri_in  (su_cnt_tri_in),
      .su_cnt_culled  (su_cnt_culled),
      .su_err_packet  (su_err_packet),
      .su_err_coord   (su_err_coord),
      .ls_cnt_binned  (ls_cnt_binned),
      .wk_err_pointer (wk_err_pointer),
      .wk_err_chain   (wk_err_chain),
      .wk_err_entry   (wk_err_entry),
      .od_cnt_issued  (od_cnt_issued),
      .od_cnt_released(od_cnt_released),
      .od_cnt_stray   (od_cnt_stray),
      .od_err_late    (od_err_late),
      .ls_ar_valid    (ls_ar_valid),
      .ax_ls_ar_ready (ax_ls_ar_ready),
      .ls_ar_addr     (ls_ar_addr),
      .ls_ar_len      (ls_ar_len),
      .ax_ls_r_valid  (ax_ls_r_valid),
      .ls_r_ready     (ls_r_ready),
      .ax_ls_r_data   (ax_ls_r_data),
      .ax_ls_r_resp   (ax_ls_r_resp),
      .ax_ls_r_last   (ax_ls_r_last),
      .ls_aw_valid    (ls_aw_valid),
      .ax_ls_aw_ready (ax_ls_aw_ready),
      .ls_aw_addr     (ls_aw_addr),
      .ls_aw_len      (ls_aw_len),
      .ls_w_valid     (ls_w_valid),
      .ax_ls_w_ready  (ax_ls_w_ready),
      .ls_w_data      (ls_w_data),
      .ls_w_strb      (ls_w_strb),
      .ls_w_last      (ls_w_last),
      .ax_ls_b_valid  (ax_ls_b_valid),
      .ls_b_ready     (ls_b_ready),
      .ax_ls_b_resp   (ax_ls_b_resp),
      .wk_lst_ar_valid(wk_lst_ar_valid),
      .ax_wkl_ar_ready(ax_wkl_ar_ready),
      .wk_lst_ar_addr (wk_lst_ar_addr),
      .wk_lst_ar_len  (wk_lst_ar_len),
      .ax_wkl_r_valid (ax_wkl_r_valid),
      .wk_lst_r_ready (wk_lst_r_ready),
      .ax_wkl_r_data  (ax_wkl_r_data),
      .ax_wkl_r_resp  (ax_wkl_r_resp),
      .ax_wkl_r_last  (ax_wkl_r_last),
      .wk_rec_ar_valid(wk_rec_ar_valid),
      .ax_wkr_ar_ready(ax_wkr_ar_ready),
      .wk_rec_ar_addr (wk_rec_ar_addr),
      .wk_rec_ar_len  (wk_rec_ar_len),
      .ax_wkr_r_valid (ax_wkr_r_valid),
      .wk_rec_r_ready (wk_rec_r_ready),
      .ax_wkr_r_data  (ax_wkr_r_data),
      .ax_wkr_r_resp  (ax_wkr_r_resp),
      .ax_wkr_r_last  (ax_wkr_r_last),
      .tl_ar_valid    (tl_ar_valid),
      .ax_tl_ar_ready (ax_tl_ar_ready),
      .tl_ar_addr     (tl_ar_addr),
      .tl_ar_len      (tl_ar_len),
      .ax_tl_r_valid  (ax_tl_r_valid),
      .tl_r_ready     (tl_r_ready),
      .ax_tl_r_data   (ax_tl_r_data),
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
      .ax_tl_b_resp   (ax_tl_b_resp),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .irq_frame_done (irq_frame_done),
      .irq_overflow   (irq_overflow)
  );

endmodule
