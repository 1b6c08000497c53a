// Setup magnitude unit: absolute value, bit length and 17-bit mantissa, one input per slot

module tn_setup_abn (
    input  wire        clk,
    input  wire        en,
    input  wire [47:0] value,
    output reg         sign_s1,
    output reg  [46:0] mag_s2,
    output reg  [ 5:0] len_s3,
    output reg  [16:0] mant_s4
);

  localparam integer MAG_W = 47;
  localparam integer LOW_W = 24;

  // conditional invert, low half of the increment
  wire [      MAG_W-1:0] inverted = value[MAG_W-1:0] ^ {MAG_W{value[47]}};
  wire [        LOW_W:0] low_sum = {1'b0, inverted[LOW_W-1:0]} + {{LOW_W{1'b0}}, value[47]};
  reg  [      LOW_W-1:0] low_s1;
  reg                    cy_s1;
  reg  [MAG_W-LOW_W-1:0] high_s1;

  always @(posedge clk) begin
    if (en) begin
      sign_s1 <= value[47];
      low_s1  <= low_sum[LOW_W-1:0];
      cy_s1   <= low_sum[LOW_W];
      high_s1 <= inverted[MAG_W-1:LOW_W];
    end
  end

  // high half
  always @(posedge clk) begin
    if (en) begin
      mag_s2 <= {high_s1 + {{(MAG_W - LOW_W - 1) {1'b0}}, cy_s1}, low_s1};
    end
  end

  // bit length
  reg [5:0] length;
  integer bit_index;

  always @(*) begin
    length = 6'd0;
    for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (mag_s2[bit_index]) begin
        length = bit_index[5:0] + 6'd1;
      end
    end
  end

  reg [MAG_W-1:0] mag_s3;

  always @(posedge clk) begin
    if (en) begin
      len_s3 <= length;
      mag_s3 <= mag_s2;
    end
  end

  // left-justify, keep the top 17 bits
  wire [5:0] justify = 6'd47 - len_s3;
  // The bits below the mantissa are shifted out on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W-1:0] justified = mag_s3 << justify;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (en) begin
      mant_s4 <= justified[MAG_W-1:MAG_W-17];
    end
  end

endmodule
