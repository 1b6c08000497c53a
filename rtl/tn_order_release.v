// Released words: late depth tests, color read-blend-write and the tile token
//
// Released words wait in an in-order buffer deep enough to cover a late
// word's depth round trip. A test pointer walks it and sends the late words,
// with their depths from a small FIFO behind the depth calculation, and the
// handover of a late token to the depth port. The head leaves once its pass
// mask is back. The head then reads its
// color word, blends it over three stages and writes it two clocks after the
// read data returns, forwarding the last writes into younger reads of the
// same word. A blending word waits while an older word to the same address is
// still before the blend, and a token waits for an empty pipeline and is
// presented until tn_tile takes it.

module tn_order_release #(
    parameter integer QIDX_W = 7
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              cfg_msaa,
    input  wire [       1:0] cfg_color_fmt,
    // words from the splitter
    output wire              wf_space,
    input  wire              emit_valid,
    input  wire              emit_token,
    input  wire              emit_empty,
    input  wire              emit_late,
    input  wire              emit_last,
    input  wire [       7:0] emit_word,
    input  wire [       3:0] emit_lanes,
    input  wire [       3:0] emit_paint,
    input  wire              emit_facing,
    input  wire [QIDX_W-1:0] emit_seq,
    input  wire [      55:0] emit_tiles,
    input  wire [       1:0] emit_state,
    // draw-state table, held until the quad's last word has read it
    output wire [       1:0] zs_idx,
    input  wire [      85:0] zs,
    output wire [       1:0] blend_idx,
    input  wire [      66:0] blend,
    input  wire [       3:0] blend_en,
    output wire              state_drop,
    output wire [       1:0] state_drop_idx,
    // lane depths of late words, in emit order
    input  wire              fill_valid,
    input  wire [      95:0] fill_depth,
    // depth port
    output wire              od_zt_valid,
    input  wire              tl_zo_ready,
    output wire              od_zt_kind,
    output wire [       7:0] od_zt_word,
    output wire [       3:0] od_zt_mask,
    output wire [      95:0] od_zt_depth,
    output wire [      85:0] od_zt_zs,
    output wire              od_zt_facing,
    output wire [      35:0] od_zt_tile,
    input  wire              tl_zo_valid,
    input  wire [       3:0] tl_zo_pass,
    // color port
    output wire              od_ct_rd_valid,
    output wire [       7:0] od_ct_rd_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read data is timed by the fixed two-clock latency, and the bound checker
    // holds tn_tile to it.
    input  wire              tl_ct_rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     127:0] tl_ct_rd_data,
    output wire              od_ct_wr_valid,
    output wire [       7:0] od_ct_wr_word,
    output wire [     127:0] od_ct_wr_data,
    output wire [       3:0] od_ct_wr_lanes,
    // tile token
    output wire              od_tok_valid,
    input  wire              tl_tok_ready,
    output wire [      19:0] od_tok_tile,
    // scoreboard
    output wire              sb_dec_test,
    output wire [       7:0] sb_dec_test_pos,
    output wire              sb_dec_drop,
    output wire [       7:0] sb_dec_drop_pos,
    // source colors from the return RAM, data one clock after the read
    output wire              color_read,
    output wire [QIDX_W-1:0] color_idx,
    input  wire [     159:0] color,
    // a queue entry's last word has left the buffer
    output wire              entry_done,
    // nothing buffered or in the color pipeline
    output wire              idle
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sixteen slots cover a late word from r2 to its depth answer (about ten
  // clocks at the top level). Five depth entries cover the three-clock depth
  // calculation and the clock to the port. Eight token entries let a run of
  // empty tiles into the buffer, so the queue head does not wait behind the
  // tile ends while tn_tile takes them one by one.
  localparam integer NSLOT = 16;
  localparam integer SLOT_W = 4;
  localparam integer NDEPTH = 5;
  localparam integer DEPTH_W = 3;
  localparam integer NTOKEN = 8;
  localparam integer TOKEN_W = 3;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer LEVEL_W = SLOT_W + 1;
  localparam [31:0] NSLOT_32 = NSLOT;
  localparam [LEVEL_W-1:0] FULL_LEVEL = NSLOT_32[LEVEL_W-1:0];
  localparam [31:0] NDEPTH_32 = NDEPTH;
  localparam [DEPTH_W-1:0] DEPTH_LAST = NDEPTH_32[DEPTH_W-1:0] - 1'b1;
  localparam [DEPTH_W:0] DEPTH_FULL = NDEPTH_32[DEPTH_W:0];
  localparam integer ZT_W = 4 * TN_Z_W;
  localparam integer BL_EN = 0;
  localparam integer BL_WMASK = 1;
  localparam integer BL_RGB_SRC = 5;
  localparam integer BL_RGB_DST = 9;
  localparam integer BL_RGB_OP = 13;
  localparam integer BL_A_SRC = 16;
  localparam integer BL_A_DST = 20;
  localparam integer BL_A_OP = 24;
  localparam integer BL_CONST = 27;
  localparam integer NLANE = 4;
  localparam integer LANE_W = 32;

  function automatic [TN_WORD_W-1:0] merge_lanes;
    input [TN_WORD_W-1:0] base;
    input [TN_WORD_W-1:0] newer;
    input [NLANE-1:0] lanes;
    integer lane;
    begin
      merge_lanes = base;
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        if (lanes[lane]) begin
          merge_lanes[LANE_W*lane+:LANE_W] = newer[LANE_W*lane+:LANE_W];
        end
      end
    end
  endfunction

  // scoreboard position of a word
  function automatic [TN_WADDR_W-1:0] position;
    input msaa;
    input [TN_WADDR_W-1:0] word;
    begin
      position = (msaa == TN_MSAA_4X) ? {2'b00, word[5:0]} : word;
    end
  endfunction

  // word buffer
  reg  [        PTR_W-1:0] wr_ptr_q;
  reg  [        PTR_W-1:0] test_ptr_q;
  reg  [        PTR_W-1:0] rd_ptr_q;
  reg  [      LEVEL_W-1:0] used_q;

  reg  [        NSLOT-1:0] slot_token_q;
  reg  [        NSLOT-1:0] slot_empty_q;
  reg  [        NSLOT-1:0] slot_late_q;
  reg  [        NSLOT-1:0] slot_last_q;
  reg  [        NSLOT-1:0] slot_passed_q;
  reg  [              7:0] slot_word_q                                                [ 0:NSLOT-1];
  reg  [        NLANE-1:0] slot_lanes_q                                               [ 0:NSLOT-1];
  reg  [        NLANE-1:0] slot_paint_q                                               [ 0:NSLOT-1];
  reg  [        NLANE-1:0] slot_pass_q                                                [ 0:NSLOT-1];
  reg  [        NSLOT-1:0] slot_facing_q;
  reg  [       QIDX_W-1:0] slot_seq_q                                                 [ 0:NSLOT-1];
  reg  [              1:0] slot_state_q                                               [ 0:NSLOT-1];

  wire [       SLOT_W-1:0] wr_slot = wr_ptr_q[SLOT_W-1:0];
  wire [       SLOT_W-1:0] test_slot = test_ptr_q[SLOT_W-1:0];
  wire [       SLOT_W-1:0] head_slot = rd_ptr_q[SLOT_W-1:0];

  wire                     head_pop;

  // Lane depths arrive from the depth calculation in the order of the late
  // words, which is the order the test pointer sends them. A late word is
  // only let in while its depth has a place, counting those still in the
  // calculation.
  reg  [         ZT_W-1:0] depth_fifo_q                                               [0:NDEPTH-1];
  reg  [      DEPTH_W-1:0] depth_wr_q;
  reg  [      DEPTH_W-1:0] depth_rd_q;
  reg  [        DEPTH_W:0] depth_level_q;
  reg  [        DEPTH_W:0] depth_owed_q;

  wire                     depth_space = (depth_owed_q != DEPTH_FULL);
  wire                     depth_ready = (depth_level_q != {(DEPTH_W + 1) {1'b0}});
  wire [         ZT_W-1:0] depth_head = depth_fifo_q[depth_rd_q];

  // Tile ends keep their two descriptors here, because a slot has no room
  // for them. The test pointer reads the next tile of a handover and the head
  // the ended tile.
  reg  [TN_TD_TOKEN_W-1:0] token_ended_q                                              [0:NTOKEN-1];
  reg  [      TN_TD_W-1:0] token_next_q                                               [0:NTOKEN-1];
  reg  [        TOKEN_W:0] token_wr_q;
  reg  [        TOKEN_W:0] token_test_q;
  reg  [        TOKEN_W:0] token_rd_q;

  wire [        TOKEN_W:0] token_used = token_wr_q - token_rd_q;
  wire                     token_space = !token_used[TOKEN_W];
  wire [      TN_TD_W-1:0] token_next = token_next_q[token_test_q[TOKEN_W-1:0]];
  wire [TN_TD_TOKEN_W-1:0] token_ended = token_ended_q[token_rd_q[TOKEN_W-1:0]];

  // The kind of the waiting word is known from r2 flops, so the space it
  // needs is settled before emit_valid.
  wire                     emit_needs_depth = emit_late && !emit_empty && !emit_token;
  wire                     emit_test = emit_valid && emit_needs_depth;

  assign wf_space = (used_q != FULL_LEVEL) && (!emit_needs_depth || depth_space)
                  && (!emit_token || token_space);

  // late test and handover issue
  wire test_token = slot_token_q[test_slot];
  wire test_word = slot_late_q[test_slot] && !slot_empty_q[test_slot] && !test_token;
  wire test_pending = (test_ptr_q != wr_ptr_q) && (!test_word || depth_ready);
  wire test_needed = slot_late_q[test_slot] && (test_token || !slot_empty_q[test_slot]);
  wire test_advance = test_pending && (!test_needed || tl_zo_ready);
  wire test_sent = test_pending && test_needed && !test_token && tl_zo_ready;

  // The draw-state table is read a clock ahead for the slot that the test
  // pointer moves to. A word written into that slot in this clock is not in
  // the slot yet, so its state index is taken from the splitter.
  wire [SLOT_W-1:0] test_next_slot = test_slot + {{(SLOT_W - 1) {1'b0}}, test_advance};
  wire test_next_fresh = emit_valid && (wr_slot == test_next_slot);

  assign zs_idx = test_next_fresh ? emit_state : slot_state_q[test_next_slot];

  assign od_zt_valid = test_pending && test_needed;
  assign od_zt_kind = test_token ? TN_ZT_TILE : TN_ZT_TEST;
  assign od_zt_word = slot_word_q[test_slot];
  assign od_zt_mask = test_token ? {NLANE{1'b0}} : slot_lanes_q[test_slot];
  assign od_zt_depth = test_token ? {ZT_W{1'b0}} : depth_head;
  // A token's state index is held by no queued quad, so a state load can
  // rewrite that entry while the handover waits. Zero the field for a token
  // to keep the waiting request stable.
  assign od_zt_zs = test_token ? {TN_ZS_W{1'b0}} : zs;
  assign od_zt_facing = slot_facing_q[test_slot];
  assign od_zt_tile = test_token ? token_next : {TN_TD_W{1'b0}};

  // A late quad with nothing left to test leaves the scoreboard here. The
  // count of a pending handover leaves when tn_tile makes it.
  wire drop_quad = test_pending && slot_late_q[test_slot] && slot_empty_q[test_slot]
                 && slot_last_q[test_slot];

  assign sb_dec_drop = drop_quad;
  assign sb_dec_drop_pos = position(cfg_msaa, slot_word_q[test_slot]);

  // tests in flight, answered in order without ready
  reg  [SLOT_W-1:0] track_slot_q                                       [0:NSLOT-1];
  reg  [ PTR_W-1:0] track_wr_q;
  reg  [ PTR_W-1:0] track_rd_q;

  wire [SLOT_W-1:0] answer_slot = track_slot_q[track_rd_q[SLOT_W-1:0]];

  // The answered slot cannot leave before its answer, so its word and last
  // flag are still there.
  assign sb_dec_test = tl_zo_valid && slot_last_q[answer_slot];
  assign sb_dec_test_pos = position(cfg_msaa, slot_word_q[answer_slot]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_wr_q <= {PTR_W{1'b0}};
      track_rd_q <= {PTR_W{1'b0}};
    end else begin
      if (test_sent) begin
        track_wr_q <= track_wr_q + 1'b1;
      end
      if (tl_zo_valid) begin
        track_rd_q <= track_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (test_sent) begin
      track_slot_q[track_wr_q[SLOT_W-1:0]] <= test_slot;
    end
  end

  // buffer pointers and status bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= {PTR_W{1'b0}};
      test_ptr_q    <= {PTR_W{1'b0}};
      rd_ptr_q      <= {PTR_W{1'b0}};
      used_q        <= {LEVEL_W{1'b0}};
      slot_passed_q <= {NSLOT{1'b0}};
    end else begin
      if (emit_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (test_advance) begin
        test_ptr_q <= test_ptr_q + 1'b1;
      end
      if (head_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (emit_valid && !head_pop) begin
        used_q <= used_q + 1'b1;
      end else if (head_pop && !emit_valid) begin
        used_q <= used_q - 1'b1;
      end
      if (emit_valid) begin
        slot_passed_q[wr_slot] <= 1'b0;
      end
      if (tl_zo_valid) begin
        slot_passed_q[answer_slot] <= 1'b1;
      end
    end
  end

  // buffer contents, data only
  always @(posedge clk) begin
    if (emit_valid) begin
      slot_token_q[wr_slot]  <= emit_token;
      slot_empty_q[wr_slot]  <= emit_empty;
      slot_late_q[wr_slot]   <= emit_late;
      slot_last_q[wr_slot]   <= emit_last;
      slot_word_q[wr_slot]   <= emit_word;
      slot_lanes_q[wr_slot]  <= emit_lanes;
      slot_paint_q[wr_slot]  <= emit_paint;
      slot_facing_q[wr_slot] <= emit_facing;
      slot_seq_q[wr_slot]    <= emit_seq;
      slot_state_q[wr_slot]  <= emit_state;
    end
    if (tl_zo_valid) begin
      slot_pass_q[answer_slot] <= tl_zo_pass;
    end
  end

  // depth FIFO
  wire depth_pop = test_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_wr_q    <= {DEPTH_W{1'b0}};
      depth_rd_q    <= {DEPTH_W{1'b0}};
      depth_level_q <= {(DEPTH_W + 1) {1'b0}};
      depth_owed_q  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (fill_valid) begin
        depth_wr_q <= (depth_wr_q == DEPTH_LAST) ? {DEPTH_W{1'b0}} : depth_wr_q + 1'b1;
      end
      if (depth_pop) begin
        depth_rd_q <= (depth_rd_q == DEPTH_LAST) ? {DEPTH_W{1'b0}} : depth_rd_q + 1'b1;
      end
      if (fill_valid && !depth_pop) begin
        depth_level_q <= depth_level_q + 1'b1;
      end else if (depth_pop && !fill_valid) begin
        depth_level_q <= depth_level_q - 1'b1;
      end
      if (emit_test && !depth_pop) begin
        depth_owed_q <= depth_owed_q + 1'b1;
      end else if (depth_pop && !emit_test) begin
        depth_owed_q <= depth_owed_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      depth_fifo_q[depth_wr_q] <= fill_depth;
    end
  end

  // color pipeline: c0 reads, c2 gets the data, b1 to b3 blend, b3 writes
  reg c0_valid_q;
  reg c1_valid_q;
  reg c2_valid_q;
  reg b1_valid_q;
  reg b2_valid_q;
  reg b3_valid_q;
  reg h1_valid_q;
  reg h2_valid_q;
  reg [7:0] c0_word_q;
  reg [7:0] c1_word_q;
  reg [7:0] c2_word_q;
  reg [7:0] b1_word_q;
  reg [7:0] b2_word_q;
  reg [7:0] b3_word_q;
  reg [7:0] h1_word_q;
  reg [7:0] h2_word_q;
  reg [NLANE-1:0] c0_lanes_q;
  reg [NLANE-1:0] c1_lanes_q;
  reg [NLANE-1:0] c2_lanes_q;
  reg [NLANE-1:0] b1_lanes_q;
  reg [NLANE-1:0] b2_lanes_q;
  reg [NLANE-1:0] b3_lanes_q;
  reg [NLANE-1:0] h1_lanes_q;
  reg [NLANE-1:0] h2_lanes_q;
  reg [QIDX_W-1:0] c0_seq_q;
  reg [QIDX_W-1:0] c1_seq_q;
  reg [1:0] c0_state_q;
  reg [1:0] c1_state_q;
  reg [TN_WORD_W-1:0] b1_dst_q;
  reg [TN_WORD_W-1:0] b2_dst_q;
  reg [TN_WORD_W-1:0] h1_data_q;
  reg [TN_WORD_W-1:0] h2_data_q;

  wire [TN_WORD_W-1:0] write_data;

  // head of the word buffer
  wire head_present = (rd_ptr_q != test_ptr_q);
  wire head_is_word = !slot_token_q[head_slot] && !slot_empty_q[head_slot];
  wire head_late = slot_late_q[head_slot];
  wire head_wait_pass = head_is_word && head_late && !slot_passed_q[head_slot];
  wire [NLANE-1:0] head_tested = head_late ? slot_pass_q[head_slot] : {NLANE{1'b1}};
  wire [NLANE-1:0] head_lanes = slot_lanes_q[head_slot] & head_tested & slot_paint_q[head_slot];
  wire [7:0] head_word = slot_word_q[head_slot];
  wire head_blends = blend_en[slot_state_q[head_slot]];
  wire head_hazard = head_blends && ((c0_valid_q && (c0_word_q == head_word))
                                  || (c1_valid_q && (c1_word_q == head_word)));
  wire head_writes = head_present && head_is_word && !head_wait_pass && (head_lanes != {NLANE{1'b0}});
  wire head_to_color = head_writes && !head_hazard;
  wire head_skip = head_present && !slot_token_q[head_slot] && !head_wait_pass && !head_writes;
  wire pipe_empty = !(c0_valid_q || c1_valid_q || c2_valid_q || b1_valid_q || b2_valid_q || b3_valid_q);

  reg tok_valid_q;
  wire tok_taken = tok_valid_q && tl_tok_ready;

  assign head_pop = head_to_color || head_skip || tok_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= 1'b0;
    end else if (tok_taken) begin
      tok_valid_q <= 1'b0;
    end else if (head_present && slot_token_q[head_slot] && pipe_empty) begin
      tok_valid_q <= 1'b1;
    end
  end

  // token FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_wr_q   <= {(TOKEN_W + 1) {1'b0}};
      token_test_q <= {(TOKEN_W + 1) {1'b0}};
      token_rd_q   <= {(TOKEN_W + 1) {1'b0}};
    end else begin
      if (emit_valid && emit_token) begin
        token_wr_q <= token_wr_q + 1'b1;
      end
      if (test_advance && test_token) begin
        token_test_q <= token_test_q + 1'b1;
      end
      if (tok_taken) begin
        token_rd_q <= token_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_valid && emit_token) begin
      token_ended_q[token_wr_q[TOKEN_W-1:0]] <= emit_tiles[TN_TD_TOKEN_W-1:0];
      token_next_q[token_wr_q[TOKEN_W-1:0]]  <= emit_tiles[TN_TD_TOKEN_W+:TN_TD_W];
    end
  end

  assign od_tok_valid = tok_valid_q;
  assign od_tok_tile  = token_ended;

  // valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      b3_valid_q <= 1'b0;
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
    end else begin
      c0_valid_q <= head_to_color;
      c1_valid_q <= c0_valid_q;
      c2_valid_q <= c1_valid_q;
      b1_valid_q <= c2_valid_q;
      b2_valid_q <= b1_valid_q;
      b3_valid_q <= b2_valid_q;
      h1_valid_q <= b3_valid_q;
      h2_valid_q <= h1_valid_q;
    end
  end

  // destination seen at c2: read data plus the writes it missed
  wire [TN_WORD_W-1:0] dst_h2 = (h2_valid_q && (h2_word_q == c2_word_q)) ? merge_lanes(
      tl_ct_rd_data, h2_data_q, h2_lanes_q
  ) : tl_ct_rd_data;
  wire [TN_WORD_W-1:0] dst_h1 = (h1_valid_q && (h1_word_q == c2_word_q)) ? merge_lanes(
      dst_h2, h1_data_q, h1_lanes_q
  ) : dst_h2;
  wire [TN_WORD_W-1:0] dst_c2 = (b3_valid_q && (b3_word_q == c2_word_q)) ? merge_lanes(
      dst_h1, write_data, b3_lanes_q
  ) : dst_h1;
  wire [TN_WORD_W-1:0] dst_b1 = (b3_valid_q && (b3_word_q == b1_word_q)) ? merge_lanes(
      b1_dst_q, write_data, b3_lanes_q
  ) : b1_dst_q;
  wire [TN_WORD_W-1:0] keep_b2 = (b3_valid_q && (b3_word_q == b2_word_q)) ? merge_lanes(
      b2_dst_q, write_data, b3_lanes_q
  ) : b2_dst_q;

  // pipeline payload, data only
  always @(posedge clk) begin
    if (head_to_color) begin
      c0_word_q  <= head_word;
      c0_lanes_q <= head_lanes;
      c0_seq_q   <= slot_seq_q[head_slot];
      c0_state_q <= slot_state_q[head_slot];
    end
    c1_word_q  <= c0_word_q;
    c1_lanes_q <= c0_lanes_q;
    c1_seq_q   <= c0_seq_q;
    c1_state_q <= c0_state_q;
    c2_word_q  <= c1_word_q;
    c2_lanes_q <= c1_lanes_q;
    b1_word_q  <= c2_word_q;
    b1_lanes_q <= c2_lanes_q;
    b1_dst_q   <= dst_c2;
    b2_word_q  <= b1_word_q;
    b2_lanes_q <= b1_lanes_q;
    b2_dst_q   <= dst_b1;
    b3_word_q  <= b2_word_q;
    b3_lanes_q <= b2_lanes_q;
    h1_word_q  <= b3_word_q;
    h1_lanes_q <= b3_lanes_q;
    h1_data_q  <= write_data;
    h2_word_q  <= h1_word_q;
    h2_lanes_q <= h1_lanes_q;
    h2_data_q  <= h1_data_q;
  end

  tn_blend u_blend (
      .clk          (clk),
      .cfg_color_fmt(cfg_color_fmt),
      .src_color    (color),
      .dst_word     (dst_c2),
      .blend_en     (blend[BL_EN]),
      .write_mask   (blend[BL_WMASK+:4]),
      .rgb_src      (blend[BL_RGB_SRC+:4]),
      .rgb_dst      (blend[BL_RGB_DST+:4]),
      .rgb_op       (blend[BL_RGB_OP+:3]),
      .alpha_src    (blend[BL_A_SRC+:4]),
      .alpha_dst    (blend[BL_A_DST+:4]),
      .alpha_op     (blend[BL_A_OP+:3]),
      .const_color  (blend[BL_CONST+:40]),
      .keep_word    (keep_b2),
      .result_word  (write_data)
  );

  // The blend fields are read at c1 and registered by the table for c2.
  assign blend_idx = c1_state_q;

  // A quad lets go of its draw state when its last word has passed c2, where
  // the blend reads the table. Skipped words wait the same two clocks, because
  // an older word of the quad may still be in c0 or c1.
  reg [2:0] drop_valid_q;
  reg [1:0] drop_idx0_q;
  reg [1:0] drop_idx1_q;
  reg [1:0] drop_idx2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 3'b000;
    end else begin
      drop_valid_q <= {drop_valid_q[1:0], (head_to_color || head_skip) && slot_last_q[head_slot]};
    end
  end

  always @(posedge clk) begin
    drop_idx0_q <= slot_state_q[head_slot];
    drop_idx1_q <= drop_idx0_q;
    drop_idx2_q <= drop_idx1_q;
  end

  assign state_drop     = drop_valid_q[2];
  assign state_drop_idx = drop_idx2_q;

  // The color of a word is read at c1. Its entry was freed when the word left
  // the buffer, but a return cannot reach the entry before it has been taken
  // again and its quad has gone to the shaders, which is later.
  assign color_read     = c1_valid_q;
  assign color_idx      = c1_seq_q;
  assign entry_done     = head_pop && slot_last_q[head_slot];

  assign idle           = (used_q == {LEVEL_W{1'b0}}) && pipe_empty && !tok_valid_q;

  assign od_ct_rd_valid = c0_valid_q;
  assign od_ct_rd_word  = c0_word_q;
  assign od_ct_wr_valid = b3_valid_q;
  assign od_ct_wr_word  = b3_word_q;
  assign od_ct_wr_data  = write_data;
  assign od_ct_wr_lanes = b3_lanes_q;

endmodule
