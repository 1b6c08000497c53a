// Test-plan cover points of tn_tile

`include "tn_cover_values.svh"

module tn_tile_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_msaa,
    input logic [ 1:0] cfg_color_fmt,
    input logic        cfg_depth_fmt,
    input logic        rs_zt_valid,
    input logic        tl_zr_ready,
    input logic        rs_zt_kind,
    input logic [ 7:0] rs_zt_word,
    input logic [85:0] rs_zt_zs,
    input logic        rs_zt_facing,
    input logic        od_zt_valid,
    input logic        tl_zo_ready,
    input logic        od_zt_kind,
    input logic [ 7:0] od_zt_word,
    input logic [85:0] od_zt_zs,
    input logic        od_zt_facing,
    input logic        od_ct_wr_valid,
    input logic        tl_ar_valid,
    input logic        ax_tl_r_valid,
    input logic        tl_aw_valid,
    input logic        ax_tl_aw_ready,
    input logic        tl_render_done
);

  // draw-state slice fields, as offsets in the zs bus
  localparam int DEPTH_EN = 0;
  localparam int DEPTH_FN = 2;
  localparam int STEN_EN = 5;
  localparam int FRONT = 14;
  localparam int BACK = 50;

  // TEST requests taken, preferring the order port when both are taken
  wire        od_test = od_zt_valid && tl_zo_ready && !od_zt_kind;
  wire        rs_test = rs_zt_valid && tl_zr_ready && !rs_zt_kind;
  wire        test = od_test || rs_test;
  wire [85:0] zs = od_test ? od_zt_zs : rs_zt_zs;
  wire        facing = od_test ? od_zt_facing : rs_zt_facing;
  wire [35:0] face = facing ? zs[FRONT+:36] : zs[BACK+:36];
  wire        depth_on = zs[DEPTH_EN];
  wire        sten_on = zs[STEN_EN] && !cfg_depth_fmt;

  // functions, operations and formats, one point per value
  `TN_COVER_VALUES8(c_depth_func, test && depth_on, zs[DEPTH_FN+:3])
  `TN_COVER_VALUES8(c_stencil_func, test && sten_on, face[2:0])
  `TN_COVER_VALUES8(c_stencil_fail_op, test && sten_on, face[5:3])
  `TN_COVER_VALUES8(c_depth_fail_op, test && sten_on, face[8:6])
  `TN_COVER_VALUES8(c_depth_pass_op, test && sten_on, face[11:9])
  `TN_COVER_VALUES2(c_depth_format, test, cfg_depth_fmt)
  `TN_COVER_VALUES2(c_sample_mode, test, cfg_msaa)
  `TN_COVER_VALUES3(c_color_format, od_ct_wr_valid, cfg_color_fmt)

  // Depth forwarding: a test of a word taken within three clocks of a test of
  // the same word, from either port
  logic [7:0] word_q [3];
  logic [2:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q   <= {taken_q[1:0], test};
      word_q[0] <= od_test ? od_zt_word : rs_zt_word;
      word_q[1] <= word_q[0];
      word_q[2] <= word_q[1];
    end
  end

  wire [7:0] word = od_test ? od_zt_word : rs_zt_word;

  c_depth_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
      test && ((taken_q[0] && word_q[0] == word) || (taken_q[1] && word_q[1] == word)
               || (taken_q[2] && word_q[2] == word)));

  c_both_ports_test :
  cover property (@(posedge clk) disable iff (!rst_n) od_test && rs_test);

  // writeback and reload traffic at the end of a tile
  c_write_burst_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) tl_aw_valid && !ax_tl_aw_ready);

  c_render_done :
  cover property (@(posedge clk) disable iff (!rst_n) tl_render_done);

endmodule

// A test that waits on a pending block, at the pending-bit unit's ports
module tn_tile_depth_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_msaa,
    input logic        order_wait,
    input logic        take_order,
    input logic        order_kind,
    input logic [ 7:0] order_word,
    input logic [15:0] block_pending,
    input logic        save_busy_int,
    input logic        fill_busy_int,
    input logic        commit_go,
    input logic        chain_hold_q
);

  // A release test on a pending block waits in its holding register; tests
  // from tn_rast never meet a pending block.
  c_test_waits_pending :
  cover property (@(posedge clk) disable iff (!rst_n) order_wait);

  c_test_waits_fill :
  cover property (@(posedge clk) disable iff (!rst_n) order_wait && !save_busy_int && fill_busy_int);

  // a release test enters once the save has read its word, before the rest
  // of its block is saved
  wire [3:0] order_block = cfg_msaa ? {order_word[7:6], order_word[5], order_word[2]} :
      {order_word[7:6], order_word[3:2]};

  c_test_in_saving_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_order && !order_kind && block_pending[order_block]);

  // a handover passes the ready-mask hold on to a reloading tile
  c_hold_passed_on :
  cover property (@(posedge clk) disable iff (!rst_n) !commit_go && chain_hold_q);

endmodule

// A refill run waits for the save reads of its words, color reads are at
// their limit in flight, and the write and read channels overlap save,
// writeback and reload
module tn_tile_move_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       dg_active_q,
    input logic       ar_valid_q,
    input logic       refill_wait,
    input logic [3:0] color_out_q,
    input logic       save_held,
    input logic       rl_c_valid,
    input logic       rl_c_cur,
    input logic       wb_read_all
);

  c_refill_waits_save :
  cover property (@(posedge clk) disable iff (!rst_n) dg_active_q && !ar_valid_q && refill_wait);

  c_color_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) color_out_q == 4'd8);

  // a depth save waits behind a writeback that began first
  c_save_held :
  cover property (@(posedge clk) disable iff (!rst_n) save_held);

  // a color beat lands in the spare while writeback still reads it
  c_reload_behind_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) rl_c_valid && !rl_c_cur && !wb_read_all);

endmodule

bind tn_tile tn_tile_cov u_points (.*);
bind tn_tile_depth tn_tile_depth_cov u_points (.*);
bind tn_tile_move tn_tile_move_cov u_points (.*);
