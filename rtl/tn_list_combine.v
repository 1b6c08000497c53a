// Write-combining buffer for chunk words
//
// Up to three 32-bit chunk words arrive per clock and queue in flops. They
// drain one per clock into chunk-sized entries, so the words of one chunk leave
// as a single burst of up to four beats with byte strobes. An entry is sealed
// when its chunk is full, on flush, or when a word needs room, in which case
// the open entry touched longest ago goes first. Sealed entries are offered to
// the write engine one at a time and freed when their last beat has gone.

module tn_list_combine (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  2:0] lc_word_valid,
    input  wire [ 71:0] lc_word_granule,
    input  wire [ 11:0] lc_word_index,
    input  wire [ 95:0] lc_word_data,
    output wire         lc_room,
    input  wire         lc_flush,
    output wire         lc_idle,
    // burst offer
    output wire         lc_burst_valid,
    output wire [  1:0] lc_burst_entry,
    output wire [ 23:0] lc_burst_granule,
    output wire [  1:0] lc_burst_first,
    output wire [  1:0] lc_burst_last,
    input  wire         lc_burst_take,
    // data of an issued burst
    input  wire [  1:0] lc_read_entry,
    input  wire [  1:0] lc_read_beat,
    output wire [127:0] lc_read_data,
    output wire [ 15:0] lc_read_strb,
    input  wire         lc_burst_done,
    input  wire [  1:0] lc_done_entry
);

  localparam integer QDEPTH = 16;
  localparam integer NENT = 4;
  localparam integer GW = 24;
  localparam [4:0] QROOM_LEVEL = 5'd7;
  localparam [3:0] LINK_WORD = 4'd15;

  // word queue
  reg [  GW-1:0] lc_q_granule[0:QDEPTH-1];
  reg [     3:0] lc_q_index  [0:QDEPTH-1];
  reg [    31:0] lc_q_data   [0:QDEPTH-1];
  reg [     3:0] lc_q_wr;
  reg [     3:0] lc_q_rd;
  reg [     4:0] lc_q_level;

  // entries
  reg [NENT-1:0] lc_e_valid;
  reg [NENT-1:0] lc_e_sealed;
  reg [NENT-1:0] lc_e_issued;
  reg [NENT-1:0] lc_e_older  [  0:NENT-1];
  reg [  GW-1:0] lc_e_granule[  0:NENT-1];
  reg [    15:0] lc_e_mask   [  0:NENT-1];
  reg [   511:0] lc_e_data   [  0:NENT-1];

  // sixteen words, so the pointers wrap on their own
  function automatic [3:0] wrap_add;
    input [3:0] ptr;
    input [1:0] step;
    begin
      wrap_add = ptr + {2'b00, step};
    end
  endfunction

  // queue push, words arrive packed from port 0
  wire [1:0] lc_push_count = {1'b0, lc_word_valid[0]} + {1'b0, lc_word_valid[1]}
                             + {1'b0, lc_word_valid[2]};
  wire lc_pop;

  integer j;
  always @(posedge clk) begin
    for (j = 0; j < 3; j = j + 1) begin
      if (lc_word_valid[j]) begin
        lc_q_granule[wrap_add(lc_q_wr, j[1:0])] <= lc_word_granule[j*GW+:GW];
        lc_q_index[wrap_add(lc_q_wr, j[1:0])]   <= lc_word_index[j*4+:4];
        lc_q_data[wrap_add(lc_q_wr, j[1:0])]    <= lc_word_data[j*32+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_q_wr    <= 4'd0;
      lc_q_rd    <= 4'd0;
      lc_q_level <= 5'd0;
    end else begin
      lc_q_wr    <= wrap_add(lc_q_wr, lc_push_count);
      lc_q_rd    <= wrap_add(lc_q_rd, {1'b0, lc_pop});
      lc_q_level <= lc_q_level + {3'b000, lc_push_count} - {4'b0000, lc_pop};
    end
  end

  // Room for the words of an eviction's second clock and of one more
  // operation behind it, which can be an eviction too: three times three
  // words.
  assign lc_room = (lc_q_level <= QROOM_LEVEL);

  // head word against the entries
  wire [GW-1:0] lc_h_granule = lc_q_granule[lc_q_rd];
  wire [3:0] lc_h_index = lc_q_index[lc_q_rd];
  wire [31:0] lc_h_data = lc_q_data[lc_q_rd];
  wire lc_h_valid = (lc_q_level != 5'd0);

  wire [NENT-1:0] lc_open = lc_e_valid & ~lc_e_sealed;
  wire [NENT-1:0] lc_ready = lc_e_sealed & ~lc_e_issued;

  reg [NENT-1:0] lc_match;
  reg [NENT-1:0] lc_oldest;
  reg [1:0] lc_match_idx;
  reg [1:0] lc_free_idx;
  reg [1:0] lc_oldest_idx;
  reg [1:0] lc_offer_idx;
  integer e;
  integer f;
  always @(*) begin
    lc_match_idx  = 2'd0;
    lc_free_idx   = 2'd0;
    lc_oldest_idx = 2'd0;
    lc_offer_idx  = 2'd0;
    for (e = NENT - 1; e >= 0; e = e - 1) begin
      lc_match[e]  = lc_open[e] && (lc_e_granule[e] == lc_h_granule);
      lc_oldest[e] = lc_open[e];
      for (f = 0; f < NENT; f = f + 1) begin
        if (f != e && lc_open[f] && !lc_e_older[e][f]) lc_oldest[e] = 1'b0;
      end
      if (lc_match[e]) lc_match_idx = e[1:0];
      if (!lc_e_valid[e]) lc_free_idx = e[1:0];
      if (lc_oldest[e]) lc_oldest_idx = e[1:0];
      if (lc_ready[e]) lc_offer_idx = e[1:0];
    end
  end

  wire lc_any_match = |lc_match;
  wire lc_any_free = !(&lc_e_valid);
  wire [1:0] lc_target = lc_any_match ? lc_match_idx : lc_free_idx;
  assign lc_pop = lc_h_valid && (lc_any_match || lc_any_free);
  wire lc_make_room = lc_h_valid && !lc_any_match && !lc_any_free && (|lc_open);

  // entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_e_valid  <= {NENT{1'b0}};
      lc_e_sealed <= {NENT{1'b0}};
      lc_e_issued <= {NENT{1'b0}};
    end else begin
      if (lc_pop) begin
        lc_e_valid[lc_target] <= 1'b1;
        if (lc_h_index == LINK_WORD) begin
          lc_e_sealed[lc_target] <= 1'b1;
        end
      end
      if (lc_make_room) begin
        lc_e_sealed[lc_oldest_idx] <= 1'b1;
      end
      if (lc_flush) begin
        lc_e_sealed <= lc_e_sealed | lc_e_valid;
      end
      if (lc_burst_take) begin
        lc_e_issued[lc_offer_idx] <= 1'b1;
      end
      if (lc_burst_done) begin
        lc_e_valid[lc_done_entry]  <= 1'b0;
        lc_e_sealed[lc_done_entry] <= 1'b0;
        lc_e_issued[lc_done_entry] <= 1'b0;
      end
    end
  end

  // Age order of the entries: the one a word just went to becomes the newest.
  integer a;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < NENT; a = a + 1) begin
        lc_e_older[a] <= {NENT{1'b0}};
      end
    end else if (lc_pop) begin
      for (a = 0; a < NENT; a = a + 1) begin
        if (a[1:0] == lc_target) begin
          lc_e_older[a] <= {NENT{1'b0}};
        end else begin
          lc_e_older[a][lc_target] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (lc_pop) begin
      lc_e_granule[lc_target] <= lc_h_granule;
      if (lc_any_match) begin
        lc_e_mask[lc_target] <= lc_e_mask[lc_target] | (16'd1 << lc_h_index);
      end else begin
        lc_e_mask[lc_target] <= 16'd1 << lc_h_index;
      end
      lc_e_data[lc_target][lc_h_index*32+:32] <= lc_h_data;
    end
  end

  // offered burst
  wire [15:0] lc_o_mask = lc_e_mask[lc_offer_idx];
  wire [3:0] lc_beat_used = {|lc_o_mask[15:12], |lc_o_mask[11:8], |lc_o_mask[7:4], |lc_o_mask[3:0]};
  reg [1:0] lc_first;
  reg [1:0] lc_last;
  integer b;
  always @(*) begin
    lc_first = 2'd0;
    lc_last  = 2'd0;
    for (b = 3; b >= 0; b = b - 1) begin
      if (lc_beat_used[b]) lc_first = b[1:0];
    end
    for (b = 0; b < 4; b = b + 1) begin
      if (lc_beat_used[b]) lc_last = b[1:0];
    end
  end

  assign lc_burst_valid   = |lc_ready;
  assign lc_burst_entry   = lc_offer_idx;
  assign lc_burst_granule = lc_e_granule[lc_offer_idx];
  assign lc_burst_first   = lc_first;
  assign lc_burst_last    = lc_last;

  // beats of an issued burst
  wire [15:0] lc_r_mask = lc_e_mask[lc_read_entry];
  wire [ 3:0] lc_beat_mask = lc_r_mask[lc_read_beat*4+:4];

  assign lc_read_data = lc_e_data[lc_read_entry][lc_read_beat*128+:128];
  assign lc_read_strb = {
    {4{lc_beat_mask[3]}}, {4{lc_beat_mask[2]}}, {4{lc_beat_mask[1]}}, {4{lc_beat_mask[0]}}
  };
  assign lc_idle = (lc_q_level == 5'd0) && !(|lc_e_valid);

endmodule
