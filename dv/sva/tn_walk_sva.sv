// Bound checker for tn_walk

module tn_walk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] cfg_tiles_x_m1,
    input logic [  7:0] cfg_tiles_y_m1,
    input logic         ax_render_start,
    input logic [  1:0] ax_render_mode,
    input logic         wk_lst_ar_valid,
    input logic         ax_wkl_ar_ready,
    input logic [ 31:0] wk_lst_ar_addr,
    input logic [  7:0] wk_lst_ar_len,
    input logic         ax_wkl_r_valid,
    input logic         wk_lst_r_ready,
    input logic [127:0] ax_wkl_r_data,
    input logic [  1:0] ax_wkl_r_resp,
    input logic         ax_wkl_r_last,
    input logic [ 31:0] wk_pb_base_q,
    input logic [ 31:0] wk_pool_base_s3,
    input logic         wk_rec_ar_valid,
    input logic         ax_wkr_ar_ready,
    input logic [ 31:0] wk_rec_ar_addr,
    input logic [  7:0] wk_rec_ar_len,
    input logic         wk_rec_r_ready,
    input logic         wk_rs_valid,
    input logic         rs_wk_ready,
    input logic [  1:0] wk_rs_kind,
    input logic [511:0] wk_rs_data
);

  localparam logic [1:0] TILE_BEGIN = 2'd0;
  localparam logic [1:0] TILE_END = 2'd3;
  localparam int DESC_W = 36;

  // nothing is offered in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !wk_rs_valid && !wk_lst_ar_valid && !wk_rec_ar_valid && !wk_lst_r_ready &&
               !wk_rec_r_ready);

  // read data is always taken
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> wk_lst_r_ready && wk_rec_r_ready);

  // handshakes hold
  a_rs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_rs_valid && !rs_wk_ready |=> wk_rs_valid && $stable(
      wk_rs_kind
  ) && $stable(
      wk_rs_data
  ));
  a_lst_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_lst_ar_valid && !ax_wkl_ar_ready |=>
      wk_lst_ar_valid && $stable(
      wk_lst_ar_addr
  ) && $stable(
      wk_lst_ar_len
  ));
  a_rec_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_rec_ar_valid && !ax_wkr_ar_ready |=>
      wk_rec_ar_valid && $stable(
      wk_rec_ar_addr
  ) && $stable(
      wk_rec_ar_len
  ));

  // burst rules
  function automatic logic burst_ok(logic [31:0] addr, logic [7:0] len);
    return (addr[3:0] == 4'd0) && (len < 8'd16) && ({1'b0, addr[11:4]} + {1'b0, len} < 9'd256);
  endfunction

  a_lst_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wk_lst_ar_valid |-> burst_ok(
      wk_lst_ar_addr, wk_lst_ar_len
  ));
  a_rec_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wk_rec_ar_valid |-> burst_ok(
      wk_rec_ar_addr, wk_rec_ar_len
  ));

  // Tile-table beats seen on the list port. Bursts answer in order on the
  // one ID, so a queue of the bursts' first table beats (or a chunk mark)
  // follows the responses.
  localparam int MAX_TILES = 65536;
  localparam logic [16:0] CHUNK_MARK = '1;

  logic        table_read [MAX_TILES];
  logic        table_full [MAX_TILES];
  logic [16:0] burst_q    [$];
  logic [16:0] beat_at;
  wire         lst_ar_fire = wk_lst_ar_valid && ax_wkl_ar_ready;
  wire         lst_r_fire = ax_wkl_r_valid && wk_lst_r_ready;
  wire  [31:0] table_offset = wk_lst_ar_addr - wk_pb_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q.delete();
      beat_at <= '0;
    end else begin
      if (lst_ar_fire) begin
        burst_q.push_back((wk_lst_ar_addr < wk_pool_base_s3) ? {1'b0, table_offset[19:4]} : CHUNK_MARK);
      end
      if (lst_r_fire && burst_q.size() != 0 && burst_q[0] != CHUNK_MARK) begin
        for (int half = 0; half < 2; half++) begin
          table_read[2*(burst_q[0]+beat_at)+half] <= 1'b1;
          table_full[2*(burst_q[0]+beat_at)+half] <= ax_wkl_r_data[64*half+31] && !ax_wkl_r_resp[1];
        end
      end
      if (lst_r_fire && burst_q.size() != 0) begin
        beat_at <= ax_wkl_r_last ? '0 : beat_at + 17'd1;
        if (ax_wkl_r_last) void'(burst_q.pop_front());
      end
      if (ax_render_start) begin
        for (int tile = 0; tile < MAX_TILES; tile++) table_read[tile] <= 1'b0;
      end
    end
  end

  // item order: markers pair up, tiles come in raster order
  logic        in_tile;
  logic [DESC_W-1:0] open_desc;
  logic [15:0] named_next;
  logic [ 7:0] next_tx;
  logic [ 7:0] next_ty;
  logic [ 1:0] mode;
  logic        last_done;
  logic        any_render;
  logic        skipped_ok;
  wire         fire = wk_rs_valid && rs_wk_ready;
  wire  [DESC_W-1:0] desc = wk_rs_data[DESC_W-1:0];
  wire         begin_item = fire && (wk_rs_kind == TILE_BEGIN);
  wire         end_item = fire && (wk_rs_kind == TILE_END);
  wire         later_partial = mode == 2'b11;
  wire  [16:0] tiles_x = {9'd0, cfg_tiles_x_m1} + 17'd1;
  wire  [16:0] desc_index = {9'd0, desc[15:8]} * tiles_x + {9'd0, desc[7:0]};
  wire  [16:0] next_index = {9'd0, next_ty} * tiles_x + {9'd0, next_tx};

  // every tile passed over was read and found empty
  always_comb begin
    skipped_ok = 1'b1;
    if (begin_item && later_partial) begin
      for (int tile = int'(next_index); tile < int'(desc_index); tile++) begin
        skipped_ok &= table_read[tile] && !table_full[tile];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile    <= 1'b0;
      open_desc  <= '0;
      named_next <= '0;
      next_tx    <= '0;
      next_ty    <= '0;
      mode       <= '0;
      last_done  <= 1'b0;
      any_render <= 1'b0;
    end else if (ax_render_start) begin
      in_tile    <= 1'b0;
      next_tx    <= '0;
      next_ty    <= '0;
      mode       <= ax_render_mode;
      last_done  <= 1'b0;
      any_render <= 1'b1;
    end else begin
      if (begin_item) begin
        in_tile    <= 1'b1;
        open_desc  <= desc;
        named_next <= desc[35:20];
        if (desc[7:0] == cfg_tiles_x_m1) begin
          next_tx <= '0;
          next_ty <= desc[15:8] + 8'd1;
        end else begin
          next_tx <= desc[7:0] + 8'd1;
          next_ty <= desc[15:8];
        end
      end
      if (end_item) begin
        in_tile <= 1'b0;
        if (desc[16]) last_done <= 1'b1;
      end
    end
  end

  a_begin_outside :
  assert property (@(posedge clk) disable iff (!rst_n) begin_item |-> !in_tile);
  a_items_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && (wk_rs_kind != TILE_BEGIN) |-> in_tile);
  a_end_matches :
  assert property (@(posedge clk) disable iff (!rst_n) end_item |-> desc == open_desc);

  // Every render visits tile (0, 0) first and ends with the last tile. Only a
  // later partial render passes over tiles, and only over empty ones, and it
  // sends no marker for an empty tile other than those two.
  a_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && !later_partial |-> desc[7:0] == next_tx && desc[15:8] == next_ty);
  a_first_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && next_tx == 8'd0 && next_ty == 8'd0 |-> desc[15:0] == 16'd0);
  a_skip_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && later_partial |-> desc_index >= next_index);
  a_skip_empty :
  assert property (@(posedge clk) disable iff (!rst_n) begin_item && later_partial |-> skipped_ok);
  a_visit_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && later_partial && desc[15:0] != 16'd0 && !desc[16] |->
      table_read[desc_index] && table_full[desc_index]);
  a_last_visited :
  assert property (@(posedge clk) disable iff (!rst_n)
    ax_render_start && any_render |-> last_done && !in_tile);
  // Each marker names the tile visited after it, and the last tile names itself.
  a_next_named :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && !(next_tx == 8'd0 && next_ty == 8'd0) |-> desc[15:0] == named_next);
  a_last_names_itself :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item && desc[16] |-> desc[35:20] == desc[15:0]);
  a_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item |-> desc[16] == (desc[7:0] == cfg_tiles_x_m1 && desc[15:8] == cfg_tiles_y_m1));
  a_mode_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item |-> desc[17] == mode[1] && desc[18] == mode[0]);
  a_render_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ax_render_start |-> !in_tile);

  c_empty_tile :
  cover property (@(posedge clk) disable iff (!rst_n) begin_item && desc[19]);
  c_last_tile :
  cover property (@(posedge clk) disable iff (!rst_n) end_item && desc[16]);
  c_tile_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
    begin_item && later_partial && desc_index > next_index);
  c_empty_ends_partial :
  cover property (@(posedge clk) disable iff (!rst_n) begin_item && later_partial && desc[19] && desc[16]);

endmodule

// Bound checker for the walker's flop FIFOs
module tn_walk_fifo_sva (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

endmodule

// Bound checker for the walker front end: chunk slots, decoder and bounds
module tn_walk_list_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        wk_start,
    input logic [23:0] wk_pool_gran,
    input logic [23:0] wk_top_gran,
    input logic [ 2:0] wk_cf_q,
    input logic [ 2:0] wk_dc_q,
    input logic [16:0] wk_cf_tile_q,
    input logic [16:0] wk_dc_tile_q,
    input logic [23:0] wk_cf_gran_q,
    input logic [23:0] wk_chain_q,
    input logic [23:0] wk_chain_limit_q,
    input logic        wk_load_ck,
    input logic [ 1:0] wk_ck_valid_q,
    input logic [ 1:0] wk_ck_done_q,
    input logic        wk_ck_wr_q,
    input logic        wk_fill_beat,
    input logic        wk_fill_slot_q,
    input logic        wk_head_valid,
    input logic        wk_chunk_discard,
    input logic        wk_dec_bad,
    input logic        wk_cmd_valid,
    input logic        wk_cmd_ready,
    input logic [ 1:0] wk_cmd_kind,
    input logic [35:0] wk_cmd_data,
    input logic        wk_err_pointer,
    input logic        wk_err_chain,
    input logic        wk_err_entry
);

  localparam logic [2:0] CF_REQ = 3'd3;
  localparam logic [2:0] DC_DECODE = 3'd3;

  // chunk slots
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) wk_load_ck |-> !wk_ck_valid_q[wk_ck_wr_q]);
  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_fill_beat |-> wk_ck_valid_q[wk_fill_slot_q] && !wk_ck_done_q[wk_fill_slot_q]);
  a_decode_done :
  assert property (@(posedge clk) disable iff (!rst_n) wk_dc_q == DC_DECODE |-> wk_head_valid);

  // A list cut short by a bad entry lets the decoder close its tile while the
  // fetcher still waits for that tile's last chunk, so it may lead by one.
  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n || wk_start)
    {1'b0, wk_dc_tile_q} <= {1'b0, wk_cf_tile_q} + 18'd1);

  // bounds and chain limit on every chunk read
  a_chunk_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_load_ck |-> wk_cf_gran_q >= wk_top_gran && wk_cf_gran_q < wk_pool_gran);
  a_chain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_cf_q == CF_REQ |-> wk_chain_q <= wk_chain_limit_q);

  // commands hold while stalled
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || wk_start)
    wk_cmd_valid && !wk_cmd_ready |=> wk_cmd_valid && $stable(
      wk_cmd_kind
  ) && $stable(
      wk_cmd_data
  ));

  // one error pulse at a time
  a_err_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wk_err_pointer, wk_err_chain, wk_err_entry}
  ));

  c_prefetch_next_tile :
  cover property (@(posedge clk) disable iff (!rst_n) wk_load_ck && wk_cf_tile_q != wk_dc_tile_q);
  c_chunk_discard :
  cover property (@(posedge clk) disable iff (!rst_n) wk_chunk_discard);
  c_abort_same_tile :
  cover property (@(posedge clk) disable iff (!rst_n) wk_dec_bad && wk_cf_tile_q == wk_dc_tile_q);

endmodule

// Bound checker for the walker back end: record ring, state lines and output stage
module tn_walk_fetch_sva #(
    parameter int NSLOT  = 60,
    parameter int SLOT_W = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            wk_start,
    input logic [SLOT_W:0] wk_resv_q,
    input logic [SLOT_W:0] wk_wr_q,
    input logic [SLOT_W:0] wk_rd_q,
    input logic            wk_rc_beat,
    input logic            wk_st_beat,
    input logic            wk_st_beat_q,
    input logic            wk_rc_done,
    input logic [     3:0] wk_wr_lane_q,
    input logic [     3:0] wk_lane_wr,
    input logic [SLOT_W-1:0] wk_ram_wr_addr,
    input logic [SLOT_W-1:0] wk_ram_rd_addr,
    input logic            wk_ram_rd,
    input logic [   511:0] wk_ram_rd_data,
    input logic            wk_st_miss,
    input logic            wk_victim_any,
    input logic            wk_slot_avail,
    input logic            wk_is_mark,
    input logic [     1:0] wk_oq_kind,
    input logic            wk_read_state,
    input logic            wk_read_prim,
    input logic            wk_drop_state,
    input logic            wk_drop_prim,
    input logic            wk_run_last,
    input logic            wk_m_load,
    input logic            wk_slot_take,
    input logic            wk_st_done,
    input logic            wk_oq_pop,
    input logic            wk_mv_q,
    input logic            wk_rv_q,
    input logic            wk_show_m,
    input logic            wk_show_r,
    input logic            wk_rs_valid,
    input logic            rs_wk_ready,
    input logic [     1:0] wk_rs_kind,
    input logic [   511:0] wk_rs_data
);

  localparam logic [1:0] STATE = 2'd1;
  localparam logic [1:0] PRIM = 2'd2;

  wire [SLOT_W:0] filled = (wk_wr_q[SLOT_W] == wk_rd_q[SLOT_W]) ?
      wk_wr_q[SLOT_W-1:0] - wk_rd_q[SLOT_W-1:0] :
      NSLOT[SLOT_W:0] + wk_wr_q[SLOT_W-1:0] - wk_rd_q[SLOT_W-1:0];
  wire            fire = wk_rs_valid && rs_wk_ready;
  wire            r_free = !wk_rv_q || (wk_show_r && rs_wk_ready);

  // the ring and the four state lines share the RAM rows
  initial assert (NSLOT + 4 <= (1 << SLOT_W));

  // reservations cover every slot in flight or filled
  a_resv_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wk_resv_q <= NSLOT);
  a_filled_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= wk_resv_q);
  a_beat_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) wk_rc_beat |-> filled < wk_resv_q);

  // a RAM row is never read in the clock it is written
  a_no_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_ram_rd && (wk_lane_wr != 4'd0) |-> wk_ram_rd_addr != wk_ram_wr_addr);

  // the RAM read register keeps an item that is not taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || wk_start)
    wk_rv_q && !wk_ram_rd |=> $stable(
      wk_ram_rd_data
  ));
  a_miss_victim :
  assert property (@(posedge clk) disable iff (!rst_n) wk_st_miss |-> wk_victim_any);

  // one lane RAM per beat: records in beat order, states in lanes 0 and 1
  a_lane_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(wk_wr_lane_q));
  a_lane_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_lane_wr == (wk_rc_beat ? wk_wr_lane_q : !wk_st_beat ? 4'd0 : wk_st_beat_q ? 4'd2 : 4'd1));
  a_slot_done :
  assert property (@(posedge clk) disable iff (!rst_n) wk_rc_done |-> wk_lane_wr[3]);
  a_state_row :
  assert property (@(posedge clk) disable iff (!rst_n) wk_st_beat |-> wk_ram_wr_addr >= NSLOT);
  a_record_row :
  assert property (@(posedge clk) disable iff (!rst_n) wk_rc_beat |-> wk_ram_wr_addr < NSLOT);

  // the decisions split around rs_wk_ready equal their plain forms
  a_split_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_m_load == (wk_is_mark && (!wk_mv_q || (wk_show_m && rs_wk_ready))));
  a_split_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_ram_rd == ((wk_read_state || wk_read_prim) && r_free));
  a_split_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_slot_take == (wk_drop_prim || (wk_read_prim && r_free)));
  a_split_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_st_done == (wk_drop_state || (wk_read_state && r_free)));
  a_split_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_oq_pop == (wk_m_load || wk_st_done || (wk_slot_take && wk_run_last)));
  a_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wk_slot_take |-> wk_slot_avail);

  // Items leave in the order they were staged, whichever register holds them.
  logic [1:0] staged_kind[2];
  logic [1:0] staged_count;
  logic       stage_push;
  logic [1:0] stage_kind;

  always_comb begin
    stage_push = wk_m_load || wk_ram_rd;
    stage_kind = wk_m_load ? wk_oq_kind : wk_read_prim ? PRIM : STATE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_count <= '0;
    end else if (wk_start) begin
      staged_count <= '0;
    end else begin
      case ({
        fire, stage_push
      })
        2'b01: begin
          staged_kind[staged_count[0]] <= stage_kind;
          staged_count <= staged_count + 2'd1;
        end
        2'b10: begin
          staged_kind[0] <= staged_kind[1];
          staged_count   <= staged_count - 2'd1;
        end
        2'b11: begin
          if (staged_count == 2'd1) staged_kind[0] <= stage_kind;
          else begin
            staged_kind[0] <= staged_kind[1];
            staged_kind[1] <= stage_kind;
          end
        end
        default: ;
      endcase
    end
  end

  a_stage_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(wk_m_load && wk_ram_rd));
  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n || wk_start)
    staged_count == {1'b0, wk_mv_q} + {1'b0, wk_rv_q});
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n || wk_start)
    wk_rs_valid |-> staged_count != 2'd0 && wk_rs_kind == staged_kind[0]);
  a_show_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_rs_valid == (wk_show_m || wk_show_r) && !(wk_show_m && wk_show_r));

  // unused bits of markers and states are zero
  a_marker_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_rs_valid && wk_show_m |-> wk_rs_data[511:36] == '0);
  a_state_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_rs_valid && wk_rs_kind == STATE |-> wk_rs_data[511:256] == '0);

  c_prim_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    fire && wk_rs_kind == PRIM ##1 fire && wk_rs_kind == PRIM);
  c_state_then_prim :
  cover property (@(posedge clk) disable iff (!rst_n)
    fire && wk_rs_kind == STATE ##1 fire && wk_rs_kind == PRIM);
  c_both_held :
  cover property (@(posedge clk) disable iff (!rst_n) wk_mv_q && wk_rv_q);
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) filled == NSLOT);

endmodule

bind tn_walk tn_walk_sva u_sva (.*);
bind tn_walk_fifo tn_walk_fifo_sva u_fifo_sva (.*);
bind tn_walk_list tn_walk_list_sva u_list_sva (.*);
bind tn_walk_fetch tn_walk_fetch_sva #(
    .NSLOT (NSLOT),
    .SLOT_W(SLOT_W)
) u_fetch_sva (.*);
