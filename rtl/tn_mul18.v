// Signed 18x18 multiplier, three register stages

module tn_mul18 (
    input  wire               clk,
    input  wire               en,
    input  wire signed [17:0] a,
    input  wire signed [17:0] b,
    output wire signed [35:0] p
);

  reg signed [17:0] a_s1;
  reg signed [17:0] b_s1;
  reg signed [26:0] low_s2;
  reg signed [26:0] high_s2;
  reg signed [35:0] p_s3;

  // operands
  always @(posedge clk) begin
    if (en) begin
      a_s1 <= a;
      b_s1 <= b;
    end
  end

  // two 18x9 partial products, low half of b taken as unsigned
  always @(posedge clk) begin
    if (en) begin
      low_s2  <= a_s1 * $signed({1'b0, b_s1[8:0]});
      high_s2 <= a_s1 * $signed(b_s1[17:9]);
    end
  end

  // sum
  always @(posedge clk) begin
    if (en) begin
      p_s3 <= {{9{low_s2[26]}}, low_s2} + {high_s2, 9'd0};
    end
  end

  assign p = p_s3;

endmodule
