// Release step of tn_order, also the release_step task of dv/formal/order.sby

// The checker samples rst_n in disable iff, which Verilator reports as a
// synchronous use of the design's asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module tn_order_formal_sva #(
    parameter integer NSEQ = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [        NSEQ-1:0] ready_q,
    input logic [$clog2(NSEQ)-1:0] head_idx,
    input logic                    queue_empty,
    input logic                    r0_fire,
    input logic                    od_zt_valid,
    input logic                    tl_zo_ready,
    input logic                    od_tok_valid,
    input logic                    tl_tok_ready,
    input logic                    tl_zo_held
);

  // A ready head leaves within STEP clocks, not counting clocks in which the
  // depth or token port holds the release back end, or in which tn_tile
  // holds a depth test it has taken (tl_zo_held) until its block is no
  // longer pending.
  localparam int STEP = 20;

  logic [7:0] head_wait_q;
  wire        head_ready = !queue_empty && ready_q[head_idx];
  wire        stall = od_zt_valid && !tl_zo_ready || od_tok_valid && !tl_tok_ready || tl_zo_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait_q <= '0;
    else if (!head_ready || r0_fire) head_wait_q <= '0;
    else if (!stall && head_wait_q != 8'hFF) head_wait_q <= head_wait_q + 1'b1;
  end

  a_release_step :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_q < 8'(STEP))
  else $error("ready head entry waited %0d unstalled clocks", head_wait_q);

  cover property (@(posedge clk) disable iff (!rst_n) head_wait_q == 8'(STEP - 1));

endmodule
/* verilator lint_on SYNCASYNCNET */

// The harness models tn_tile's holding register in the proof. In the block
// it is the release test that tn_tile_depth holds on a pending block.
`ifdef FORMAL
bind tn_order tn_order_formal_sva #(.NSEQ(NSEQ)) u_formal_sva (
    .*,
    .tl_zo_held(fv_order.zo_held_q)
);
`else
bind tn_order tn_order_formal_sva #(.NSEQ(NSEQ)) u_formal_sva (
    .*,
    .tl_zo_held(tn_top.u_tile.u_depth.order_held_q && tn_top.u_tile.u_depth.order_wait)
);
`endif
