// Carry-save pixel step of one lane's sample depth

module tn_rast_depth_terms (
    input  wire [47:0] base_sum,
    input  wire [47:0] base_carry,
    input  wire [38:0] gx,
    input  wire [38:0] gy,
    input  wire [ 1:0] pixel,
    output wire [47:0] sum,
    output wire [47:0] carry
);

  localparam integer PW = 48;

  // pixel steps are eight eighths
  wire [PW-1:0] step_x = pixel[0] ? {{(PW - 42) {gx[38]}}, gx, 3'd0} : {PW{1'b0}};
  wire [PW-1:0] step_y = pixel[1] ? {{(PW - 42) {gy[38]}}, gy, 3'd0} : {PW{1'b0}};

  wire [PW-1:0] s1 = base_sum ^ base_carry ^ step_x;
  wire [PW-1:0] c1 = {
    (base_sum[PW-2:0] & base_carry[PW-2:0]) | (base_sum[PW-2:0] & step_x[PW-2:0]) |
        (base_carry[PW-2:0] & step_x[PW-2:0]),
    1'b0
  };
  assign sum = s1 ^ c1 ^ step_y;
  assign carry = {
    (s1[PW-2:0] & c1[PW-2:0]) | (s1[PW-2:0] & step_y[PW-2:0]) | (c1[PW-2:0] & step_y[PW-2:0]), 1'b0
  };

endmodule
