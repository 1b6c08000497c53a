// Setup rounding step: the last residual decides each gradient, then the record fields
//
// The lanes leave s = n * 2^24 + a - 2 * a * Qc for each lane-path gradient, and one step
// of -1, 0 or +1 makes the candidate Qc exact. The anchor depth was formed with the
// candidates, so the same steps times the anchor offsets are added to it before the
// record leaves in slot 2 of the last window.

module tn_setup_round (
    input  wire        clk,
    input  wire [ 3:0] su_pos_q,
    input  wire        su_slot_tick,
    input  wire        su_boundary,
    input  wire        su_fix_on_x_ph3,
    input  wire        su_fix_on_y_ph3,
    input  wire        su_neg_x_ph3,
    input  wire        su_neg_y_ph3,
    input  wire [43:0] su_area_ph3,
    input  wire [47:0] su_fix_x_q,
    input  wire [47:0] su_fix_y_q,
    input  wire [21:0] su_ax0_ph4,
    input  wire [21:0] su_ay0_ph4,
    input  wire [42:0] su_gx_q,
    input  wire [42:0] su_gy_q,
    input  wire [47:0] su_za_q,
    output wire [42:0] su_rec_za,
    output wire [42:0] su_rec_gx,
    output wire [42:0] su_rec_gy
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // fourth-window facts the rounding step needs
  reg su_fix_on_x_ph4;
  reg su_fix_on_y_ph4;
  reg su_neg_x_ph4;
  reg su_neg_y_ph4;

  reg [43:0] su_area_ph4;

  always @(posedge clk) begin
    if (su_boundary) begin
      su_fix_on_x_ph4 <= su_fix_on_x_ph3;
      su_fix_on_y_ph4 <= su_fix_on_y_ph3;
      su_neg_x_ph4    <= su_neg_x_ph3;
      su_neg_y_ph4    <= su_neg_y_ph3;
      su_area_ph4     <= su_area_ph3;
    end
  end

  // rounding step: -1 when s < 0, +1 when s >= 2a, in two halves; x at slot 2, y at slot 3
  localparam integer S_W = 48;
  localparam integer S_LOW = 24;

  wire                 su_fix_pick_y = (su_pos_q == 4'd3);
  wire [      S_W-1:0] su_fix_s = su_fix_pick_y ? su_fix_y_q : su_fix_x_q;
  wire [      S_W-1:0] su_twice_area = {3'd0, su_area_ph4, 1'b0};
  wire [      S_LOW:0] su_fix_low = {1'b1, su_fix_s[S_LOW-1:0]} - {1'b0, su_twice_area[S_LOW-1:0]};
  reg                  su_fix_borrow_s1;
  reg  [S_W-S_LOW-1:0] su_fix_hi_s1;
  reg                  su_fix_neg_s1;
  reg  [          1:0] su_step_x_q;
  reg  [          1:0] su_step_y_q;

  always @(posedge clk) begin
    if (su_slot_tick) begin
      su_fix_borrow_s1 <= !su_fix_low[S_LOW];
      su_fix_hi_s1     <= su_fix_s[S_W-1:S_LOW];
      su_fix_neg_s1    <= su_fix_s[S_W-1];
    end
  end

  wire [S_W-S_LOW:0] su_fix_high = {1'b1, su_fix_hi_s1} - {1'b0, su_twice_area[S_W-1:S_LOW]} -
                                {{(S_W - S_LOW) {1'b0}}, su_fix_borrow_s1};
  wire su_fix_up = su_fix_high[S_W-S_LOW];
  // bit 1 raises the magnitude by one, bit 0 lowers it
  wire [1:0] su_fix_step = {su_fix_up && !su_fix_neg_s1, su_fix_neg_s1};

  always @(posedge clk) begin
    if (su_slot_tick) begin
      if (su_pos_q == 4'd3) begin
        su_step_x_q <= su_fix_on_x_ph4 ? su_fix_step : 2'b00;
      end
      if (su_pos_q == 4'd4) begin
        su_step_y_q <= su_fix_on_y_ph4 ? su_fix_step : 2'b00;
      end
    end
  end

  // Signed change of each gradient and of the anchor sum
  wire        su_dec_x = su_step_x_q[0] ^ su_neg_x_ph4;
  wire        su_dec_y = su_step_y_q[0] ^ su_neg_y_ph4;
  wire        su_move_x = |su_step_x_q;
  wire        su_move_y = |su_step_y_q;
  wire [23:0] su_off_x = {{2{su_ax0_ph4[21]}}, su_ax0_ph4};
  wire [23:0] su_off_y = {{2{su_ay0_ph4[21]}}, su_ay0_ph4};
  wire [23:0] su_adj_x = !su_move_x ? 24'd0 : su_dec_x ? ~su_off_x : su_off_x;
  wire [23:0] su_adj_y = !su_move_y ? 24'd0 : su_dec_y ? ~su_off_y : su_off_y;
  reg  [23:0] su_adj_q;

  always @(posedge clk) begin
    if (su_slot_tick && (su_pos_q == 4'd5)) begin
      su_adj_q <= su_adj_x + su_adj_y + {23'd0, su_move_x && su_dec_x} + {23'd0, su_move_y && su_dec_y};
    end
  end

  //--------------------------------------------------------------------------
  // Record fields, settled in the first two slots of the last window
  //--------------------------------------------------------------------------

  localparam integer R_LOW = 24;

  reg [TN_GRAD_W-1:0] su_gx_ph5;
  reg [TN_GRAD_W-1:0] su_gy_ph5;
  reg [1:0] su_dgx_ph5;
  reg [1:0] su_dgy_ph5;
  reg [23:0] su_adj_ph5;

  always @(posedge clk) begin
    if (su_boundary) begin
      su_gx_ph5  <= su_gx_q;
      su_gy_ph5  <= su_gy_q;
      su_dgx_ph5 <= {su_move_x, su_dec_x};
      su_dgy_ph5 <= {su_move_y, su_dec_y};
      su_adj_ph5 <= su_adj_q;
    end
  end

  function automatic [TN_GRAD_W-1:0] step_of(input [1:0] move_dec);
    begin
      step_of = !move_dec[1] ? {TN_GRAD_W{1'b0}} :
                move_dec[0] ? {TN_GRAD_W{1'b1}} : {{(TN_GRAD_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  wire [TN_GRAD_W-1:0] su_gx_step = step_of(su_dgx_ph5);
  wire [TN_GRAD_W-1:0] su_gy_step = step_of(su_dgy_ph5);
  wire [47:0] su_za_adj = {{24{su_adj_ph5[23]}}, su_adj_ph5};

  reg [R_LOW:0] su_gx_low_q;
  reg [R_LOW:0] su_gy_low_q;
  reg [R_LOW:0] su_za_low_q;
  reg [TN_GRAD_W-1:0] su_gx_fin_q;
  reg [TN_GRAD_W-1:0] su_gy_fin_q;
  reg [TN_ZP_W-1:0] su_za_fin_q;

  always @(posedge clk) begin
    if (su_slot_tick && (su_pos_q == 4'd0)) begin
      su_gx_low_q <= {1'b0, su_gx_ph5[R_LOW-1:0]} + {1'b0, su_gx_step[R_LOW-1:0]};
      su_gy_low_q <= {1'b0, su_gy_ph5[R_LOW-1:0]} + {1'b0, su_gy_step[R_LOW-1:0]};
      su_za_low_q <= {1'b0, su_za_q[R_LOW-1:0]} + {1'b0, su_za_adj[R_LOW-1:0]};
    end
    if (su_slot_tick && (su_pos_q == 4'd1)) begin
      su_gx_fin_q <= {
        su_gx_ph5[TN_GRAD_W-1:R_LOW] + su_gx_step[TN_GRAD_W-1:R_LOW] +
            {{(TN_GRAD_W - R_LOW - 1) {1'b0}}, su_gx_low_q[R_LOW]},
        su_gx_low_q[R_LOW-1:0]
      };
      su_gy_fin_q <= {
        su_gy_ph5[TN_GRAD_W-1:R_LOW] + su_gy_step[TN_GRAD_W-1:R_LOW] +
            {{(TN_GRAD_W - R_LOW - 1) {1'b0}}, su_gy_low_q[R_LOW]},
        su_gy_low_q[R_LOW-1:0]
      };
      su_za_fin_q <= {
        su_za_q[47:R_LOW] + su_za_adj[47:R_LOW] + {{(47 - R_LOW) {1'b0}}, su_za_low_q[R_LOW]},
        su_za_low_q[R_LOW-1:5]
      };
    end
  end

  assign su_rec_gx = su_gx_fin_q;
  assign su_rec_gy = su_gy_fin_q;
  assign su_rec_za = su_za_fin_q;

endmodule
