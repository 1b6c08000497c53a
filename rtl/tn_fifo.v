// Synchronous FIFO in flops with valid/ready on both sides

module tn_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer OUT_REG = 0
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

  // With OUT_REG set, the head word sits in its own flop and the storage
  // holds one word fewer, so capacity, level and latency are unchanged and
  // out_data no longer passes through the read mux. DEPTH must be at least 2.
  localparam integer STORE_DEPTH = (OUT_REG != 0) ? DEPTH - 1 : DEPTH;
  localparam integer PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_SLOT_32 = STORE_DEPTH - 1;
  localparam [31:0] DEPTH_32 = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_32[PTR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_32[LEVEL_W-1:0];

  reg  [  WIDTH-1:0] fifo_mem                          [0:STORE_DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr;
  reg  [  PTR_W-1:0] fifo_rd_ptr;
  reg  [LEVEL_W-1:0] fifo_level;

  wire               fifo_push = in_valid && in_ready;
  wire               fifo_pop = out_valid && out_ready;
  wire               fifo_write;
  wire               fifo_read;

  assign in_ready = (fifo_level != FULL_LEVEL);
  assign level    = fifo_level;

  generate
    if (OUT_REG != 0) begin : g_head
      reg              fifo_head_valid;
      reg  [WIDTH-1:0] fifo_head;

      // storage is empty when the level is 0 or 1
      wire             fifo_store_empty = (fifo_level[LEVEL_W-1:1] == {(LEVEL_W - 1) {1'b0}});
      wire             fifo_head_load = !fifo_head_valid || fifo_pop;
      wire             fifo_bypass = fifo_push && fifo_head_load && fifo_store_empty;

      assign fifo_write = fifo_push && !fifo_bypass;
      assign fifo_read  = fifo_pop && !fifo_store_empty;
      assign out_valid  = fifo_head_valid;
      assign out_data   = fifo_head;

      // head valid
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_head_valid <= 1'b0;
        end else if (fifo_head_load) begin
          fifo_head_valid <= fifo_push || !fifo_store_empty;
        end
      end

      // head word
      always @(posedge clk) begin
        if (fifo_read) begin
          fifo_head <= fifo_mem[fifo_rd_ptr];
        end else if (fifo_bypass) begin
          fifo_head <= in_data;
        end
      end
    end else begin : g_mux
      assign fifo_write = fifo_push;
      assign fifo_read  = fifo_pop;
      assign out_valid  = (fifo_level != {LEVEL_W{1'b0}});
      assign out_data   = fifo_mem[fifo_rd_ptr];
    end
  endgenerate

  // pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_level  <= {LEVEL_W{1'b0}};
    end else begin
      if (fifo_write) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_read) begin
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
    if (fifo_write) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

endmodule
