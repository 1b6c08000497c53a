// tn_order proofs: release order, release within a bound, scoreboard cover of late quads

module fv_order_check #(
    parameter int NSEQ = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc,
    input logic        alloc_quad,
    input logic        in_tile,
    input logic [ 1:0] rs_od_kind,
    input logic [11:0] rs_od_x,
    input logic [11:0] rs_od_y,
    input logic [15:0] rs_od_mask,
    input logic        rs_od_late,
    input logic        r1_advance,
    input logic [75:0] rq_read
);

  localparam int CW = 5;

  // allocation and release numbers
  logic [CW-1:0] alloc_count_q;
  logic [CW-1:0] release_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count_q   <= '0;
      release_count_q <= '0;
    end else begin
      if (alloc) alloc_count_q <= alloc_count_q + 1'b1;
      if (r1_advance) release_count_q <= release_count_q + 1'b1;
    end
  end

  // The harness writes each entry's allocation number into zq (quads) or
  // the tile descriptor with bit 19 set (tile ends).
  wire [CW-1:0] released_number = rq_read[33+:CW];
  wire          released_tile = rq_read[0];
  wire          released_marked = rq_read[33+19];

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !r1_advance || (released_number == release_count_q && released_tile == released_marked));
  a_release_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) release_count_q != alloc_count_q || !r1_advance);

  // one watched entry keeps its position, mask and late flag
  logic [CW-1:0] watch_number;
  logic          watch_seen_q;
  logic          watch_done_q;
  logic [   3:0] watch_qx_q;
  logic [   3:0] watch_qy_q;
  logic [  15:0] watch_mask_q;
  logic          watch_late_q;
  logic          watch_tile_q;

  always_ff @(posedge clk) watch_number <= watch_number;

  wire watch_alloc = alloc && alloc_count_q == watch_number;
  wire watch_release = r1_advance && release_count_q == watch_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
      watch_done_q <= 1'b0;
    end else begin
      if (watch_alloc && !watch_seen_q) begin
        watch_seen_q <= 1'b1;
        watch_qx_q   <= rs_od_x[4:1];
        watch_qy_q   <= rs_od_y[4:1];
        watch_mask_q <= rs_od_mask;
        watch_late_q <= rs_od_late;
        watch_tile_q <= in_tile;
      end
      if (watch_seen_q && watch_release) watch_done_q <= 1'b1;
    end
  end

  a_watch_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watch_seen_q && !watch_done_q && watch_release) || watch_tile_q
      || (rq_read[9+:4] == watch_qx_q && rq_read[13+:4] == watch_qy_q
          && rq_read[17+:16] == watch_mask_q && rq_read[1] == watch_late_q));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_count_q - release_count_q == CW'(NSEQ));

endmodule

bind tn_order fv_order_check #(.NSEQ(NSEQ)) u_check (.*);

module fv_order #(
    parameter int NTAG  = 4,
    parameter int NSEQ  = 8,
    parameter int NPOS  = 4,
    // bounded environment: shader latency, longest stall, release bound
    parameter int FAIR  = 0,
    parameter int LAT   = 4,
    parameter int STALL = 2,
    parameter int BOUND = 0,
    // returns only for quads at the shaders
    parameter int LEGAL = 0,
    // the depth port may hold a taken TEST before answering it
    parameter int HOLD  = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_od_valid,
    input logic [ 1:0] rs_od_kind,
    input logic [11:0] rs_od_x,
    input logic [11:0] rs_od_y,
    input logic [15:0] rs_od_mask,
    input logic        rs_od_facing,
    input logic        rs_od_late,
    input logic [ 1:0] rs_od_state_idx,
    input logic [ 2:0] rs_od_grad_idx,
    input logic [31:0] rs_od_handle,
    input logic [19:0] rs_od_tile_low,
    input logic        sh_req_ready,
    input logic        sh_ret_valid,
    input logic [ 5:0] sh_ret_tag,
    input logic [ 3:0] sh_ret_discard,
    input logic        sh_ret_late,
    input logic        zo_ready_in,
    input logic        zo_hold_in,
    input logic [ 3:0] tl_zo_pass,
    input logic        tl_tok_ready,
    input logic        early_wish,
    input logic        bound_pick
);

  localparam int CW = 5;

  // configuration picked once
  logic cfg_msaa;

  always_ff @(posedge clk) cfg_msaa <= cfg_msaa;

  logic         od_rs_ready;
  logic [  3:0] od_state_free;
  logic [  7:0] od_grad_free;
  logic         od_sb_busy;
  logic         od_sb_any;
  logic         sh_req_valid;
  logic [  5:0] sh_req_tag;
  logic [ 11:0] sh_req_x;
  logic [ 11:0] sh_req_y;
  logic [ 15:0] sh_req_mask;
  logic [ 31:0] sh_req_handle;
  logic         sh_req_facing;
  logic         sh_req_late;
  logic         sh_ret_ready;
  logic         od_zt_valid;
  logic         od_zt_kind;
  logic [  7:0] od_zt_word;
  logic [  3:0] od_zt_mask;
  logic [ 95:0] od_zt_depth;
  logic [ 85:0] od_zt_zs;
  logic         od_zt_facing;
  logic [ 35:0] od_zt_tile;
  logic         od_ct_rd_valid;
  logic [  7:0] od_ct_rd_word;
  logic         od_ct_wr_valid;
  logic [  7:0] od_ct_wr_word;
  logic [127:0] od_ct_wr_data;
  logic [  3:0] od_ct_wr_lanes;
  logic         od_tok_valid;
  logic [ 19:0] od_tok_tile;
  logic         od_cnt_issued;
  logic         od_cnt_released;
  logic         od_cnt_stray;
  logic         od_err_late;

  // reset in the first clock; later resets only in the unbounded runs
  logic         init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q && FAIR != 0) assume (rst_n);
  end

  // items carry their allocation number
  logic [CW-1:0] alloc_count_q;
  wire           rs_fire = rs_od_valid && od_rs_ready;
  wire           rs_alloc = rs_fire && (rs_od_kind == 2'd0 || rs_od_kind == 2'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_count_q <= '0;
    else if (rs_alloc) alloc_count_q <= alloc_count_q + 1'b1;
  end

  wire  [  42:0] rs_od_zq = 43'(alloc_count_q);

  // Quads leave for the shaders and for release in allocation order, so a
  // quad is known by its number among quads.
  logic [CW-1:0] quad_count_q;
  logic [CW-1:0] quad_released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quad_count_q    <= '0;
      quad_released_q <= '0;
    end else begin
      if (rs_fire && rs_od_kind == 2'd0) quad_count_q <= quad_count_q + 1'b1;
      if (od_cnt_released) quad_released_q <= quad_released_q + 1'b1;
    end
  end

  // The solver may pick any quad as it is accepted, at any clock, and the
  // pick is timed until that quad is released.
  logic [CW-1:0] bound_number_q;
  logic          bound_open_q;
  logic [   7:0] bound_age_q;
  wire           bound_take = rs_fire && rs_od_kind == 2'd0 && bound_pick && !bound_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_open_q <= 1'b0;
      bound_age_q  <= '0;
    end else if (bound_take) begin
      bound_open_q   <= 1'b1;
      bound_number_q <= quad_count_q;
      bound_age_q    <= '0;
    end else if (bound_open_q) begin
      if (od_cnt_released && quad_released_q == bound_number_q) bound_open_q <= 1'b0;
      if (bound_age_q != 8'(BOUND)) bound_age_q <= bound_age_q + 1'b1;
    end
  end

  if (BOUND > 0) begin : g_bound
    a_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !bound_open_q || bound_age_q < 8'(BOUND));
  end

  wire  [19:0] rs_od_tile = {1'b1, rs_od_tile_low[18:CW], alloc_count_q};

  // items hold while stalled
  logic        stall_q;
  logic [ 1:0] kind_q;
  logic [11:0] x_q;
  logic [11:0] y_q;
  logic [15:0] mask_q;
  logic        late_q;

  always_ff @(posedge clk) begin
    stall_q <= rst_n && rs_od_valid && !od_rs_ready;
    kind_q  <= rs_od_kind;
    x_q     <= rs_od_x;
    y_q     <= rs_od_y;
    mask_q  <= rs_od_mask;
    late_q  <= rs_od_late;
  end

  always_comb begin
    if (rst_n && stall_q) begin
      assume (rs_od_valid && rs_od_kind == kind_q && rs_od_x == x_q && rs_od_y == y_q
              && rs_od_mask == mask_q && rs_od_late == late_q);
    end
  end

  // scoreboard position of the presented quad
  wire [7:0] rs_pos = cfg_msaa ? {2'b00, rs_od_y[3:1], rs_od_x[3:1]} : {rs_od_y[4:1], rs_od_x[4:1]};

  // The rasterizer counts a late quad when it decides, before the quad waits,
  // and a pending depth handover (a late tile end) at position 0.
  wire quad_inc = rst_n && rs_od_valid && rs_od_kind == 2'd0 && rs_od_late && !stall_q;
  wire hand_inc = rst_n && rs_od_valid && rs_od_kind == 2'd3 && rs_od_late && !stall_q;
  wire rs_sb_inc = quad_inc || hand_inc;
  wire [7:0] rs_sb_inc_pos = hand_inc ? 8'd0 : rs_pos;

  // watched position, queried on every clock
  logic [7:0] watch_pos;

  always_ff @(posedge clk) watch_pos <= watch_pos;

  // The scoreboard proof leaves out draw-state and gradient items, which
  // never enter the queue, to reach a deeper bound.
  always_comb begin
    if (LEGAL != 0 && rst_n && rs_od_valid) assume (rs_od_kind == 2'd0 || rs_od_kind == 2'd3);
  end

  // quads stay on the positions the cut-down scoreboard has
  always_comb begin
    assume (watch_pos < 8'(NPOS));
    if (rst_n && rs_od_valid && rs_od_kind == 2'd0) assume (rs_pos < 8'(NPOS));
  end

  // With HOLD a taken TEST may wait in a holding register for as long as
  // zo_hold_in says, as tn_tile keeps a release test on a pending block,
  // and the port is not ready meanwhile.
  logic       zo_held_q;
  logic [7:0] zo_held_word_q;
  wire        tl_zo_ready = zo_ready_in && !zo_held_q;
  wire        zt_accept = od_zt_valid && tl_zo_ready && od_zt_kind == 1'b0;
  wire        zo_hold = HOLD != 0 && zt_accept && zo_hold_in;
  wire        zo_leave = zo_held_q && !zo_hold_in;

  always_ff @(posedge clk) begin
    if (!rst_n) zo_held_q <= 1'b0;
    else if (zo_hold) zo_held_q <= 1'b1;
    else if (zo_leave) zo_held_q <= 1'b0;
    if (zo_hold) zo_held_word_q <= od_zt_word;
  end

  // the depth port answers four clocks after a test enters its pipeline
  logic [3:0] zo_pipe_q;
  logic [7:0] zo_word_q                                                    [4];
  wire        zo_enter = zt_accept && !zo_hold || zo_leave;

  always_ff @(posedge clk) begin
    if (!rst_n) zo_pipe_q <= '0;
    else zo_pipe_q <= {zo_pipe_q[2:0], zo_enter};
    zo_word_q[0] <= zo_leave ? zo_held_word_q : od_zt_word;
    for (int i = 1; i < 4; i++) zo_word_q[i] <= zo_word_q[i-1];
  end

  wire tl_zo_valid = zo_pipe_q[3];

  // a handover takes effect four clocks after acceptance, as in tn_tile
  logic [3:0] hand_pipe_q;
  wire        hand_accept = od_zt_valid && tl_zo_ready && od_zt_kind == 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) hand_pipe_q <= '0;
    else hand_pipe_q <= {hand_pipe_q[2:0], hand_accept};
  end

  // color reads answer two clocks later
  logic [1:0] ct_pipe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ct_pipe_q <= '0;
    else ct_pipe_q <= {ct_pipe_q[0], od_ct_rd_valid};
  end

  wire             tl_ct_rd_valid = ct_pipe_q[1];

  // Shader model: tags at the shaders and their age. The counters here stop
  // at the bound they are checked against, which keeps the solver's state
  // small.
  logic [NTAG-1:0] at_shader_q;
  logic [     7:0] shader_age_q                            [NTAG];
  wire             req_fire = sh_req_valid && sh_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_shader_q <= '0;
    end else begin
      if (sh_ret_valid && sh_ret_tag < 6'(NTAG)) at_shader_q[sh_ret_tag] <= 1'b0;
      if (req_fire) at_shader_q[sh_req_tag] <= 1'b1;
    end
    for (int t = 0; t < NTAG; t++) begin
      if (req_fire && sh_req_tag == 6'(t)) shader_age_q[t] <= '0;
      else if (shader_age_q[t] != 8'(LAT)) shader_age_q[t] <= shader_age_q[t] + 1'b1;
    end
  end

  // bounded environment
  logic [7:0] req_wait_q;
  logic [7:0] zo_wait_q;
  logic [7:0] tok_wait_q;

  always_ff @(posedge clk) begin
    req_wait_q <= !(sh_req_valid && !sh_req_ready) ? '0 : req_wait_q + 8'(req_wait_q != 8'(STALL));
    zo_wait_q  <= !(od_zt_valid && !tl_zo_ready) ? '0 : zo_wait_q + 8'(zo_wait_q != 8'(STALL));
    tok_wait_q <= !(od_tok_valid && !tl_tok_ready) ? '0 : tok_wait_q + 8'(tok_wait_q != 8'(STALL));
    if (!rst_n) begin
      req_wait_q <= '0;
      zo_wait_q  <= '0;
      tok_wait_q <= '0;
    end
  end

  always_comb begin
    if ((FAIR != 0 || LEGAL != 0) && rst_n) begin
      assume (!sh_ret_valid || (sh_ret_tag < 6'(NTAG) && at_shader_q[sh_ret_tag]));
    end
    if (FAIR != 0 && rst_n) begin
      assume (req_wait_q < 8'(STALL) || sh_req_ready);
      assume (zo_wait_q < 8'(STALL) || tl_zo_ready);
      assume (tok_wait_q < 8'(STALL) || tl_tok_ready);
      for (int t = 0; t < NTAG; t++) begin
        assume (!at_shader_q[t] || shader_age_q[t] < 8'(LAT) || (sh_ret_valid && sh_ret_tag == 6'(t)));
      end
    end
  end

  tn_order #(
      .NTAG(NTAG),
      .NSEQ(NSEQ),
      .NPOS(NPOS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_msaa       (cfg_msaa),
      .cfg_color_fmt  (2'd0),
      .cfg_depth_fmt  (1'b0),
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
      .rs_od_state    (256'd0),
      .rs_od_gx       (43'd0),
      .rs_od_gy       (43'd0),
      .rs_od_tile     (rs_od_tile),
      .od_state_free  (od_state_free),
      .od_grad_free   (od_grad_free),
      .rs_sb_inc      (rs_sb_inc),
      .rs_sb_inc_pos  (rs_sb_inc_pos),
      .rs_sb_query_pos(watch_pos),
      .od_sb_busy     (od_sb_busy),
      .od_sb_any      (od_sb_any),
      .tl_hand_done   (hand_pipe_q[3]),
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
      .sh_ret_color   (160'd0),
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
      .tl_ct_rd_data  (128'd0),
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

  // The first late quad at the watched position is followed from its decision
  // until its last depth answer, or until its return shows nothing left to
  // test. No second late quad at that position is decided meanwhile.
  logic late_open_q;
  logic late_done_q;
  logic [CW-1:0] late_number_q;
  logic [CW-1:0] req_count_q;
  logic late_tag_known_q;
  logic [5:0] late_tag_q;
  logic [15:0] late_mask_q;
  logic late_returned_q;
  logic [2:0] late_words_q;
  logic [2:0] late_answers_q;

  wire watch_inc = quad_inc && rs_pos == watch_pos;
  wire late_req = req_fire && late_open_q && !late_tag_known_q && req_count_q == late_number_q;
  wire late_ret = sh_ret_valid && late_open_q && late_tag_known_q && !late_returned_q
                && sh_ret_tag == late_tag_q;

  // live sample indices of the returned quad
  logic [3:0] live_index;
  logic [2:0] live_words;

  always_comb begin
    live_index = '0;
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < 4; s++) begin
        if (cfg_msaa ? (late_mask_q[4*p+s] && !sh_ret_discard[p]) : (s == 0 && late_mask_q[p] && !sh_ret_discard[p]))
          live_index[s] = 1'b1;
      end
    end
    live_words = 3'(live_index[0]) + 3'(live_index[1]) + 3'(live_index[2]) + 3'(live_index[3]);
  end

  wire answer_at_watch = tl_zo_valid && (cfg_msaa ? zo_word_q[3][5:0] == watch_pos[5:0] : zo_word_q[3] == watch_pos);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_count_q <= '0;
      late_open_q <= 1'b0;
      late_done_q <= 1'b0;
    end else begin
      if (req_fire) req_count_q <= req_count_q + 1'b1;
      if (watch_inc && !late_done_q && !late_open_q) begin
        late_open_q      <= 1'b1;
        late_done_q      <= 1'b1;
        late_number_q    <= quad_count_q;
        late_tag_known_q <= 1'b0;
        late_returned_q  <= 1'b0;
        late_mask_q      <= rs_od_mask;
        late_answers_q   <= '0;
      end
      if (late_req) begin
        late_tag_known_q <= 1'b1;
        late_tag_q       <= sh_req_tag;
      end
      if (late_ret) begin
        late_returned_q <= 1'b1;
        late_words_q    <= live_words;
        if (live_words == 0) late_open_q <= 1'b0;
      end
      if (late_open_q && late_returned_q && answer_at_watch) begin
        late_answers_q <= late_answers_q + 1'b1;
        if (late_answers_q + 1'b1 == late_words_q) late_open_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && late_open_q) assume (!watch_inc);
  end

  // An early depth write at the watched position is only allowed when the
  // scoreboard shows nothing pending there.
  wire early_write = rst_n && early_wish && !od_sb_busy;

  if (LEGAL != 0 && FAIR == 0) begin : g_early
    a_no_early_over_late :
    assert property (@(posedge clk) disable iff (!rst_n) !(early_write && late_open_q));
  end

endmodule
