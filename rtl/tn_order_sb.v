// Per-position scoreboard of pending late quads

module tn_order_sb #(
    parameter integer NPOS = 256
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       inc,
    input  wire [7:0] inc_pos,
    input  wire       dec_test,
    input  wire [7:0] dec_test_pos,
    input  wire       dec_drop,
    input  wire [7:0] dec_drop_pos,
    input  wire       dec_hand,
    input  wire [7:0] query_pos,
    output wire       busy,
    output wire       any
);

  // A count holds the late quads of one position that are decided and not yet
  // tested. They sit in the ordered queue (128), in tn_rast's issue stages
  // or in the release back end (r1, r2 and 8 word slots), and position 0 also
  // counts the pending handovers, which are queue entries too. That stays
  // well below 255, so eight bits never wrap.
  localparam integer COUNT_W = 8;
  localparam integer POS_SPACE = 256;

  // Every change lands one clock late, which takes tn_rast's decision and
  // tn_tile's answer and ready out of the counter cycle. The busy answer
  // bypasses the held increment. A late decrement only keeps a position busy
  // longer. Positions are held as two one-hot halves, so each counter decodes
  // its own position with a single AND.
  localparam integer HALF = 16;

  reg [HALF-1:0] inc_hi_q;
  reg [HALF-1:0] inc_lo_q;
  reg [HALF-1:0] test_hi_q;
  reg [HALF-1:0] test_lo_q;
  reg [HALF-1:0] drop_hi_q;
  reg [HALF-1:0] drop_lo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_hi_q  <= {HALF{1'b0}};
      inc_lo_q  <= {HALF{1'b0}};
      test_hi_q <= {HALF{1'b0}};
      test_lo_q <= {HALF{1'b0}};
      drop_hi_q <= {HALF{1'b0}};
      drop_lo_q <= {HALF{1'b0}};
    end else begin
      inc_hi_q  <= {{(HALF - 1) {1'b0}}, inc} << inc_pos[7:4];
      inc_lo_q  <= {{(HALF - 1) {1'b0}}, inc} << inc_pos[3:0];
      test_hi_q <= {{(HALF - 1) {1'b0}}, dec_test} << dec_test_pos[7:4];
      test_lo_q <= {{(HALF - 1) {1'b0}}, dec_test} << dec_test_pos[3:0];
      drop_hi_q <= {{(HALF - 1) {1'b0}}, dec_drop} << dec_drop_pos[7:4];
      drop_lo_q <= {{(HALF - 1) {1'b0}}, dec_drop} << dec_drop_pos[3:0];
    end
  end

  // counters
  wire [NPOS-1:0] pending;

  genvar pos;
  generate
    for (pos = 0; pos < NPOS; pos = pos + 1) begin : g_pos
      reg  [COUNT_W-1:0] count_q;
      wire               up;
      wire               down_test = test_hi_q[pos/HALF] && test_lo_q[pos%HALF];
      wire               down_drop = drop_hi_q[pos/HALF] && drop_lo_q[pos%HALF];

      wire               down_hand;

      // Position 0 counts at once, so a handover count is in place by the time
      // tn_rast's late TILE item is queued, even in the same clock. It loses
      // the count in the clock the buffer passes to the new tile.
      if (pos == 0) begin : g_now
        assign up = inc && (inc_pos == 8'd0);
        assign down_hand = dec_hand;
      end else begin : g_late
        assign up = inc_hi_q[pos/HALF] && inc_lo_q[pos%HALF];
        assign down_hand = 1'b0;
      end

      wire [COUNT_W-1:0] step = {{(COUNT_W - 1) {1'b0}}, up}
                              - {{(COUNT_W - 1) {1'b0}}, down_test}
                              - {{(COUNT_W - 1) {1'b0}}, down_drop}
                              - {{(COUNT_W - 1) {1'b0}}, down_hand};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
        end else if (up || down_test || down_drop || down_hand) begin
          count_q <= count_q + step;
        end
      end

      assign pending[pos] = (count_q != {COUNT_W{1'b0}});
    end
  endgenerate

  // positions above a cut-down scoreboard never count
  wire [POS_SPACE-1:0] pending_all;

  generate
    if (NPOS < POS_SPACE) begin : g_cut
      assign pending_all = {{(POS_SPACE - NPOS) {1'b0}}, pending};
    end else begin : g_full
      assign pending_all = pending;
    end
  endgenerate

  assign busy = pending_all[query_pos] || (inc_hi_q[query_pos[7:4]] && inc_lo_q[query_pos[3:0]]);

  // The flag is registered to keep the 256-input reduction out of tn_rast's
  // cycle. It includes the increments not yet counted, so it is never low
  // while a late quad is pending, and it falls two clocks after the last
  // count.
  reg any_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_q <= 1'b0;
    end else begin
      any_q <= (|pending) || (|inc_hi_q) || inc;
    end
  end

  assign any = any_q;

endmodule
