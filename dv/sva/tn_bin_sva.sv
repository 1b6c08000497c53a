// Bound checker for tn_bin

// The checker samples rst_n in disable iff, which Verilator reports as a
// synchronous use of the design's asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module tn_bin_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         su_bin_valid,
    input wire         bn_su_ready,
    input wire [  1:0] su_bin_kind,
    input wire [  1:0] su_bin_slot,
    input wire         bn_lst_valid,
    input wire         ls_bn_ready,
    input wire [  1:0] bn_lst_kind,
    input wire [  1:0] bn_lst_slot,
    input wire [ 15:0] bn_lst_tile,
    input wire [ 16:0] bn_lst_ntiles,
    input wire         bn_out_push,
    input wire         bn_out_in_ready,
    input wire         bn_pend_valid,
    input wire         bn_pend_taken,
    input wire         bn_pend_keep,
    input wire [511:0] bn_lst_record,
    input wire [  2:0] bn_state_s0,
    input wire [ 63:0] bn_mask_s0,
    input wire [  5:0] bn_bx_s0,
    input wire [  1:0] bn_sub_s0
);

  localparam [1:0] KIND_REC = 2'd0;
  localparam [1:0] KIND_APPEND = 2'd1;
  localparam [1:0] KIND_END = 2'd2;
  localparam [1:0] KIND_EOF = 2'd3;

  localparam [2:0] WK_TILE = 3'd4;

  // the passing blocks of a block row are contiguous, so the tile walk
  // never enters a block that failed its test
  a_block_row_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_state_s0 == WK_TILE && bn_sub_s0 == 2'd0 |-> bn_mask_s0[bn_bx_s0]);

  // setup side holds its item
  a_su_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      su_bin_valid && !bn_su_ready |=> su_bin_valid && $stable(
      su_bin_kind
  ) && $stable(
      su_bin_slot
  ));

  // list side holds its item
  a_lst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && !ls_bn_ready |=> bn_lst_valid && $stable(
      bn_lst_kind
  ) && $stable(
      bn_lst_slot
  ) && $stable(
      bn_lst_tile
  ));

  a_lst_ntiles_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && !ls_bn_ready && bn_lst_kind == KIND_REC |=> $stable(
      bn_lst_ntiles
  ));

  // a large triangle's record holds until its TRI_END leaves
  a_keep_record :
  assert property (@(posedge clk) disable iff (!rst_n) bn_pend_keep && $past(
      bn_pend_keep
  ) |-> $stable(
      bn_lst_record
  ));

  a_keep_blocks_setup :
  assert property (@(posedge clk) disable iff (!rst_n) bn_pend_keep |-> !bn_su_ready);

  // the record and tile count of a REC hold from the clock before it is offered
  a_rec_ntiles_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && bn_lst_kind == KIND_REC |-> $stable(
      bn_lst_ntiles
  ));

  // the credit check never overfills the output FIFO
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bn_out_push |-> bn_out_in_ready);

  // a REC at the output still has its record in the pending register
  a_rec_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && bn_lst_kind == KIND_REC |-> bn_pend_valid && bn_pend_taken);

  // item grammar: REC, APPEND*, TRI_END, and EOF between triangles
  reg        in_triangle;
  reg [16:0] appends;
  reg [16:0] box_tiles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_triangle <= 1'b0;
      appends     <= 17'd0;
      box_tiles   <= 17'd0;
    end else if (bn_lst_valid && ls_bn_ready) begin
      case (bn_lst_kind)
        KIND_REC: begin
          in_triangle <= 1'b1;
          appends     <= 17'd0;
          box_tiles   <= bn_lst_ntiles;
        end
        KIND_APPEND: appends <= appends + 17'd1;
        KIND_END: in_triangle <= 1'b0;
        default: in_triangle <= 1'b0;
      endcase
    end
  end

  a_rec_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && (bn_lst_kind == KIND_REC || bn_lst_kind == KIND_EOF) |-> !in_triangle);

  a_append_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && (bn_lst_kind == KIND_APPEND || bn_lst_kind == KIND_END) |-> in_triangle);

  a_append_in_box :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && bn_lst_kind == KIND_APPEND |-> appends < box_tiles);

  // appends leave in raster order
  reg [15:0] last_tile;
  always @(posedge clk) begin
    if (bn_lst_valid && ls_bn_ready && bn_lst_kind == KIND_APPEND) last_tile <= bn_lst_tile;
  end

  a_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bn_lst_valid && bn_lst_kind == KIND_APPEND && appends != 17'd0 |-> bn_lst_tile > last_tile);

  c_block_walk :
  cover property (@(posedge clk) disable iff (!rst_n) bn_state_s0 == 3'd3);

endmodule

bind tn_bin tn_bin_sva u_sva (.*);
