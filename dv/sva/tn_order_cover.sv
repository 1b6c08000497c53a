// Test-plan cover points of tn_order

`include "tn_cover_values.svh"

module tn_order_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         rs_od_valid,
    input logic         od_rs_ready,
    input logic [  1:0] rs_od_kind,
    input logic [255:0] rs_od_state,
    input logic [  7:0] rs_sb_query_pos,
    input logic         od_sb_busy,
    input logic         sh_req_valid,
    input logic         sh_req_ready,
    input logic         sh_ret_valid,
    input logic         sh_ret_ready,
    input logic         od_cnt_stray,
    input logic         od_ct_rd_valid,
    input logic [  7:0] od_ct_rd_word,
    input logic         od_ct_wr_valid,
    input logic         od_tok_valid,
    input logic         tl_tok_ready,
    input logic         od_zt_valid,
    input logic         tl_zo_ready,
    input logic         od_zt_kind
);

  localparam logic [1:0] KIND_STATE = 2'd1;

  wire state_take = rs_od_valid && od_rs_ready && rs_od_kind == KIND_STATE;
  wire blend_on = rs_od_state[13];

  // blend factors and operations of the draw states taken, one point per value
  wire blend_take = state_take && blend_on;

  `TN_COVER_VALUES15(c_rgb_src, blend_take, rs_od_state[93:90])
  `TN_COVER_VALUES15(c_rgb_dst, blend_take, rs_od_state[97:94])
  `TN_COVER_VALUES15(c_alpha_src, blend_take, rs_od_state[104:101])
  `TN_COVER_VALUES15(c_alpha_dst, blend_take, rs_od_state[108:105])
  `TN_COVER_VALUES8(c_rgb_op, blend_take, rs_od_state[100:98])
  `TN_COVER_VALUES8(c_alpha_op, blend_take, rs_od_state[111:109])

  // A query that finds an older late quad pending (design review row 1)
  c_sb_query_busy :
  cover property (@(posedge clk) disable iff (!rst_n) od_sb_busy);

  // A stray return is dropped (design review row 8)
  c_stray_return :
  cover property (@(posedge clk) disable iff (!rst_n) od_cnt_stray);

  // Same-word blend gap: two color reads of one word within three clocks
  logic [7:0] rd_word_q[3];
  logic [2:0] rd_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[1:0], od_ct_rd_valid};
      rd_word_q[0] <= od_ct_rd_word;
      rd_word_q[1] <= rd_word_q[0];
      rd_word_q[2] <= rd_word_q[1];
    end
  end

  c_same_word_blend_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      od_ct_rd_valid && ((rd_valid_q[1] && rd_word_q[1] == od_ct_rd_word)
                         || (rd_valid_q[2] && rd_word_q[2] == od_ct_rd_word)));

  // The tile token leaves behind the color writes of its tile, once the blend
  // pipeline has drained (design review row 2). Counters stand in for
  // sequences with a range, which cost far more simulation time.
  logic [5:0] since_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_write_q <= 6'd63;
    else if (od_ct_wr_valid) since_write_q <= 6'd0;
    else if (since_write_q != 6'd63) since_write_q <= since_write_q + 6'd1;
  end

  c_token_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) od_tok_valid && tl_tok_ready && since_write_q < 6'd32);

  // A handover request from the queue waits at the depth port
  c_handover_waits :
  cover property (@(posedge clk) disable iff (!rst_n) od_zt_valid && od_zt_kind && !tl_zo_ready);

  // Returns and requests in the same clock with the shader port held
  c_request_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) sh_req_valid && !sh_req_ready && sh_ret_valid);

endmodule

// Tag pool levels, counted at the pool's own ports
module tn_order_tags_cov #(
    parameter integer NTAG = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic       tag_avail,
    input logic       ret_valid,
    input logic       ret_hit,
    input logic [5:0] ret_tag
);

  logic [7:0] out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_q <= '0;
    else out_q <= out_q + 8'(take && tag_avail) - 8'(ret_valid && ret_hit);
  end

  c_tag_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) out_q == 8'(NTAG) && !tag_avail);

  c_tag_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_q == 8'd1 && ret_valid && ret_hit);

  // A return frees its tag while older quads are still out (design review row 10)
  c_tag_freed_early :
  cover property (@(posedge clk) disable iff (!rst_n) ret_valid && ret_hit && out_q > 8'd32);

endmodule

// Ordered-queue occupancy from allocations and head takes
module tn_order_queue_cov #(
    parameter integer NSEQ = 128
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic alloc_ready,
    input logic head_take
);

  logic [8:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_q <= '0;
    else level_q <= level_q + 9'(alloc && alloc_ready) - 9'(head_take);
  end

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) level_q == 9'(NSEQ));

  c_queue_empty_after_use :
  cover property (@(posedge clk) disable iff (!rst_n) level_q == 9'd1 && head_take && !alloc);

endmodule

// Word buffer of the release back end
module tn_order_release_cov (
    input logic clk,
    input logic rst_n,
    input logic wf_space,
    input logic idle,
    input logic emit_valid
);

  c_word_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) !wf_space);

  // Order-table bypass: a word that enters an empty buffer is the one the
  // test pointer moves to, so its draw-state index comes from the splitter.
  c_table_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) emit_valid && idle);

  logic [6:0] since_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_full_q <= 7'd127;
    else if (!wf_space) since_full_q <= 7'd0;
    else if (since_full_q != 7'd127) since_full_q <= since_full_q + 7'd1;
  end

  c_word_buffer_drained :
  cover property (@(posedge clk) disable iff (!rst_n) idle && since_full_q <= 7'd64);

endmodule

bind tn_order tn_order_cov u_points (.*);
bind tn_order_tags tn_order_tags_cov #(.NTAG(NTAG)) u_points (.*);
bind tn_order_queue tn_order_queue_cov #(.NSEQ(NSEQ)) u_points (.*);
bind tn_order_release tn_order_release_cov u_points (.*);
