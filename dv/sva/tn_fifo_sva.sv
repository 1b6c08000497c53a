// Bound checker for tn_fifo

// The checker samples rst_n in disable iff, which Verilator reports as a
// synchronous use of the design's asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module tn_fifo_sva #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       in_valid,
    input wire                       in_ready,
    input wire [          WIDTH-1:0] in_data,
    input wire                       out_valid,
    input wire                       out_ready,
    input wire [          WIDTH-1:0] out_data,
    input wire [$clog2(DEPTH+1)-1:0] level
);

  // level bounds
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH);

  a_ready_is_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (int'(level) < DEPTH));

  a_valid_is_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != 0));

  // level bookkeeping
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int'(level) == int'($past(
      level
  )) + ($past(
      in_valid && in_ready
  ) ? 1 : 0) - ($past(
      out_valid && out_ready
  ) ? 1 : 0));

  // head holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // a word pushed into an empty FIFO is the next head
  a_empty_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      level == 0 && in_valid |=> out_valid && out_data == $past(
      in_data
  ));

  // word order against a model queue
  logic [WIDTH-1:0] model_mem[DEPTH];
  int model_wr;
  int model_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr <= 0;
      model_rd <= 0;
    end else begin
      if (in_valid && in_ready) model_wr <= (model_wr == DEPTH - 1) ? 0 : model_wr + 1;
      if (out_valid && out_ready) model_rd <= (model_rd == DEPTH - 1) ? 0 : model_rd + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) model_mem[model_wr] <= in_data;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_mem[model_rd]);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == DEPTH);

endmodule

bind tn_fifo tn_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sva (.*);
