// Ordered queue storage: ready bits, request RAM, return colors and discards

module tn_order_queue #(
    parameter integer NSEQ    = 128,
    parameter integer QIDX_W  = 7,
    parameter integer RQ_W    = 90,
    parameter integer COLOR_W = 160,
    parameter integer NPIX    = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    // allocation, a tile end is ready at once
    input  wire               alloc,
    input  wire               alloc_ready,
    input  wire [ QIDX_W-1:0] alloc_idx,
    input  wire [   RQ_W-1:0] alloc_data,
    // shader return steered to its entry
    input  wire               ret_hit,
    input  wire [ QIDX_W-1:0] ret_seq,
    input  wire [COLOR_W-1:0] ret_color,
    input  wire [   NPIX-1:0] ret_discard,
    // head read, data one clock later
    input  wire               head_take,
    input  wire [ QIDX_W-1:0] head_idx,
    output wire [   NSEQ-1:0] ready,
    output wire [   RQ_W-1:0] head_request,
    output wire [   NPIX-1:0] head_discard,
    // color read for the blend, data one clock later
    input  wire               color_read,
    input  wire [ QIDX_W-1:0] color_idx,
    output wire [COLOR_W-1:0] color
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

  // Discard bits are needed at the head and colors only at the blend, so the
  // bits stay in flops and the colors get a RAM port of their own.
  reg [NPIX-1:0] discard_q[0:NSEQ-1];
  reg [NPIX-1:0] head_discard_q;

  always @(posedge clk) begin
    if (ret_hit) begin
      discard_q[ret_seq] <= ret_discard;
    end
    if (head_take) begin
      head_discard_q <= discard_q[head_idx];
    end
  end

  assign head_discard = head_discard_q;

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
      .WIDTH (COLOR_W),
      .ADDR_W(QIDX_W)
  ) u_return_ram (
      .clk    (clk),
      .wr_en  (ret_hit),
      .wr_addr(ret_seq),
      .wr_data(ret_color),
      .wr_mask({COLOR_W{1'b1}}),
      .rd_en  (color_read),
      .rd_addr(color_idx),
      .rd_data(color)
  );

endmodule
