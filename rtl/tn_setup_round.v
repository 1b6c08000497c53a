// Setup rounding step: the last residual decides each gradient, then the record fields
//
// The lanes leave s = n * 2^24 + a - 2 * a * Qc for each lane-path gradient, and one step
// of -1, 0 or +1 makes the candidate Qc exact. The anchor depth was formed with the
// candidates, so the same steps times the anchor offsets are added to it before the
// record leaves in slot 2 of the last window.

module tn_setup_round (
    input  wire        clk,
    input  wire [ 3:0] pos,
    input  wire        slot_tick,
    input  wire        boundary,
    input  wire        fix_on_x3,
    input  wire        fix_on_y3,
    input  wire        neg_x3,
    input  wire        neg_y3,
    input  wire [43:0] area_ph3,
    input  wire [47:0] fix_x_q,
    input  wire [47:0] fix_y_q,
    input  wire [21:0] ax0_ph4,
    input  wire [21:0] ay0_ph4,
    input  wire [42:0] gx_q,
    input  wire [42:0] gy_q,
    input  wire [47:0] za_q,
    output wire [42:0] rec_za,
    output wire [42:0] rec_gx,
    output wire [42:0] rec_gy
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // fourth-window facts the rounding step needs
  reg fix_on_x_ph4;
  reg fix_on_y_ph4;
  reg neg_x_ph4;
  reg neg_y_ph4;

  reg [43:0] area_ph4;

  always @(posedge clk) begin
    if (boundary) begin
      fix_on_x_ph4 <= fix_on_x3;
      fix_on_y_ph4 <= fix_on_y3;
      neg_x_ph4    <= neg_x3;
      neg_y_ph4    <= neg_y3;
      area_ph4     <= area_ph3;
    end
  end

  // rounding step: -1 when s < 0, +1 when s >= 2a, in two halves; x at slot 2, y at slot 3
  localparam integer S_W = 48;
  localparam integer S_LOW = 24;

  wire                 fix_pick_y = (pos == 4'd3);
  wire [      S_W-1:0] fix_s = fix_pick_y ? fix_y_q : fix_x_q;
  wire [      S_W-1:0] twice_area = {3'd0, area_ph4, 1'b0};
  wire [      S_LOW:0] fix_low = {1'b1, fix_s[S_LOW-1:0]} - {1'b0, twice_area[S_LOW-1:0]};
  reg                  fix_borrow_s1;
  reg  [S_W-S_LOW-1:0] fix_hi_s1;
  reg                  fix_neg_s1;
  reg  [          1:0] step_x_q;
  reg  [          1:0] step_y_q;

  always @(posedge clk) begin
    if (slot_tick) begin
      fix_borrow_s1 <= !fix_low[S_LOW];
      fix_hi_s1     <= fix_s[S_W-1:S_LOW];
      fix_neg_s1    <= fix_s[S_W-1];
    end
  end

  wire [S_W-S_LOW:0] fix_high = {1'b1, fix_hi_s1} - {1'b0, twice_area[S_W-1:S_LOW]} -
                                {{(S_W - S_LOW) {1'b0}}, fix_borrow_s1};
  wire fix_up = fix_high[S_W-S_LOW];
  // bit 1 raises the magnitude by one, bit 0 lowers it
  wire [1:0] fix_step = {fix_up && !fix_neg_s1, fix_neg_s1};

  always @(posedge clk) begin
    if (slot_tick) begin
      if (pos == 4'd3) begin
        step_x_q <= fix_on_x_ph4 ? fix_step : 2'b00;
      end
      if (pos == 4'd4) begin
        step_y_q <= fix_on_y_ph4 ? fix_step : 2'b00;
      end
    end
  end

  // Signed change of each gradient and of the anchor sum
  wire        dec_x = step_x_q[0] ^ neg_x_ph4;
  wire        dec_y = step_y_q[0] ^ neg_y_ph4;
  wire        move_x = |step_x_q;
  wire        move_y = |step_y_q;
  wire [23:0] off_x = {{2{ax0_ph4[21]}}, ax0_ph4};
  wire [23:0] off_y = {{2{ay0_ph4[21]}}, ay0_ph4};
  wire [23:0] adj_x = !move_x ? 24'd0 : dec_x ? ~off_x : off_x;
  wire [23:0] adj_y = !move_y ? 24'd0 : dec_y ? ~off_y : off_y;
  reg  [23:0] adj_q;

  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd5)) begin
      adj_q <= adj_x + adj_y + {23'd0, move_x && dec_x} + {23'd0, move_y && dec_y};
    end
  end

  //--------------------------------------------------------------------------
  // Record fields, settled in the first two slots of the last window
  //--------------------------------------------------------------------------

  localparam integer R_LOW = 24;

  reg [TN_GRAD_W-1:0] gx_ph5;
  reg [TN_GRAD_W-1:0] gy_ph5;
  reg [1:0] dgx_ph5;
  reg [1:0] dgy_ph5;
  reg [23:0] adj_ph5;

  always @(posedge clk) begin
    if (boundary) begin
      gx_ph5  <= gx_q;
      gy_ph5  <= gy_q;
      dgx_ph5 <= {move_x, dec_x};
      dgy_ph5 <= {move_y, dec_y};
      adj_ph5 <= adj_q;
    end
  end

  function automatic [TN_GRAD_W-1:0] step_of(input [1:0] move_dec);
    begin
      step_of = !move_dec[1] ? {TN_GRAD_W{1'b0}} :
                move_dec[0] ? {TN_GRAD_W{1'b1}} : {{(TN_GRAD_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  wire [TN_GRAD_W-1:0] gx_step = step_of(dgx_ph5);
  wire [TN_GRAD_W-1:0] gy_step = step_of(dgy_ph5);
  wire [47:0] za_adj = {{24{adj_ph5[23]}}, adj_ph5};

  reg [R_LOW:0] gx_low_q;
  reg [R_LOW:0] gy_low_q;
  reg [R_LOW:0] za_low_q;
  reg [TN_GRAD_W-1:0] gx_fin_q;
  reg [TN_GRAD_W-1:0] gy_fin_q;
  reg [TN_ZP_W-1:0] za_fin_q;

  always @(posedge clk) begin
    if (slot_tick && (pos == 4'd0)) begin
      gx_low_q <= {1'b0, gx_ph5[R_LOW-1:0]} + {1'b0, gx_step[R_LOW-1:0]};
      gy_low_q <= {1'b0, gy_ph5[R_LOW-1:0]} + {1'b0, gy_step[R_LOW-1:0]};
      za_low_q <= {1'b0, za_q[R_LOW-1:0]} + {1'b0, za_adj[R_LOW-1:0]};
    end
    if (slot_tick && (pos == 4'd1)) begin
      gx_fin_q <= {
        gx_ph5[TN_GRAD_W-1:R_LOW] + gx_step[TN_GRAD_W-1:R_LOW] +
            {{(TN_GRAD_W - R_LOW - 1) {1'b0}}, gx_low_q[R_LOW]},
        gx_low_q[R_LOW-1:0]
      };
      gy_fin_q <= {
        gy_ph5[TN_GRAD_W-1:R_LOW] + gy_step[TN_GRAD_W-1:R_LOW] +
            {{(TN_GRAD_W - R_LOW - 1) {1'b0}}, gy_low_q[R_LOW]},
        gy_low_q[R_LOW-1:0]
      };
      za_fin_q <= {
        za_q[47:R_LOW] + za_adj[47:R_LOW] + {{(47 - R_LOW) {1'b0}}, za_low_q[R_LOW]},
        za_low_q[R_LOW-1:5]
      };
    end
  end

  assign rec_gx = gx_fin_q;
  assign rec_gy = gy_fin_q;
  assign rec_za = za_fin_q;

endmodule
