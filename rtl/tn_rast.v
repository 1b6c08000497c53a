// Rasterizer: start values, block traversal, quad coverage and depth, issue
//
// Walker items enter tn_rast_start, which keeps the primitive slot table and
// moves each primitive's start values to its first segment in the tile.
// Primitives then run through the block walk and the quad stage at one quad
// per clock, and tn_rast_issue decides early or late depth per quad and feeds
// the order unit and the depth port.

module tn_rast (
    input wire clk,
    input wire rst_n,
    input wire cfg_msaa,
    input wire cfg_depth_fmt,

    input  wire         wk_rs_valid,
    output wire         rs_wk_ready,
    input  wire [  1:0] wk_rs_kind,
    input  wire [511:0] wk_rs_data,

    output wire         rs_od_valid,
    input  wire         od_rs_ready,
    output wire [  1:0] rs_od_kind,
    output wire [ 11:0] rs_od_x,
    output wire [ 11:0] rs_od_y,
    output wire [ 15:0] rs_od_mask,
    output wire [ 31:0] rs_od_handle,
    output wire         rs_od_facing,
    output wire         rs_od_late,
    output wire [  1:0] rs_od_state_idx,
    output wire [  2:0] rs_od_grad_idx,
    output wire [ 42:0] rs_od_zq,
    output wire [255:0] rs_od_state,
    output wire [ 42:0] rs_od_gx,
    output wire [ 42:0] rs_od_gy,
    output wire [ 19:0] rs_od_tile,
    input  wire [  3:0] od_state_free,
    input  wire [  7:0] od_grad_free,

    output wire       rs_sb_inc,
    output wire [7:0] rs_sb_inc_pos,
    output wire [7:0] rs_sb_query_pos,
    input  wire       od_sb_busy,
    input  wire       od_sb_any,

    output wire        rs_zt_valid,
    input  wire        tl_zr_ready,
    output wire        rs_zt_kind,
    output wire [ 7:0] rs_zt_word,
    output wire [ 3:0] rs_zt_mask,
    output wire [95:0] rs_zt_depth,
    output wire [85:0] rs_zt_zs,
    output wire        rs_zt_facing,
    output wire [19:0] rs_zt_tile,
    input  wire        tl_zr_valid,
    input  wire [ 3:0] tl_zr_pass
);

  // start to block walk
  wire            st_bk_valid;
  wire            bk_st_ready;
  wire [     2:0] st_bk_kind;
  wire [     2:0] st_bk_slot;
  wire [    19:0] st_bk_tile;
  wire [   191:0] st_bk_edge;
  wire [    57:0] st_bk_z;

  // block walk to quad stage
  wire            bk_qd_valid;
  wire            qd_bk_ready;
  wire [     2:0] bk_qd_kind;
  wire [     2:0] bk_qd_slot;
  wire [    10:0] bk_qd_qx;
  wire [    10:0] bk_qd_qy;
  wire [     3:0] bk_qd_quad;
  wire [     1:0] bk_qd_sample;
  wire            bk_qd_last;
  wire            bk_qd_end;
  wire [    89:0] bk_qd_edge;
  wire [    42:0] bk_qd_z;
  wire [    19:0] bk_qd_tile;

  // quad stage to issue
  wire            qd_is_valid;
  wire            is_qd_ready;
  wire [     2:0] qd_is_kind;
  wire [     2:0] qd_is_slot;
  wire [    10:0] qd_is_qx;
  wire [    10:0] qd_is_qy;
  wire [     1:0] qd_is_sample;
  wire            qd_is_last;
  wire            qd_is_end;
  wire [     3:0] qd_is_cover;
  wire [    95:0] qd_is_depth;
  wire [    42:0] qd_is_zq;
  wire [    19:0] qd_is_tile;

  // draw states and slot release
  wire            st_state_req;
  wire [   151:0] st_state_data;
  wire            is_state_take;
  wire            is_slot_release;
  wire [     2:0] is_slot_release_idx;

  // slot table
  wire [8*48-1:0] slot_box;
  wire [8*66-1:0] slot_a;
  wire [8*66-1:0] slot_b;
  wire [8*43-1:0] slot_gx;
  wire [8*43-1:0] slot_gy;
  wire [8*32-1:0] slot_handle;
  wire [     7:0] slot_facing;
  wire [     7:0] slot_empty;

  tn_rast_start u_start (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_msaa           (cfg_msaa),
      .wk_rs_valid        (wk_rs_valid),
      .rs_wk_ready        (rs_wk_ready),
      .wk_rs_kind         (wk_rs_kind),
      .wk_rs_data         (wk_rs_data),
      .st_bk_valid        (st_bk_valid),
      .bk_st_ready        (bk_st_ready),
      .st_bk_kind         (st_bk_kind),
      .st_bk_slot         (st_bk_slot),
      .st_bk_tile         (st_bk_tile),
      .st_bk_edge         (st_bk_edge),
      .st_bk_z            (st_bk_z),
      .st_state_req       (st_state_req),
      .st_state_data      (st_state_data),
      .is_state_take      (is_state_take),
      .is_slot_release    (is_slot_release),
      .is_slot_release_idx(is_slot_release_idx),
      .slot_box           (slot_box),
      .slot_a             (slot_a),
      .slot_b             (slot_b),
      .slot_gx            (slot_gx),
      .slot_gy            (slot_gy),
      .slot_handle        (slot_handle),
      .slot_facing        (slot_facing),
      .slot_empty         (slot_empty)
  );

  tn_rast_block u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_msaa    (cfg_msaa),
      .st_bk_valid (st_bk_valid),
      .bk_st_ready (bk_st_ready),
      .st_bk_kind  (st_bk_kind),
      .st_bk_slot  (st_bk_slot),
      .st_bk_tile  (st_bk_tile),
      .st_bk_edge  (st_bk_edge),
      .st_bk_z     (st_bk_z),
      .slot_box    (slot_box),
      .slot_a      (slot_a),
      .slot_b      (slot_b),
      .slot_gx     (slot_gx),
      .slot_gy     (slot_gy),
      .slot_empty  (slot_empty),
      .bk_qd_valid (bk_qd_valid),
      .qd_bk_ready (qd_bk_ready),
      .bk_qd_kind  (bk_qd_kind),
      .bk_qd_slot  (bk_qd_slot),
      .bk_qd_qx    (bk_qd_qx),
      .bk_qd_qy    (bk_qd_qy),
      .bk_qd_quad  (bk_qd_quad),
      .bk_qd_sample(bk_qd_sample),
      .bk_qd_last  (bk_qd_last),
      .bk_qd_end   (bk_qd_end),
      .bk_qd_edge  (bk_qd_edge),
      .bk_qd_z     (bk_qd_z),
      .bk_qd_tile  (bk_qd_tile)
  );

  tn_rast_quad u_quad (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_msaa     (cfg_msaa),
      .cfg_depth_fmt(cfg_depth_fmt),
      .bk_qd_valid  (bk_qd_valid),
      .qd_bk_ready  (qd_bk_ready),
      .bk_qd_kind   (bk_qd_kind),
      .bk_qd_slot   (bk_qd_slot),
      .bk_qd_qx     (bk_qd_qx),
      .bk_qd_qy     (bk_qd_qy),
      .bk_qd_quad   (bk_qd_quad),
      .bk_qd_sample (bk_qd_sample),
      .bk_qd_last   (bk_qd_last),
      .bk_qd_end    (bk_qd_end),
      .bk_qd_edge   (bk_qd_edge),
      .bk_qd_z      (bk_qd_z),
      .bk_qd_tile   (bk_qd_tile),
      .slot_box     (slot_box),
      .slot_a       (slot_a),
      .slot_b       (slot_b),
      .slot_gx      (slot_gx),
      .slot_gy      (slot_gy),
      .qd_is_valid  (qd_is_valid),
      .is_qd_ready  (is_qd_ready),
      .qd_is_kind   (qd_is_kind),
      .qd_is_slot   (qd_is_slot),
      .qd_is_qx     (qd_is_qx),
      .qd_is_qy     (qd_is_qy),
      .qd_is_sample (qd_is_sample),
      .qd_is_last   (qd_is_last),
      .qd_is_end    (qd_is_end),
      .qd_is_cover  (qd_is_cover),
      .qd_is_depth  (qd_is_depth),
      .qd_is_zq     (qd_is_zq),
      .qd_is_tile   (qd_is_tile)
  );

  tn_rast_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_msaa           (cfg_msaa),
      .qd_is_valid        (qd_is_valid),
      .is_qd_ready        (is_qd_ready),
      .qd_is_kind         (qd_is_kind),
      .qd_is_slot         (qd_is_slot),
      .qd_is_qx           (qd_is_qx),
      .qd_is_qy           (qd_is_qy),
      .qd_is_sample       (qd_is_sample),
      .qd_is_last         (qd_is_last),
      .qd_is_end          (qd_is_end),
      .qd_is_cover        (qd_is_cover),
      .qd_is_depth        (qd_is_depth),
      .qd_is_zq           (qd_is_zq),
      .qd_is_tile         (qd_is_tile),
      .slot_handle        (slot_handle),
      .slot_facing        (slot_facing),
      .slot_gx            (slot_gx),
      .slot_gy            (slot_gy),
      .st_state_req       (st_state_req),
      .st_state_data      (st_state_data),
      .is_state_take      (is_state_take),
      .is_slot_release    (is_slot_release),
      .is_slot_release_idx(is_slot_release_idx),
      .rs_od_valid        (rs_od_valid),
      .od_rs_ready        (od_rs_ready),
      .rs_od_kind         (rs_od_kind),
      .rs_od_x            (rs_od_x),
      .rs_od_y            (rs_od_y),
      .rs_od_mask         (rs_od_mask),
      .rs_od_handle       (rs_od_handle),
      .rs_od_facing       (rs_od_facing),
      .rs_od_late         (rs_od_late),
      .rs_od_state_idx    (rs_od_state_idx),
      .rs_od_grad_idx     (rs_od_grad_idx),
      .rs_od_zq           (rs_od_zq),
      .rs_od_state        (rs_od_state),
      .rs_od_gx           (rs_od_gx),
      .rs_od_gy           (rs_od_gy),
      .rs_od_tile         (rs_od_tile),
      .od_state_free      (od_state_free),
      .od_grad_free       (od_grad_free),
      .rs_sb_inc          (rs_sb_inc),
      .rs_sb_inc_pos      (rs_sb_inc_pos),
      .rs_sb_query_pos    (rs_sb_query_pos),
      .od_sb_busy         (od_sb_busy),
      .od_sb_any          (od_sb_any),
      .rs_zt_valid        (rs_zt_valid),
      .tl_zr_ready        (tl_zr_ready),
      .rs_zt_kind         (rs_zt_kind),
      .rs_zt_word         (rs_zt_word),
      .rs_zt_mask         (rs_zt_mask),
      .rs_zt_depth        (rs_zt_depth),
      .rs_zt_zs           (rs_zt_zs),
      .rs_zt_facing       (rs_zt_facing),
      .rs_zt_tile         (rs_zt_tile),
      .tl_zr_valid        (tl_zr_valid),
      .tl_zr_pass         (tl_zr_pass)
  );

endmodule
