// tn_list proof: no granule handed out twice in a pass, records and chunks apart

module fv_list_check (
    input logic        clk,
    input logic        rst_n,
    input logic        ax_bin_start,
    input logic        ax_bin_resume,
    input logic        ls_binning,
    input logic        declare_overflow,
    input logic        rec_take,
    input logic        lt_alloc,
    input logic        draw_alloc,
    input logic [23:0] ls_rec_next,
    input logic [23:0] ls_top,
    input logic [23:0] top_less_one,
    input logic [23:0] draw_granule
);

  // granules taken this clock
  wire         take_rec = rec_take;
  wire         take_chunk = lt_alloc;
  wire         take_draw = draw_alloc;

  // The watched granule is free at the start of a pass and taken once. A
  // resume after an overflow starts a new pass on an empty pool.
  wire         pass_start = ax_bin_start || ax_bin_resume;
  logic [23:0] watch_granule;
  logic        watch_taken_q;

  always_ff @(posedge clk) watch_granule <= watch_granule;

  wire [1:0] watch_hits = 2'(take_rec && ls_rec_next == watch_granule)
                        + 2'(take_chunk && top_less_one == watch_granule)
                        + 2'(take_draw && draw_granule == watch_granule);

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) watch_taken_q <= 1'b0;
    else if (watch_hits != 2'd0) watch_taken_q <= 1'b1;
  end

  a_granule_once :
  assert property (@(posedge clk) disable iff (!rst_n || pass_start)
      watch_hits == 2'd0 || (watch_hits == 2'd1 && !watch_taken_q));

  // a chunk and a draw-state record in one clock take two granules
  a_chunk_draw_apart :
  assert property (@(posedge clk) disable iff (!rst_n || pass_start)
      !(take_chunk && take_draw) || draw_granule != top_less_one);

  // records stay below the top region
  a_regions_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !ls_binning || ls_rec_next <= ls_top);
  a_record_below_top :
  assert property (@(posedge clk) disable iff (!rst_n || pass_start)
      !take_rec || ls_rec_next < ls_top - 24'(take_chunk) - 24'(take_draw));

  // a real chunk after two records, so the proof depth reaches allocation
  c_chunk_and_record :
  cover property (@(posedge clk) disable iff (!rst_n || pass_start)
      take_chunk && ls_rec_next >= 24'd2);

  c_overflow_declared :
  cover property (@(posedge clk) disable iff (!rst_n || pass_start) declare_overflow);

endmodule

bind tn_list fv_list_check u_check (.*);

module fv_list #(
    // granules in the pool, at least the reserve of 96 plus 6
    parameter int POOL = 102
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_bin_resume,
    input logic         bn_lst_valid,
    input logic [  1:0] bn_lst_kind,
    input logic [511:0] bn_lst_record,
    input logic [  1:0] bn_lst_slot,
    input logic [ 15:0] bn_lst_tile,
    input logic [ 16:0] bn_lst_ntiles,
    input logic         su_probe_valid,
    input logic [ 15:0] su_probe_tile,
    input logic         su_slot_load,
    input logic [  1:0] su_slot_load_idx,
    input logic [255:0] su_slot_state,
    input logic         ax_ls_ar_ready,
    input logic         ax_ls_r_valid,
    input logic [127:0] ax_ls_r_data,
    input logic [  1:0] ax_ls_r_resp,
    input logic         ax_ls_aw_ready,
    input logic         ax_ls_w_ready,
    input logic         ax_ls_b_valid,
    input logic [  1:0] ax_ls_b_resp
);

  // 16 tiles, so the table takes two granules
  localparam logic [16:0] TILES = 17'd16;
  localparam logic [31:0] PB_SIZE = 32'((POOL + 2) * 64);

  logic         ls_bn_ready;
  logic         ls_probe_ready;
  logic [  1:0] ls_slot_sel;
  logic         ls_slot_release;
  logic [  1:0] ls_slot_release_idx;
  logic         ls_ar_valid;
  logic [ 31:0] ls_ar_addr;
  logic [  7:0] ls_ar_len;
  logic         ls_r_ready;
  logic         ls_aw_valid;
  logic [ 31:0] ls_aw_addr;
  logic [  7:0] ls_aw_len;
  logic         ls_w_valid;
  logic [127:0] ls_w_data;
  logic [ 15:0] ls_w_strb;
  logic         ls_w_last;
  logic         ls_b_ready;
  logic         ls_bin_done;
  logic         ls_overflow;
  logic         ls_bn_keep;
  logic [ 23:0] ls_rec_count;
  logic [ 23:0] ls_top_granule;
  logic         ls_cnt_binned;

  // Reset, then one pass started three clocks later. The admission limit is
  // registered twice from the pool size, so an earlier start opens the pass
  // with no room.
  logic         init_q = 1'b1;
  logic [  1:0] wait_q;
  logic         started_q;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q    <= 2'd0;
      started_q <= 1'b0;
    end else if (wait_q != 2'd2) begin
      wait_q <= wait_q + 2'd1;
    end else begin
      started_q <= 1'b1;
    end
  end

  wire ax_bin_start = rst_n && wait_q == 2'd2 && !started_q;

  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // binner items: REC, APPENDs, TRI_END, and EOF once
  logic        in_tri_q;
  logic        eof_q;
  logic        stall_q;
  logic [ 1:0] kind_q;
  logic [ 1:0] slot_q;
  logic [15:0] tile_q;
  logic [16:0] ntiles_q;
  logic [16:0] tri_ntiles_q;
  logic [16:0] appends_q;
  logic        appended_q;
  logic [15:0] last_tile_q;
  wire         bn_fire = bn_lst_valid && ls_bn_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tri_q   <= 1'b0;
      eof_q      <= 1'b0;
      stall_q    <= 1'b0;
      appends_q  <= '0;
      appended_q <= 1'b0;
    end else begin
      if (bn_fire && bn_lst_kind == 2'd0) begin
        in_tri_q   <= 1'b1;
        appends_q  <= '0;
        appended_q <= 1'b0;
      end
      if (bn_fire && bn_lst_kind == 2'd1) begin
        appends_q  <= appends_q + 17'd1;
        appended_q <= 1'b1;
      end
      if (bn_fire && bn_lst_kind == 2'd2) in_tri_q <= 1'b0;
      if (bn_fire && bn_lst_kind == 2'd3) eof_q <= 1'b1;
      stall_q <= bn_lst_valid && !ls_bn_ready;
    end
    kind_q   <= bn_lst_kind;
    slot_q   <= bn_lst_slot;
    tile_q   <= bn_lst_tile;
    ntiles_q <= bn_lst_ntiles;
    if (bn_fire && bn_lst_kind == 2'd0) tri_ntiles_q <= bn_lst_ntiles;
    if (bn_fire && bn_lst_kind == 2'd1) last_tile_q <= bn_lst_tile;
  end

  // The tile count of a REC must be on the port a clock early, because the
  // admission flags are registered from it.
  always_comb begin
    if (rst_n && bn_lst_valid) begin
      assume (!eof_q && started_q);
      assume (bn_lst_tile < 16'(TILES));
      if (in_tri_q)
        assume (bn_lst_kind == 2'd1 || bn_lst_kind == 2'd2);
        else assume (bn_lst_kind == 2'd0 || bn_lst_kind == 2'd3);
      if (bn_lst_kind == 2'd0) begin
        assume (bn_lst_ntiles != 17'd0 && bn_lst_ntiles <= TILES);
        assume (bn_lst_ntiles == ntiles_q);
      end
      if (in_tri_q && bn_lst_kind == 2'd1) begin
        assume (appends_q < tri_ntiles_q);
        assume (!appended_q || bn_lst_tile > last_tile_q);
      end
    end
    if (rst_n && stall_q) begin
      assume (bn_lst_valid && bn_lst_kind == kind_q && bn_lst_slot == slot_q && bn_lst_tile == tile_q);
    end
    if (rst_n && su_probe_valid) assume (su_probe_tile < 16'(TILES));
  end

  // resume only after an overflow, as the partial render ends
  logic suspended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) suspended_q <= 1'b0;
    else if (ls_overflow) suspended_q <= 1'b1;
    else if (ax_bin_resume) suspended_q <= 1'b0;
  end

  always_comb begin
    if (!rst_n || !suspended_q) assume (!ax_bin_resume);
  end

  // memory: single-beat reads answered in order, writes answered after their data
  logic [3:0] reads_out_q;
  logic [3:0] bursts_q;
  logic [3:0] lasts_q;

  wire ar_fire = ls_ar_valid && ax_ls_ar_ready;
  wire r_fire = ax_ls_r_valid && ls_r_ready;
  wire aw_fire = ls_aw_valid && ax_ls_aw_ready;
  wire w_last_fire = ls_w_valid && ax_ls_w_ready && ls_w_last;
  wire b_fire = ax_ls_b_valid && ls_b_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out_q <= '0;
      bursts_q    <= '0;
      lasts_q     <= '0;
    end else begin
      reads_out_q <= reads_out_q + 4'(ar_fire) - 4'(r_fire);
      bursts_q    <= bursts_q + 4'(aw_fire) - 4'(b_fire);
      lasts_q     <= lasts_q + 4'(w_last_fire) - 4'(b_fire);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!ax_ls_r_valid || reads_out_q != 0);
      assume (!ax_ls_b_valid || (bursts_q != 0 && lasts_q != 0));
    end
  end

  tn_list u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_pb_base        (32'h0010_0000),
      .cfg_pb_size        (PB_SIZE),
      .cfg_tile_count     (TILES),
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
      .ax_ls_r_last       (1'b1),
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

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) ls_overflow);

endmodule
