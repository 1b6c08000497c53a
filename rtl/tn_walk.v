// Tile walker: raster-order tile scheduler feeding tn_rast

module tn_walk #(
    parameter integer REC_SLOTS  = 60,
    parameter integer REC_SLOT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // configuration and pass bounds
    input wire [31:0] cfg_pb_base,
    // PB_SIZE bits 5:0 always read zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] cfg_pb_size,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 7:0] cfg_tiles_x_m1,
    input wire [ 7:0] cfg_tiles_y_m1,
    input wire        ax_render_start,
    input wire [ 1:0] ax_render_mode,
    input wire [23:0] ls_rec_count,
    input wire [23:0] ls_top_granule,

    // list port, ID 1
    output wire         wk_lst_ar_valid,
    input  wire         ax_wkl_ar_ready,
    output wire [ 31:0] wk_lst_ar_addr,
    output wire [  7:0] wk_lst_ar_len,
    input  wire         ax_wkl_r_valid,
    output wire         wk_lst_r_ready,
    input  wire [127:0] ax_wkl_r_data,
    input  wire [  1:0] ax_wkl_r_resp,
    input  wire         ax_wkl_r_last,

    // record port, ID 2
    output wire         wk_rec_ar_valid,
    input  wire         ax_wkr_ar_ready,
    output wire [ 31:0] wk_rec_ar_addr,
    output wire [  7:0] wk_rec_ar_len,
    input  wire         ax_wkr_r_valid,
    output wire         wk_rec_r_ready,
    input  wire [127:0] ax_wkr_r_data,
    input  wire [  1:0] ax_wkr_r_resp,
    input  wire         ax_wkr_r_last,

    // items to tn_rast
    output wire         wk_rs_valid,
    input  wire         rs_wk_ready,
    output wire [  1:0] wk_rs_kind,
    output wire [511:0] wk_rs_data,

    // errors
    output wire wk_err_pointer,
    output wire wk_err_chain,
    output wire wk_err_entry
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Render configuration and pass bounds are captured at the render start,
  // and the pass geometry is worked out over the next three clocks before the
  // front end starts, so no register-block net reaches the walk logic.
  reg  [ 3:0] wk_start_pipe_q;
  reg  [31:0] wk_pb_base_q;
  reg  [25:0] wk_pb_gran_q;
  reg  [ 7:0] wk_tiles_x_m1_q;
  reg  [ 7:0] wk_tiles_y_m1_q;
  reg  [ 1:0] wk_mode_q;
  reg  [23:0] wk_rec_count_q;
  reg  [23:0] wk_top_gran_q;
  reg  [16:0] wk_tile_count_s1;
  reg  [13:0] wk_table_gran_s2;
  reg  [31:0] wk_pool_base_s3;
  reg  [23:0] wk_pool_gran_s3;

  wire        wk_start = wk_start_pipe_q[3];
  wire [25:0] wk_pool_rest = wk_pb_gran_q - {12'd0, wk_table_gran_s2};
  wire        wk_pool_neg = wk_pb_gran_q < {12'd0, wk_table_gran_s2};
  wire        wk_pool_huge = |wk_pool_rest[25:24];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_start_pipe_q <= 4'd0;
      wk_pb_base_q    <= 32'd0;
      wk_pb_gran_q    <= 26'd0;
      wk_tiles_x_m1_q <= 8'd0;
      wk_tiles_y_m1_q <= 8'd0;
      wk_mode_q       <= 2'd0;
      wk_rec_count_q  <= 24'd0;
      wk_top_gran_q   <= 24'd0;
    end else begin
      wk_start_pipe_q <= {wk_start_pipe_q[2:0], ax_render_start};
      if (ax_render_start) begin
        wk_pb_base_q    <= cfg_pb_base;
        wk_pb_gran_q    <= cfg_pb_size[31:6];
        wk_tiles_x_m1_q <= cfg_tiles_x_m1;
        wk_tiles_y_m1_q <= cfg_tiles_y_m1;
        wk_mode_q       <= ax_render_mode;
        wk_rec_count_q  <= ls_rec_count;
        wk_top_gran_q   <= ls_top_granule;
      end
    end
  end

  // pass geometry
  always @(posedge clk) begin
    wk_tile_count_s1 <= ({9'd0, wk_tiles_x_m1_q} + 17'd1) * ({9'd0, wk_tiles_y_m1_q} + 17'd1);
    wk_table_gran_s2 <= wk_tile_count_s1[16:3] + {13'd0, |wk_tile_count_s1[2:0]};
    wk_pool_base_s3  <= wk_pb_base_q + {12'd0, wk_table_gran_s2, 6'd0};
    wk_pool_gran_s3  <= wk_pool_neg ? 24'd0 : wk_pool_huge ? 24'hFF_FFFF : wk_pool_rest[23:0];
  end

  wire               wk_cmd_valid;
  wire               wk_cmd_ready;
  wire [        1:0] wk_cmd_kind;
  wire [TN_TD_W-1:0] wk_cmd_data;

  tn_walk_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .wk_start       (wk_start),
      .wk_mode        (wk_mode_q),
      .wk_tiles_x_m1  (wk_tiles_x_m1_q),
      .wk_tile_count  (wk_tile_count_s1),
      .wk_table_base  (wk_pb_base_q),
      .wk_pool_base   (wk_pool_base_s3),
      .wk_pool_gran   (wk_pool_gran_s3),
      .wk_rec_count   (wk_rec_count_q),
      .wk_top_gran    (wk_top_gran_q),
      .wk_lst_ar_valid(wk_lst_ar_valid),
      .ax_wkl_ar_ready(ax_wkl_ar_ready),
      .wk_lst_ar_addr (wk_lst_ar_addr),
      .wk_lst_ar_len  (wk_lst_ar_len),
      .ax_wkl_r_valid (ax_wkl_r_valid),
      .wk_lst_r_ready (wk_lst_r_ready),
      .ax_wkl_r_data  (ax_wkl_r_data),
      .ax_wkl_r_resp  (ax_wkl_r_resp),
      .ax_wkl_r_last  (ax_wkl_r_last),
      .wk_cmd_valid   (wk_cmd_valid),
      .wk_cmd_ready   (wk_cmd_ready),
      .wk_cmd_kind    (wk_cmd_kind),
      .wk_cmd_data    (wk_cmd_data),
      .wk_err_pointer (wk_err_pointer),
      .wk_err_chain   (wk_err_chain),
      .wk_err_entry   (wk_err_entry)
  );

  tn_walk_fetch #(
      .NSLOT (REC_SLOTS),
      .SLOT_W(REC_SLOT_W)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .wk_start       (wk_start),
      .wk_pool_base   (wk_pool_base_s3),
      .wk_cmd_valid   (wk_cmd_valid),
      .wk_cmd_ready   (wk_cmd_ready),
      .wk_cmd_kind    (wk_cmd_kind),
      .wk_cmd_data    (wk_cmd_data),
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
      .wk_rs_data     (wk_rs_data)
  );

endmodule
