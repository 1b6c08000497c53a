// Setup slow-path divider: the quotient of one steep gradient, two bits per clock
//
// We divide n * 2^24 by a with two restoring steps chained in each clock. The caller
// aligns the numerator, keeps a steady for the whole division and rounds the raw
// quotient. Only the low 50 quotient bits are kept, which covers the 48 that the plane
// needs.

module tn_setup_div (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [46:0] start_num,
    input  wire [43:0] start_rem,
    input  wire [ 5:0] start_count,
    input  wire [43:0] area,
    output wire        idle,

    input  wire        take,
    output wire        done,
    output reg  [49:0] quot
);

  localparam integer REM_W = 44;
  localparam integer NUM_W = 47;
  localparam integer QUOT_W = 50;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg [      1:0] state_q;
  reg [NUM_W-1:0] num_q;
  reg [      5:0] count_q;
  reg [REM_W-1:0] rem_q;

  assign idle = (state_q == ST_IDLE);
  assign done = (state_q == ST_DONE);

  // two restoring steps per clock
  wire [REM_W:0] shifted_a = {rem_q, num_q[NUM_W-1]};
  wire [REM_W+1:0] diff_a = {1'b0, shifted_a} - {2'b00, area};
  wire fits_a = !diff_a[REM_W+1];
  wire [REM_W-1:0] reduced_a = fits_a ? diff_a[REM_W-1:0] : shifted_a[REM_W-1:0];

  wire [REM_W:0] shifted_b = {reduced_a, num_q[NUM_W-2]};
  wire [REM_W+1:0] diff_b = {1'b0, shifted_b} - {2'b00, area};
  wire fits_b = !diff_b[REM_W+1];
  wire [REM_W-1:0] reduced = fits_b ? diff_b[REM_W-1:0] : shifted_b[REM_W-1:0];
  wire [1:0] digit = {fits_a, fits_b};

  wire last_step = (count_q == 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (start) begin
      state_q <= ST_RUN;
    end else if ((state_q == ST_RUN) && last_step) begin
      state_q <= ST_DONE;
    end else if (done && take) begin
      state_q <= ST_IDLE;
    end
  end

  // zeros follow the numerator, as the low 24 bits of n * 2^24
  always @(posedge clk) begin
    if (start) begin
      num_q   <= start_num;
      count_q <= start_count;
      rem_q   <= start_rem;
      quot    <= {QUOT_W{1'b0}};
    end else if (state_q == ST_RUN) begin
      num_q   <= num_q << 2;
      count_q <= count_q - 6'd1;
      rem_q   <= reduced;
      quot    <= {quot[QUOT_W-3:0], digit};
    end
  end

endmodule
