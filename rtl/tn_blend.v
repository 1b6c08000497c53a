// Fixed-point blend of one tile-buffer word, four pixel lanes
//
// Every channel is blended at its own width in the target format. The first
// stage unpacks the destination and picks the two factors, the second forms
// the rounded products, and the third finishes the rounding, applies the
// operation and merges the write mask into the destination that the caller
// forwards at that stage.

module tn_blend (
    input  wire         clk,
    input  wire [  1:0] cfg_color_fmt,
    // stage 0
    input  wire [159:0] src_color,
    input  wire [127:0] dst_word,
    input  wire         blend_en,
    input  wire [  3:0] write_mask,
    input  wire [  3:0] rgb_src,
    input  wire [  3:0] rgb_dst,
    input  wire [  2:0] rgb_op,
    input  wire [  3:0] alpha_src,
    input  wire [  3:0] alpha_dst,
    input  wire [  2:0] alpha_op,
    input  wire [ 39:0] const_color,
    // stage 2
    input  wire [127:0] keep_word,
    // stage 3
    output wire [127:0] result_word
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NLANE = 4;
  localparam integer NCHAN = 4;
  localparam integer ALPHA = 3;
  localparam integer CH_W = TN_CHAN_W;
  localparam integer PROD_W = 2 * CH_W;
  localparam integer ALPHA_MUL_W = 8;
  localparam integer SLOT_W = 32;
  localparam integer WIDTH_W = 4;

  // channel width in the target format
  function automatic [WIDTH_W-1:0] chan_bits;
    input [1:0] fmt;
    input integer chan;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: chan_bits = (chan == ALPHA) ? 4'd2 : 4'd10;
        TN_CFMT_RGB565:  chan_bits = (chan == 1) ? 4'd6 : (chan == ALPHA) ? 4'd8 : 4'd5;
        default:         chan_bits = 4'd8;
      endcase
    end
  endfunction

  // Shifts by the channel width are written out per format with constant
  // amounts, so they become wiring and a three-way mux rather than barrel
  // shifters. The widths must match chan_bits.
  function automatic [PROD_W-1:0] down_width;
    input [1:0] fmt;
    input integer chan;
    input [PROD_W-1:0] value;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: down_width = (chan == ALPHA) ? value >> 2 : value >> 10;
        TN_CFMT_RGB565:
        down_width = (chan == 1) ? value >> 6 : (chan == ALPHA) ? value >> 8 : value >> 5;
        default: down_width = value >> 8;
      endcase
    end
  endfunction

  // a 10-bit unorm value taken at the channel width
  function automatic [CH_W-1:0] narrow;
    input [1:0] fmt;
    input integer chan;
    input [CH_W-1:0] value;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: narrow = (chan == ALPHA) ? value >> 8 : value;
        TN_CFMT_RGB565:
        narrow = (chan == 1) ? value >> 4 : (chan == ALPHA) ? value >> 2 : value >> 5;
        default: narrow = value >> 2;
      endcase
    end
  endfunction

  function automatic [CH_W-1:0] ones;
    input [WIDTH_W-1:0] bits;
    begin
      ones = ~({CH_W{1'b1}} << bits);
    end
  endfunction

  // stored channel, zero-extended
  function automatic [CH_W-1:0] unpack;
    input [1:0] fmt;
    input [SLOT_W-1:0] slot;
    input integer chan;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: begin
          case (chan)
            0:       unpack = slot[9:0];
            1:       unpack = slot[19:10];
            2:       unpack = slot[29:20];
            default: unpack = {8'd0, slot[31:30]};
          endcase
        end
        TN_CFMT_RGB565: begin
          case (chan)
            0:       unpack = {5'd0, slot[15:11]};
            1:       unpack = {4'd0, slot[10:5]};
            2:       unpack = {5'd0, slot[4:0]};
            default: unpack = 10'd255;
          endcase
        end
        default: unpack = {2'd0, slot[8*chan+:8]};
      endcase
    end
  endfunction

  // destination alpha taken at another channel's width
  function automatic [CH_W-1:0] dst_alpha;
    input [1:0] fmt;
    input [7:0] top;
    input [WIDTH_W-1:0] bits;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: begin
          dst_alpha = (bits == 4'd2) ? {8'd0, top[7:6]} : {5{top[7:6]}};
        end
        TN_CFMT_RGB565: dst_alpha = ones(bits);
        default:        dst_alpha = {2'd0, top};
      endcase
    end
  endfunction

  // Every operand is at most the channel's one, so one - x is one ^ x.
  function automatic [CH_W-1:0] factor;
    input [3:0] code;
    input is_alpha;
    input [CH_W-1:0] one;
    input [CH_W-1:0] src;
    input [CH_W-1:0] src_a;
    input [CH_W-1:0] dst;
    input [CH_W-1:0] dst_a;
    input [CH_W-1:0] cst;
    input [CH_W-1:0] cst_a;
    input [CH_W-1:0] saturate;
    begin
      case (code)
        TN_BF_ONE:             factor = one;
        TN_BF_SRC_COLOR:       factor = src;
        TN_BF_INV_SRC_COLOR:   factor = one ^ src;
        TN_BF_DST_COLOR:       factor = dst;
        TN_BF_INV_DST_COLOR:   factor = one ^ dst;
        TN_BF_SRC_ALPHA:       factor = src_a;
        TN_BF_INV_SRC_ALPHA:   factor = one ^ src_a;
        TN_BF_DST_ALPHA:       factor = dst_a;
        TN_BF_INV_DST_ALPHA:   factor = one ^ dst_a;
        TN_BF_CONST_COLOR:     factor = cst;
        TN_BF_INV_CONST_COLOR: factor = one ^ cst;
        TN_BF_CONST_ALPHA:     factor = cst_a;
        TN_BF_INV_CONST_ALPHA: factor = one ^ cst_a;
        TN_BF_SRC_ALPHA_SAT:   factor = is_alpha ? one : saturate;
        default:               factor = {CH_W{1'b0}};
      endcase
    end
  endfunction

  function automatic [SLOT_W-1:0] pack;
    input [1:0] fmt;
    /* verilator lint_off UNUSEDSIGNAL */
    // Alpha is at most eight bits wide, so its top two bits are always zero.
    input [NCHAN*CH_W-1:0] chans;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (fmt)
        TN_CFMT_RGB10A2: pack = {chans[31:30], chans[29:0]};
        TN_CFMT_RGB565:  pack = {16'd0, chans[4:0], chans[15:10], chans[24:20]};
        default:         pack = {chans[37:30], chans[27:20], chans[17:10], chans[7:0]};
      endcase
    end
  endfunction

  // bits of the slot that the write mask lets through
  function automatic [SLOT_W-1:0] mask_bits;
    input [1:0] fmt;
    input [3:0] mask;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: begin
          mask_bits = {{2{mask[3]}}, {10{mask[2]}}, {10{mask[1]}}, {10{mask[0]}}};
        end
        TN_CFMT_RGB565: mask_bits = {16'd0, {5{mask[0]}}, {6{mask[1]}}, {5{mask[2]}}};
        default: mask_bits = {{8{mask[3]}}, {8{mask[2]}}, {8{mask[1]}}, {8{mask[0]}}};
      endcase
    end
  endfunction

  // Control through the stages. A disabled blend goes on as an add.
  wire [2:0] rgb_op_used = blend_en ? rgb_op : TN_BOP_ADD;
  wire [2:0] alpha_op_used = blend_en ? alpha_op : TN_BOP_ADD;

  reg  [3:0] b1_write_mask_q;
  reg  [2:0] b1_rgb_op_q;
  reg  [2:0] b1_alpha_op_q;
  reg  [3:0] b2_write_mask_q;
  reg  [2:0] b2_rgb_op_q;
  reg  [2:0] b2_alpha_op_q;

  always @(posedge clk) begin
    b1_write_mask_q <= write_mask;
    b1_rgb_op_q     <= rgb_op_used;
    b1_alpha_op_q   <= alpha_op_used;
    b2_write_mask_q <= b1_write_mask_q;
    b2_rgb_op_q     <= b1_rgb_op_q;
    b2_alpha_op_q   <= b1_alpha_op_q;
  end

  wire [SLOT_W-1:0] keep_mask = mask_bits(cfg_color_fmt, b2_write_mask_q);
  reg [127:0] result_q;

  genvar lane;
  genvar chan;
  generate
    for (lane = 0; lane < NLANE; lane = lane + 1) begin : g_lane
      wire [SLOT_W-1:0] dst_slot = dst_word[SLOT_W*lane+:SLOT_W];
      wire [NCHAN*CH_W-1:0] final_chans;

      for (chan = 0; chan < NCHAN; chan = chan + 1) begin : g_chan
        localparam [0:0] IS_ALPHA = (chan == ALPHA) ? 1'b1 : 1'b0;

        wire [WIDTH_W-1:0] bits = chan_bits(cfg_color_fmt, chan);
        wire [CH_W-1:0] one = ones(bits);
        wire [CH_W-1:0] src = narrow(cfg_color_fmt, chan, src_color[(4*lane+chan)*CH_W+:CH_W]);
        wire [CH_W-1:0] src_a = narrow(cfg_color_fmt, chan, src_color[(4*lane+ALPHA)*CH_W+:CH_W]);
        wire [CH_W-1:0] cst = narrow(cfg_color_fmt, chan, const_color[chan*CH_W+:CH_W]);
        wire [CH_W-1:0] cst_a = narrow(cfg_color_fmt, chan, const_color[ALPHA*CH_W+:CH_W]);
        wire [CH_W-1:0] dst = unpack(cfg_color_fmt, dst_slot, chan);
        wire [CH_W-1:0] dst_a = dst_alpha(cfg_color_fmt, dst_slot[31:24], bits);
        wire [3:0] src_code = IS_ALPHA ? alpha_src : rgb_src;
        wire [3:0] dst_code = IS_ALPHA ? alpha_dst : rgb_dst;
        wire [2:0] op = IS_ALPHA ? alpha_op : rgb_op;
        wire [CH_W-1:0] saturate = (src_a < (one ^ dst_a)) ? src_a : (one ^ dst_a);
        // The alpha channel is at most eight bits wide wherever its result is
        // stored (RGB565 drops it), so its multipliers are 8x8.
        localparam integer MUL_W = IS_ALPHA ? ALPHA_MUL_W : CH_W;

        wire [CH_W-1:0] src_factor = factor(
            src_code, IS_ALPHA, one, src, src_a, dst, dst_a, cst, cst_a, saturate
        );
        wire [CH_W-1:0] dst_factor = factor(
            dst_code, IS_ALPHA, one, src, src_a, dst, dst_a, cst, cst_a, saturate
        );

        // MIN and MAX take both operands with a factor of one, and a disabled
        // blend takes the source alone. A rounded product with one passes its
        // operand through unchanged, so the last stage compares the terms.
        wire minmax = (op == TN_BOP_MIN) || (op == TN_BOP_MAX);
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CH_W-1:0] src_weight = (!blend_en || minmax) ? one : src_factor;
        wire [CH_W-1:0] dst_weight = !blend_en ? {CH_W{1'b0}} : minmax ? one : dst_factor;
        /* verilator lint_on UNUSEDSIGNAL */

        // stage 1: operands and factors
        reg [MUL_W-1:0] b1_src_q;
        reg [MUL_W-1:0] b1_dst_q;
        reg [MUL_W-1:0] b1_src_factor_q;
        reg [MUL_W-1:0] b1_dst_factor_q;

        always @(posedge clk) begin
          b1_src_q        <= src[MUL_W-1:0];
          b1_dst_q        <= dst[MUL_W-1:0];
          b1_src_factor_q <= src_weight[MUL_W-1:0];
          b1_dst_factor_q <= dst_weight[MUL_W-1:0];
        end

        // stage 2: products plus half an LSB
        wire [PROD_W-1:0] half = {{(PROD_W - 1) {1'b0}}, 1'b1} << (bits - 4'd1);
        reg  [PROD_W-1:0] b2_src_prod_q;
        reg  [PROD_W-1:0] b2_dst_prod_q;

        always @(posedge clk) begin
          b2_src_prod_q <= b1_src_q * b1_src_factor_q + half;
          b2_dst_prod_q <= b1_dst_q * b1_dst_factor_q + half;
        end

        // Stage 3: rounding, operation and saturation. With the product t split
        // at the channel width into high and low, (t + (t >> n)) >> n is high
        // plus one when low + high carries out, that is when low > ~high.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [PROD_W-1:0] src_shift = down_width(cfg_color_fmt, chan, b2_src_prod_q);
        wire [PROD_W-1:0] dst_shift = down_width(cfg_color_fmt, chan, b2_dst_prod_q);
        /* verilator lint_on UNUSEDSIGNAL */
        wire [CH_W-1:0] src_high = src_shift[CH_W-1:0];
        wire [CH_W-1:0] dst_high = dst_shift[CH_W-1:0];
        wire [CH_W-1:0] src_low = b2_src_prod_q[CH_W-1:0] & one;
        wire [CH_W-1:0] dst_low = b2_dst_prod_q[CH_W-1:0] & one;
        wire [CH_W-1:0] src_term = src_high + {{(CH_W - 1) {1'b0}}, src_low > (src_high ^ one)};
        wire [CH_W-1:0] dst_term = dst_high + {{(CH_W - 1) {1'b0}}, dst_low > (dst_high ^ one)};
        wire [CH_W-1:0] src_less_dst = src_term - dst_term;
        wire [CH_W-1:0] dst_less_src = dst_term - src_term;
        wire [CH_W:0] sum = {1'b0, src_term} + {1'b0, dst_term};
        wire [CH_W:0] one_wide = {1'b0, one};
        wire src_greater = src_term > dst_term;
        wire [2:0] op_used = IS_ALPHA ? b2_alpha_op_q : b2_rgb_op_q;
        reg [CH_W-1:0] blended;

        always @(*) begin
          case (op_used)
            TN_BOP_SUB:     blended = src_greater ? src_less_dst : {CH_W{1'b0}};
            TN_BOP_REV_SUB: blended = src_greater ? {CH_W{1'b0}} : dst_less_src;
            TN_BOP_MIN:     blended = src_greater ? dst_term : src_term;
            TN_BOP_MAX:     blended = src_greater ? src_term : dst_term;
            default:        blended = (sum > one_wide) ? one : sum[CH_W-1:0];
          endcase
        end

        assign final_chans[chan*CH_W+:CH_W] = blended;
      end

      wire [SLOT_W-1:0] new_slot = pack(cfg_color_fmt, final_chans);
      wire [SLOT_W-1:0] keep_slot = keep_word[SLOT_W*lane+:SLOT_W];

      always @(posedge clk) begin
        result_q[SLOT_W*lane+:SLOT_W] <= (new_slot & keep_mask) | (keep_slot & ~keep_mask);
      end
    end
  endgenerate

  assign result_word = result_q;

endmodule
