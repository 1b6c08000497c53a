// Small flop FIFO for the walker's queues

module tn_walk_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 8,
    parameter integer ADDR_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full,
    output wire [ ADDR_W:0] count
);

  reg [WIDTH-1:0] wk_mem_q[0:DEPTH-1];
  reg [ ADDR_W:0] wk_wr_q;
  reg [ ADDR_W:0] wk_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_wr_q <= {(ADDR_W + 1) {1'b0}};
      wk_rd_q <= {(ADDR_W + 1) {1'b0}};
    end else if (flush) begin
      wk_wr_q <= {(ADDR_W + 1) {1'b0}};
      wk_rd_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wk_wr_q <= wk_wr_q + 1'b1;
      end
      if (pop) begin
        wk_rd_q <= wk_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      wk_mem_q[wk_wr_q[ADDR_W-1:0]] <= push_data;
    end
  end

  assign head  = wk_mem_q[wk_rd_q[ADDR_W-1:0]];
  assign count = wk_wr_q - wk_rd_q;
  assign empty = (wk_wr_q == wk_rd_q);
  assign full  = (count == DEPTH[ADDR_W:0]);

endmodule
