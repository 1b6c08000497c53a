// Carry-save terms of one lane's sample depth

module tn_rast_depth_terms (
    input  wire [57:0] zq,
    input  wire [43:0] zoff,
    input  wire [38:0] gx,
    input  wire [38:0] gy,
    input  wire [ 1:0] pixel,
    output wire [47:0] sum,
    output wire [47:0] carry
);

  localparam integer PW = 48;

  // Only the clamp window of the plane value matters. The terms added after
  // this stay below 2^44, so clamping the quad value to 2^46 keeps every
  // sample on the same side of the window.
  reg [PW-1:0] zq_sat;
  always @(*) begin
    if (!zq[57] && zq[56:PW-2] != {(57 - PW + 2) {1'b0}}) zq_sat = {2'b00, {(PW - 2) {1'b1}}};
    else if (zq[57] && zq[56:PW-2] != {(57 - PW + 2) {1'b1}}) zq_sat = {2'b11, {(PW - 2) {1'b0}}};
    else zq_sat = zq[PW-1:0];
  end

  // pixel steps are eight eighths
  wire [PW-1:0] off = {{(PW - 44) {zoff[43]}}, zoff};
  wire [PW-1:0] step_x = pixel[0] ? {{(PW - 42) {gx[38]}}, gx, 3'd0} : {PW{1'b0}};
  wire [PW-1:0] step_y = pixel[1] ? {{(PW - 42) {gy[38]}}, gy, 3'd0} : {PW{1'b0}};

  wire [PW-1:0] s1 = zq_sat ^ off ^ step_x;
  wire [PW-1:0] c1 = {
    (zq_sat[PW-2:0] & off[PW-2:0]) | (zq_sat[PW-2:0] & step_x[PW-2:0]) |
        (off[PW-2:0] & step_x[PW-2:0]),
    1'b0
  };
  assign sum = s1 ^ c1 ^ step_y;
  assign carry = {
    (s1[PW-2:0] & c1[PW-2:0]) | (s1[PW-2:0] & step_y[PW-2:0]) | (c1[PW-2:0] & step_y[PW-2:0]), 1'b0
  };

endmodule
