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
    input logic         wk_lst_r_ready,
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

  // item order: markers pair up, tiles come in raster order
  logic        in_tile;
  logic [19:0] open_desc;
  logic [ 7:0] next_tx;
  logic [ 7:0] next_ty;
  logic [ 1:0] mode;
  wire         fire = wk_rs_valid && rs_wk_ready;
  wire  [19:0] desc = wk_rs_data[19:0];
  wire         begin_item = fire && (wk_rs_kind == TILE_BEGIN);
  wire         end_item = fire && (wk_rs_kind == TILE_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile   <= 1'b0;
      open_desc <= '0;
      next_tx   <= '0;
      next_ty   <= '0;
      mode      <= '0;
    end else if (ax_render_start) begin
      in_tile <= 1'b0;
      next_tx <= '0;
      next_ty <= '0;
      mode    <= ax_render_mode;
    end else begin
      if (begin_item) begin
        in_tile   <= 1'b1;
        open_desc <= desc;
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
  a_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
    begin_item |-> desc[7:0] == next_tx && desc[15:8] == next_ty);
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

bind tn_walk tn_walk_sva u_sva (.*);
bind tn_walk_fifo tn_walk_fifo_sva u_fifo_sva (.*);
