// Ordered queue storage: ready bits, request RAM and return RAM

module tn_order_queue #(
    parameter integer NSEQ   = 128,
    parameter integer QIDX_W = 7,
    parameter integer RQ_W   = 90,
    parameter integer RT_W   = 164
) (
    input  wire              clk,
    input  wire              rst_n,
    // allocation, a tile end is ready at once
    input  wire              alloc,
    input  wire              alloc_ready,
    input  wire [QIDX_W-1:0] alloc_idx,
    input  wire [  RQ_W-1:0] alloc_data,
    // shader return steered to its entry
    input  wire              ret_hit,
    input  wire [QIDX_W-1:0] ret_seq,
    input  wire [  RT_W-1:0] ret_data,
    // head read, data one clock later
    input  wire              head_take,
    input  wire [QIDX_W-1:0] head_idx,
    output wire [  NSEQ-1:0] ready,
    output wire [  RQ_W-1:0] head_request,
    output wire [  RT_W-1:0] head_return
);

  reg [NSEQ-1:0] ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {NSEQ{1'b0}};
    end else begin
      if (alloc && alloc_ready) begin
        ready_q[alloc_idx] <= 1'b1;
      end
      if (ret_hit) begin
        ready_q[ret_seq] <= 1'b1;
      end
      if (head_take) begin
        ready_q[head_idx] <= 1'b0;
      end
    end
  end

  assign ready = ready_q;

  tn_ram_1r1w #(
      .DEPTH (NSEQ),
      .WIDTH (RQ_W),
      .ADDR_W(QIDX_W)
  ) u_request_ram (
      .clk    (clk),
      .wr_en  (alloc),
      .wr_addr(alloc_idx),
      .wr_data(alloc_data),
      .wr_mask({RQ_W{1'b1}}),
      .rd_en  (head_take),
      .rd_addr(head_idx),
      .rd_data(head_request)
  );

  tn_ram_1r1w #(
      .DEPTH (NSEQ),
      .WIDTH (RT_W),
      .ADDR_W(QIDX_W)
  ) u_return_ram (
      .clk    (clk),
      .wr_en  (ret_hit),
      .wr_addr(ret_seq),
      .wr_data(ret_data),
      .wr_mask({RT_W{1'b1}}),
      .rd_en  (head_take),
      .rd_addr(head_idx),
      .rd_data(head_return)
  );

endmodule
