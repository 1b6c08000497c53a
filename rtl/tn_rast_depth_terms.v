// Carry-save pixel step of one lane's sample depth

module tn_rast_depth_terms (
    input  wire [42:0] base_sum,
    input  wire [42:0] base_carry,
    // the top bits of each gradient leave the 43-bit sum when it steps a pixel
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [42:0] gx,
    input  wire [42:0] gy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 1:0] pixel,
    output wire [42:0] sum,
    output wire [42:0] carry
);

  localparam integer PW = 43;

  // pixel steps are eight eighths
  wire [PW-1:0] step_x = pixel[0] ? {gx[PW-4:0], 3'd0} : {PW{1'b0}};
  wire [PW-1:0] step_y = pixel[1] ? {gy[PW-4:0], 3'd0} : {PW{1'b0}};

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
