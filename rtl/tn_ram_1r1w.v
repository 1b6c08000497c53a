// One-write, one-read RAM wrapper with a registered read port
//
// The behavioral array is the default. With TN_ASAP7 defined the array is
// built from the platform's 128x64 (or 64x64) register-file macros.

module tn_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef TN_ASAP7

  localparam integer MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : 64;
  localparam integer MACRO_AW = (MACRO_DEPTH == 128) ? 7 : 6;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + 63) / 64;
  localparam integer PAD_W = COLS * 64;
  localparam integer ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [     PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [     PAD_W-1:0] wr_mask_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_mask};
  wire [ROWS*PAD_W-1:0] row_data;
  reg  [ ROW_SEL_W-1:0] rd_row_q;
  wire [ ROW_SEL_W-1:0] wr_row;
  wire [ ROW_SEL_W-1:0] rd_row;

  wire [  MACRO_AW-1:0] wr_macro_addr;
  wire [  MACRO_AW-1:0] rd_macro_addr;

  // row select from the address bits above the macro depth
  generate
    if (ADDR_W < MACRO_AW) begin : g_short_addr
      assign wr_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
      assign rd_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
    end else begin : g_full_addr
      assign wr_macro_addr = wr_addr[MACRO_AW-1:0];
      assign rd_macro_addr = rd_addr[MACRO_AW-1:0];
    end
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[MACRO_AW+:ROW_SEL_W];
      assign rd_row = rd_addr[MACRO_AW+:ROW_SEL_W];
    end else begin : g_one_row
      assign wr_row = 1'b0;
      assign rd_row = 1'b0;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_wr = wr_en && ((ROWS == 1) || (wr_row == row));
      wire row_rd = rd_en && ((ROWS == 1) || (rd_row == row));
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (row_wr),
              .ren_in   (row_rd),
              .waddr_in (wr_macro_addr),
              .raddr_in (rd_macro_addr),
              .wdata_in (wr_data_pad[col*64+:64]),
              .wmask_in (wr_mask_pad[col*64+:64]),
              .rdata_out(row_data[row*PAD_W+col*64+:64])
          );
        end else begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (row_wr),
              .ren_in   (row_rd),
              .waddr_in (wr_macro_addr),
              .raddr_in (rd_macro_addr),
              .wdata_in (wr_data_pad[col*64+:64]),
              .wmask_in (wr_mask_pad[col*64+:64]),
              .rdata_out(row_data[row*PAD_W+col*64+:64])
          );
        end
      end
    end
  endgenerate

  // read row select follows the registered read
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  assign rd_data = row_data[rd_row_q*PAD_W+:WIDTH];

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`endif

endmodule
