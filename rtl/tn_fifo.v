// Synchronous FIFO in flops with valid/ready on both sides

module tn_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_SLOT_32 = DEPTH - 1;
  localparam [31:0] DEPTH_32 = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_32[PTR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_32[LEVEL_W-1:0];

  reg  [  WIDTH-1:0] fifo_mem                          [0:DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr;
  reg  [  PTR_W-1:0] fifo_rd_ptr;
  reg  [LEVEL_W-1:0] fifo_level;

  wire               fifo_push = in_valid && in_ready;
  wire               fifo_pop = out_valid && out_ready;

  assign in_ready  = (fifo_level != FULL_LEVEL);
  assign out_valid = (fifo_level != {LEVEL_W{1'b0}});
  assign out_data  = fifo_mem[fifo_rd_ptr];
  assign level     = fifo_level;

  // pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_level  <= {LEVEL_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_level <= fifo_level + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_level <= fifo_level - 1'b1;
      end
    end
  end

  // storage, data only
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

endmodule
