// Per-position scoreboard of pending late quads

module tn_order_sb #(
    parameter integer NPOS = 256
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       inc,
    input  wire [7:0] inc_pos,
    input  wire       dec_test,
    input  wire [7:0] dec_test_pos,
    input  wire       dec_drop,
    input  wire [7:0] dec_drop_pos,
    input  wire [7:0] query_pos,
    output wire       busy,
    output wire       any
);

  localparam integer COUNT_W = 8;
  localparam integer POS_SPACE = 256;

  wire [NPOS-1:0] pending;

  // positions above a cut-down scoreboard never count
  wire [POS_SPACE-1:0] pending_all = POS_SPACE'(pending);

  genvar pos;
  generate
    for (pos = 0; pos < NPOS; pos = pos + 1) begin : g_pos
      reg [COUNT_W-1:0] count_q;
      wire up = inc && (inc_pos == pos[7:0]);
      wire down_test = dec_test && (dec_test_pos == pos[7:0]);
      wire down_drop = dec_drop && (dec_drop_pos == pos[7:0]);
      wire [COUNT_W-1:0] step = {{(COUNT_W - 1) {1'b0}}, up}
                              - {{(COUNT_W - 1) {1'b0}}, down_test}
                              - {{(COUNT_W - 1) {1'b0}}, down_drop};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
        end else if (up || down_test || down_drop) begin
          count_q <= count_q + step;
        end
      end

      assign pending[pos] = (count_q != {COUNT_W{1'b0}});
    end
  endgenerate

  assign busy = pending_all[query_pos];
  assign any  = |pending;

endmodule
