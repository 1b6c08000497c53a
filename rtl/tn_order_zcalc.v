// Late sample depth from the quad's plane value and the gradients
//
// We rebuild the four lane depths of one word from zq, Gx and Gy with shifts
// and carry-save adders, because release has no multiplier. The first stage
// compresses the shared base (zq, the rounding half and the sample offset
// terms), the second adds each lane's pixel step and the low half of the
// carry-propagate add, and the output logic finishes the high half and clamps.

module tn_order_zcalc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_depth_fmt,
    input  wire        in_valid,
    input  wire [42:0] in_zq,
    input  wire [42:0] in_gx,
    input  wire [42:0] in_gy,
    input  wire [ 2:0] in_ox,
    input  wire [ 2:0] in_oy,
    output wire        out_valid,
    output wire [95:0] out_depth
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = TN_ZP_W;
  localparam integer LOW_W = 22;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer NLANE = 4;
  localparam [SUM_W-1:0] ROUND_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (TN_ZFRAC - 1);

  function automatic [2*SUM_W-1:0] csa;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-1:0] sum;
    reg [SUM_W-1:0] carry;
    begin
      sum   = a ^ b ^ c;
      carry = ((a & b) | (a & c) | (b & c)) << 1;
      csa   = {carry, sum};
    end
  endfunction

  // stage 1 inputs
  reg             z1_valid_q;
  reg [SUM_W-1:0] z1_zq_q;
  reg [SUM_W-1:0] z1_gx_q;
  reg [SUM_W-1:0] z1_gy_q;
  reg [      2:0] z1_ox_q;
  reg [      2:0] z1_oy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z1_valid_q <= 1'b0;
    end else begin
      z1_valid_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      z1_zq_q <= in_zq;
      z1_gx_q <= in_gx;
      z1_gy_q <= in_gy;
      z1_ox_q <= in_ox;
      z1_oy_q <= in_oy;
    end
  end

  // base: zq + half + ox*Gx + oy*Gy, eight terms to two
  wire [SUM_W-1:0] gx_term0 = z1_ox_q[0] ? z1_gx_q : {SUM_W{1'b0}};
  wire [SUM_W-1:0] gx_term1 = z1_ox_q[1] ? (z1_gx_q << 1) : {SUM_W{1'b0}};
  wire [SUM_W-1:0] gx_term2 = z1_ox_q[2] ? (z1_gx_q << 2) : {SUM_W{1'b0}};
  wire [SUM_W-1:0] gy_term0 = z1_oy_q[0] ? z1_gy_q : {SUM_W{1'b0}};
  wire [SUM_W-1:0] gy_term1 = z1_oy_q[1] ? (z1_gy_q << 1) : {SUM_W{1'b0}};
  wire [SUM_W-1:0] gy_term2 = z1_oy_q[2] ? (z1_gy_q << 2) : {SUM_W{1'b0}};

  wire [2*SUM_W-1:0] level1_a = csa(z1_zq_q, ROUND_HALF, gx_term0);
  wire [2*SUM_W-1:0] level1_b = csa(gx_term1, gx_term2, gy_term0);
  wire [2*SUM_W-1:0] level2_a = csa(
      level1_a[SUM_W-1:0], level1_a[2*SUM_W-1:SUM_W], level1_b[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] level2_b = csa(level1_b[2*SUM_W-1:SUM_W], gy_term1, gy_term2);
  wire [2*SUM_W-1:0] level3 = csa(
      level2_a[SUM_W-1:0], level2_a[2*SUM_W-1:SUM_W], level2_b[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] level4 = csa(
      level3[SUM_W-1:0], level3[2*SUM_W-1:SUM_W], level2_b[2*SUM_W-1:SUM_W]
  );

  reg z2_valid_q;
  reg [SUM_W-1:0] z2_sum_q;
  reg [SUM_W-1:0] z2_carry_q;
  reg [SUM_W-1:0] z2_step_x_q;
  reg [SUM_W-1:0] z2_step_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z2_valid_q <= 1'b0;
    end else begin
      z2_valid_q <= z1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (z1_valid_q) begin
      z2_sum_q    <= level4[SUM_W-1:0];
      z2_carry_q  <= level4[2*SUM_W-1:SUM_W];
      z2_step_x_q <= z1_gx_q << 3;
      z2_step_y_q <= z1_gy_q << 3;
    end
  end

  // lane steps of one pixel (8 eighths), then the low half of the add
  reg              z3_valid_q;
  reg [ LOW_W-1:0] z3_low_q       [0:NLANE-1];
  reg [ NLANE-1:0] z3_low_carry_q;
  reg [HIGH_W-1:0] z3_high_sum_q  [0:NLANE-1];
  reg [HIGH_W-1:0] z3_high_carry_q[0:NLANE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z3_valid_q <= 1'b0;
    end else begin
      z3_valid_q <= z2_valid_q;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NLANE; lane = lane + 1) begin : g_lane
      wire [  SUM_W-1:0] step_x = lane[0] ? z2_step_x_q : {SUM_W{1'b0}};
      wire [  SUM_W-1:0] step_y = lane[1] ? z2_step_y_q : {SUM_W{1'b0}};
      wire [2*SUM_W-1:0] lane_a = csa(z2_sum_q, z2_carry_q, step_x);
      wire [2*SUM_W-1:0] lane_b = csa(lane_a[SUM_W-1:0], lane_a[2*SUM_W-1:SUM_W], step_y);
      wire [  SUM_W-1:0] lane_sum = lane_b[SUM_W-1:0];
      wire [  SUM_W-1:0] lane_carry = lane_b[2*SUM_W-1:SUM_W];
      wire [    LOW_W:0] low = {1'b0, lane_sum[LOW_W-1:0]} + {1'b0, lane_carry[LOW_W-1:0]};

      always @(posedge clk) begin
        if (z2_valid_q) begin
          z3_low_q[lane]        <= low[LOW_W-1:0];
          z3_low_carry_q[lane]  <= low[LOW_W];
          z3_high_sum_q[lane]   <= lane_sum[SUM_W-1:LOW_W];
          z3_high_carry_q[lane] <= lane_carry[SUM_W-1:LOW_W];
        end
      end

      // high half, round and clamp
      wire [HIGH_W-1:0] high = z3_high_sum_q[lane] + z3_high_carry_q[lane]
                             + {{(HIGH_W - 1) {1'b0}}, z3_low_carry_q[lane]};
      wire [SUM_W-1:0] plane = {high, z3_low_q[lane]};
      wire [TN_Z_W-1:0] depth_full = plane[SUM_W-1] ? {TN_Z_W{1'b0}} : plane[TN_ZFRAC+:TN_Z_W];

      assign out_depth[TN_Z_W*lane+:TN_Z_W] = cfg_depth_fmt ? (depth_full >> 8) : depth_full;
    end
  endgenerate

  assign out_valid = z3_valid_q;

endmodule
