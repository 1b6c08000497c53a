// Color buffers in ping-pong with fast clear
//
// Release reads and writes the current buffer while writeback reads the
// spare one, two words per clock from its two banks. Every word has a clear
// bit, and a cleared word reads as the clear color. A write to a cleared word
// fills its disabled lanes with the clear color. Reload data is written whole
// into the spare buffer, or into the current one before the first tile of a
// render starts.

module tn_tile_color (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] cfg_clear_color,
    input  wire         ax_render_start,
    input  wire         swap,
    input  wire         spare_clear,
    input  wire         od_ct_rd_valid,
    input  wire [  7:0] od_ct_rd_word,
    output wire         tl_ct_rd_valid,
    output wire [127:0] tl_ct_rd_data,
    input  wire         od_ct_wr_valid,
    input  wire [  7:0] od_ct_wr_word,
    input  wire [127:0] od_ct_wr_data,
    input  wire [  3:0] od_ct_wr_lanes,
    input  wire         rl_c_valid,
    input  wire         rl_c_cur,
    input  wire [  7:0] rl_c_word,
    input  wire [127:0] rl_c_data,
    input  wire         rl_c_err,
    input  wire         wb_rd_en,
    input  wire [  6:0] wb_rd_pair,
    output wire [255:0] wb_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines far more than one unit uses.
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NWORD = 256;
  localparam integer BANK_AW = TN_WADDR_W - 1;

  // current buffer
  reg cur_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= 1'b0;
    end else if (swap) begin
      cur_q <= ~cur_q;
    end
  end

  // reload target
  wire rl_buffer = rl_c_cur ? cur_q : ~cur_q;

  // clear bits, kept set by an errored reload beat
  reg [NWORD-1:0] clear_q[0:1];
  wire [TN_WORD_W-1:0] clear_word = {4{cfg_clear_color}};
  wire wr_cleared = clear_q[cur_q][od_ct_wr_word];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_clear
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clear_q[buffer] <= {NWORD{1'b1}};
        end else if (ax_render_start || (spare_clear && (cur_q != buffer))) begin
          clear_q[buffer] <= {NWORD{1'b1}};
        end else begin
          if (od_ct_wr_valid && (cur_q == buffer)) begin
            clear_q[buffer][od_ct_wr_word] <= 1'b0;
          end
          if (rl_c_valid && (rl_buffer == buffer)) begin
            clear_q[buffer][rl_c_word] <= rl_c_err;
          end
        end
      end
    end
  endgenerate

  // write data and mask
  wire [TN_WORD_W-1:0] lane_mask = {
    {32{od_ct_wr_lanes[3]}},
    {32{od_ct_wr_lanes[2]}},
    {32{od_ct_wr_lanes[1]}},
    {32{od_ct_wr_lanes[0]}}
  };
  wire [TN_WORD_W-1:0] wr_data = wr_cleared ?
      ((od_ct_wr_data & lane_mask) | (clear_word & ~lane_mask)) : od_ct_wr_data;
  wire [TN_WORD_W-1:0] wr_mask = wr_cleared ? {TN_WORD_W{1'b1}} : lane_mask;

  // RAMs, buffer by bank
  wire [TN_WORD_W-1:0] ram_data[0:3];
  genvar bank;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire is_cur = (cur_q == buffer);
        wire reload = rl_c_valid && (rl_buffer == buffer) && (rl_c_word[0] == bank);
        tn_ram_1r1w #(
            .DEPTH (NWORD / 2),
            .WIDTH (TN_WORD_W),
            .ADDR_W(BANK_AW)
        ) u_ram (
            .clk    (clk),
            .wr_en  (reload || (od_ct_wr_valid && is_cur && (od_ct_wr_word[0] == bank))),
            .wr_addr(reload ? rl_c_word[TN_WADDR_W-1:1] : od_ct_wr_word[TN_WADDR_W-1:1]),
            .wr_data(reload ? rl_c_data : wr_data),
            .wr_mask(reload ? {TN_WORD_W{1'b1}} : wr_mask),
            .rd_en  (is_cur ? (od_ct_rd_valid && (od_ct_rd_word[0] == bank)) : wb_rd_en),
            .rd_addr(is_cur ? od_ct_rd_word[TN_WADDR_W-1:1] : wb_rd_pair),
            .rd_data(ram_data[2*buffer+bank])
        );
      end
    end
  endgenerate

  // release read, two clocks
  reg                 rd_valid_s1;
  reg                 rd_valid_s2;
  reg                 rd_buffer_s1;
  reg                 rd_bank_s1;
  reg                 rd_clear_s1;
  reg [TN_WORD_W-1:0] rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
    end else begin
      rd_valid_s1 <= od_ct_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (od_ct_rd_valid) begin
      rd_buffer_s1 <= cur_q;
      rd_bank_s1   <= od_ct_rd_word[0];
      rd_clear_s1  <= clear_q[cur_q][od_ct_rd_word];
    end
    if (rd_valid_s1) begin
      rd_data_s2 <= rd_clear_s1 ? clear_word : ram_data[{rd_buffer_s1, rd_bank_s1}];
    end
  end

  assign tl_ct_rd_valid = rd_valid_s2;
  assign tl_ct_rd_data  = rd_data_s2;

  // writeback read of the spare buffer
  reg       wb_buffer_s1;
  reg [1:0] wb_clear_s1;

  always @(posedge clk) begin
    if (wb_rd_en) begin
      wb_buffer_s1 <= ~cur_q;
      wb_clear_s1  <= {clear_q[~cur_q][{wb_rd_pair, 1'b1}], clear_q[~cur_q][{wb_rd_pair, 1'b0}]};
    end
  end

  assign wb_rd_data[0+:TN_WORD_W] = wb_clear_s1[0] ? clear_word : ram_data[{wb_buffer_s1, 1'b0}];
  assign wb_rd_data[TN_WORD_W+:TN_WORD_W] = wb_clear_s1[1] ? clear_word :
      ram_data[{wb_buffer_s1, 1'b1}];

endmodule
