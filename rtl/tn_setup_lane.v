// Setup multiplier lane: tn_mul18, carry-save accumulator and a two-stage resolve

module tn_setup_lane #(
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en,
    input  wire             op_valid,
    input  wire [     17:0] op_x,
    input  wire [     17:0] op_y,
    input  wire             op_first,
    input  wire             op_last,
    input  wire             op_neg,
    input  wire [      1:0] op_shift,
    input  wire [TAG_W-1:0] op_tag,
    output wire [TAG_W-1:0] acc_tag,
    input  wire [     63:0] acc_init,
    output wire             res_valid,
    output wire [TAG_W-1:0] res_tag,
    output wire [     63:0] res_value
);

  localparam integer ACC_W = 64;
  localparam integer HALF_W = 32;
  localparam integer LIMB_BITS = 17;
  localparam integer CTRL_W = TAG_W + 5;

  wire [35:0] product;

  // control travels beside the multiplier
  reg [2:0] valid_q;
  reg [CTRL_W-1:0] ctrl_s1;
  reg [CTRL_W-1:0] ctrl_s2;
  reg [CTRL_W-1:0] ctrl_s3;

  tn_mul18 u_mul (
      .clk(clk),
      .en (en),
      .a  (op_x),
      .b  (op_y),
      .p  (product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 3'b000;
    end else if (en) begin
      valid_q <= {valid_q[1:0], op_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      ctrl_s1 <= {op_tag, op_shift, op_neg, op_last, op_first};
      ctrl_s2 <= ctrl_s1;
      ctrl_s3 <= ctrl_s2;
    end
  end

  wire       acc_first = ctrl_s3[0];
  wire       acc_last = ctrl_s3[1];
  wire       acc_neg = ctrl_s3[2];
  wire [1:0] acc_shift = ctrl_s3[4:3];
  assign acc_tag = ctrl_s3[CTRL_W-1:5];

  // partial product, shifted by whole limbs and optionally negated
  wire [ACC_W-1:0] product_wide = {{(ACC_W - 36) {product[35]}}, product};
  reg  [ACC_W-1:0] partial;

  always @(*) begin
    case (acc_shift)
      2'd0: partial = product_wide;
      2'd1: partial = product_wide << LIMB_BITS;
      2'd2: partial = product_wide << (2 * LIMB_BITS);
      default: partial = product_wide << (3 * LIMB_BITS);
    endcase
  end

  // carry-save accumulate; a negated pass adds its one in the free carry LSB
  reg [ACC_W-1:0] acc_sum;
  reg [ACC_W-1:0] acc_carry;
  wire [ACC_W-1:0] base_sum = acc_first ? acc_init : acc_sum;
  wire [ACC_W-1:0] base_carry = acc_first ? {ACC_W{1'b0}} : acc_carry;
  wire [ACC_W-1:0] addend = acc_neg ? ~partial : partial;
  wire [ACC_W-1:0] csa_sum = base_sum ^ base_carry ^ addend;
  wire [ACC_W-2:0] csa_major = (base_sum[ACC_W-2:0] & base_carry[ACC_W-2:0]) |
                               (base_sum[ACC_W-2:0] & addend[ACC_W-2:0]) |
                               (base_carry[ACC_W-2:0] & addend[ACC_W-2:0]);
  wire [ACC_W-1:0] csa_carry = {csa_major, acc_neg};

  always @(posedge clk) begin
    if (en && valid_q[2]) begin
      acc_sum   <= csa_sum;
      acc_carry <= csa_carry;
    end
  end

  // resolve, low half then high half
  wire [  HALF_W:0] low_total = {1'b0, csa_sum[HALF_W-1:0]} + {1'b0, csa_carry[HALF_W-1:0]};
  reg               resolve_valid;
  reg  [ TAG_W-1:0] resolve_tag;
  reg  [HALF_W-1:0] resolve_low;
  reg               resolve_cy;
  reg  [HALF_W-1:0] resolve_sum_hi;
  reg  [HALF_W-1:0] resolve_carry_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_valid <= 1'b0;
    end else if (en) begin
      resolve_valid <= valid_q[2] && acc_last;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      resolve_tag      <= acc_tag;
      resolve_low      <= low_total[HALF_W-1:0];
      resolve_cy       <= low_total[HALF_W];
      resolve_sum_hi   <= csa_sum[ACC_W-1:HALF_W];
      resolve_carry_hi <= csa_carry[ACC_W-1:HALF_W];
    end
  end

  // The high half is added on the way into the core's result registers.
  wire [HALF_W-1:0] res_high = resolve_sum_hi + resolve_carry_hi + {{(HALF_W - 1) {1'b0}}, resolve_cy};

  assign res_valid = resolve_valid;
  assign res_tag   = resolve_tag;
  assign res_value = {res_high, resolve_low};

endmodule
