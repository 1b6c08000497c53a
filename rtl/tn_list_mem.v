// List unit memory client: table clear, writes, write-back buffer and fills
//
// One write engine sends a burst at a time from five sources: the table clear,
// table-entry write-backs, combined chunk bursts, primitive records and
// draw-state records. Write-backs stay in a small buffer until their response
// arrives, and a fill for a tile found there takes the data from the buffer,
// so a table read never races a write of the same entry.

module tn_list_mem (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lm_start,
    input  wire [ 31:0] lm_pb_base,
    input  wire [ 31:0] lm_pool_base,
    input  wire [ 15:0] lm_table_beats,
    output wire         lm_idle,
    // records
    input  wire         lm_rec_valid,
    output wire         lm_rec_ready,
    input  wire [ 23:0] lm_rec_granule,
    input  wire [511:0] lm_rec_data,
    // draw-state records
    input  wire         lm_ds_valid,
    input  wire [  1:0] lm_ds_slot,
    input  wire [ 23:0] lm_ds_granule,
    output wire [  3:0] lm_ds_pending,
    output wire [  1:0] ls_slot_sel,
    input  wire [255:0] su_slot_state,
    // table-entry write-back
    input  wire         lm_vic_valid,
    input  wire [ 15:0] lm_vic_tile,
    input  wire [ 63:0] lm_vic_entry,
    output wire         lm_vic_room,
    input  wire [ 15:0] lm_fwd_tile,
    output wire         lm_fwd_hit,
    output wire [ 63:0] lm_fwd_entry,
    input  wire         lm_fwd_take,
    // fills
    input  wire         lm_fill_req_valid,
    input  wire [  4:0] lm_fill_req_line,
    input  wire [ 15:0] lm_fill_req_tile,
    output wire         lm_fill_valid,
    output wire [  4:0] lm_fill_line,
    output wire [ 63:0] lm_fill_entry,
    output wire         lm_fill_error,
    // combined chunk bursts
    input  wire         lm_burst_valid,
    input  wire [ 23:0] lm_burst_granule,
    input  wire [  1:0] lm_burst_first,
    input  wire [  1:0] lm_burst_last,
    output wire [  1:0] lm_burst_beat,
    input  wire [127:0] lm_burst_data,
    input  wire [ 15:0] lm_burst_strb,
    output wire         lm_burst_done,
    // memory client port
    output wire         ls_ar_valid,
    input  wire         ax_ls_ar_ready,
    output wire [ 31:0] ls_ar_addr,
    output wire [  7:0] ls_ar_len,
    input  wire         ax_ls_r_valid,
    output wire         ls_r_ready,
    input  wire [127:0] ax_ls_r_data,
    input  wire [  1:0] ax_ls_r_resp,
    // Fills are single beats, and tn_axi flags write errors itself.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         ax_ls_r_last,
    output wire         ls_aw_valid,
    input  wire         ax_ls_aw_ready,
    output wire [ 31:0] ls_aw_addr,
    output wire [  7:0] ls_aw_len,
    output wire         ls_w_valid,
    input  wire         ax_ls_w_ready,
    output wire [127:0] ls_w_data,
    output wire [ 15:0] ls_w_strb,
    output wire         ls_w_last,
    input  wire         ax_ls_b_valid,
    output wire         ls_b_ready,
    input  wire [  1:0] ax_ls_b_resp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VDEPTH = 8;
  localparam integer FILL_DEPTH = 8;
  localparam integer TRACK_DEPTH = 32;
  localparam [5:0] TRACK_FULL = 6'd32;
  localparam [3:0] VROOM_LEVEL = 4'd6;

  // write sources
  localparam [2:0] SRC_CLEAR = 3'd0;
  localparam [2:0] SRC_VICTIM = 3'd1;
  localparam [2:0] SRC_COMBINE = 3'd2;
  localparam [2:0] SRC_RECORD = 3'd3;
  localparam [2:0] SRC_STATE = 3'd4;

  // response kinds
  localparam [1:0] RSP_PLAIN = 2'd0;
  localparam [1:0] RSP_CLEAR = 2'd1;
  localparam [1:0] RSP_VICTIM = 2'd2;

  // table clear
  reg [31:0] lm_clear_addr;
  reg [15:0] lm_clear_left;
  reg [5:0] lm_clear_out;

  // record buffer
  reg lm_rec_full;
  reg [31:0] lm_rec_addr;
  reg [511:0] lm_rec_buf;

  // draw-state requests
  reg [3:0] lm_ds_req;
  reg [23:0] lm_ds_gran[0:3];

  // write-back buffer
  reg [15:0] lm_v_tile[0:VDEPTH-1];
  reg [63:0] lm_v_entry[0:VDEPTH-1];
  reg [VDEPTH-1:0] lm_v_used;
  reg [VDEPTH-1:0] lm_v_super;
  reg [2:0] lm_v_head;
  reg [2:0] lm_v_issue;
  reg [2:0] lm_v_tail;
  reg [3:0] lm_v_count;
  reg [3:0] lm_v_unissued;

  // write engine
  reg lm_wr_active;
  reg [2:0] lm_wr_src;
  reg [31:0] lm_wr_addr;
  reg [3:0] lm_wr_len;
  reg [3:0] lm_wr_beat;
  reg lm_wr_aw_done;
  reg lm_wr_w_done;
  reg [1:0] lm_wr_slot;
  reg [1:0] lm_wr_first;

  // response tracking
  wire [1:0] lm_track_kind;
  wire [5:0] lm_track_level;

  // Bursts start only below the tracking depth and fills are limited to the
  // fill FIFO depth by the caller, so these FIFO outputs are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lm_track_ready;
  wire lm_track_valid;
  wire lm_fr_ready;
  wire [$clog2(FILL_DEPTH+1)-1:0] lm_fr_level;
  wire lm_rt_ready;
  wire [$clog2(FILL_DEPTH+1)-1:0] lm_rt_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire lm_aw_fire = ls_aw_valid && ax_ls_aw_ready;
  wire lm_w_fire = ls_w_valid && ax_ls_w_ready;
  wire lm_w_last_fire = lm_w_fire && ls_w_last;
  wire lm_b_fire = ax_ls_b_valid;
  wire         lm_wr_finish = lm_wr_active && (lm_wr_aw_done || lm_aw_fire)
                              && (lm_wr_w_done || lm_w_last_fire);

  // pending draw-state slot, lowest first
  reg lm_ds_any;
  reg [1:0] lm_ds_pick;
  integer s;
  always @(*) begin
    lm_ds_any  = |lm_ds_req;
    lm_ds_pick = 2'd0;
    for (s = 3; s >= 0; s = s - 1) begin
      if (lm_ds_req[s]) lm_ds_pick = s[1:0];
    end
  end

  // clear burst length: at most 16 beats, never across 4 KiB
  wire [8:0] lm_to_4k = 9'd256 - {1'b0, lm_clear_addr[11:4]};
  wire [15:0] lm_clear_beats = (lm_clear_left < 16'd16) ? lm_clear_left : 16'd16;
  wire [ 4:0] lm_clear_len1 = ({7'd0, lm_to_4k} < lm_clear_beats) ? lm_to_4k[4:0]
                                                                  : lm_clear_beats[4:0];

  // source choice
  wire lm_can_start = !lm_wr_active && (lm_track_level < TRACK_FULL);
  wire lm_pick_clear = lm_clear_left != 16'd0;
  wire lm_pick_victim = !lm_pick_clear && (lm_v_unissued != 4'd0);
  wire lm_pick_combine = !lm_pick_clear && !lm_pick_victim && lm_burst_valid;
  wire lm_pick_record = !lm_pick_clear && !lm_pick_victim && !lm_burst_valid && lm_rec_full;
  wire lm_pick_state = !lm_pick_clear && !lm_pick_victim && !lm_burst_valid && !lm_rec_full
                       && lm_ds_any;
  wire lm_start_burst = lm_can_start && (lm_pick_clear || lm_pick_victim || lm_pick_combine
                                         || lm_pick_record || lm_pick_state);

  wire [31:0] lm_victim_addr = lm_pb_base + {13'd0, lm_v_tile[lm_v_issue][15:1], 4'd0};
  wire [31:0] lm_combine_addr = lm_pool_base + {2'd0, lm_burst_granule, lm_burst_first, 4'd0};
  wire [31:0] lm_state_addr = lm_pool_base + {2'd0, lm_ds_gran[lm_ds_pick], 6'd0};

  // write engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_wr_active  <= 1'b0;
      lm_wr_src     <= SRC_CLEAR;
      lm_wr_addr    <= 32'd0;
      lm_wr_len     <= 4'd0;
      lm_wr_beat    <= 4'd0;
      lm_wr_aw_done <= 1'b0;
      lm_wr_w_done  <= 1'b0;
      lm_wr_slot    <= 2'd0;
      lm_wr_first   <= 2'd0;
    end else begin
      if (lm_start_burst) begin
        lm_wr_active  <= 1'b1;
        lm_wr_beat    <= 4'd0;
        lm_wr_aw_done <= 1'b0;
        lm_wr_w_done  <= 1'b0;
        lm_wr_slot    <= lm_ds_pick;
        lm_wr_first   <= lm_burst_first;
        if (lm_pick_clear) begin
          lm_wr_src  <= SRC_CLEAR;
          lm_wr_addr <= lm_clear_addr;
          lm_wr_len  <= lm_clear_len1[3:0] - 4'd1;
        end else if (lm_pick_victim) begin
          lm_wr_src  <= SRC_VICTIM;
          lm_wr_addr <= lm_victim_addr;
          lm_wr_len  <= 4'd0;
        end else if (lm_pick_combine) begin
          lm_wr_src  <= SRC_COMBINE;
          lm_wr_addr <= lm_combine_addr;
          lm_wr_len  <= {2'b00, lm_burst_last - lm_burst_first};
        end else if (lm_pick_record) begin
          lm_wr_src  <= SRC_RECORD;
          lm_wr_addr <= lm_rec_addr;
          lm_wr_len  <= 4'd3;
        end else begin
          lm_wr_src  <= SRC_STATE;
          lm_wr_addr <= lm_state_addr;
          lm_wr_len  <= 4'd1;
        end
      end else if (lm_wr_finish) begin
        lm_wr_active <= 1'b0;
      end else begin
        if (lm_aw_fire) lm_wr_aw_done <= 1'b1;
        if (lm_w_last_fire) lm_wr_w_done <= 1'b1;
      end
      if (lm_w_fire) begin
        lm_wr_beat <= lm_wr_beat + 4'd1;
      end
    end
  end

  assign ls_aw_valid = lm_wr_active && !lm_wr_aw_done;
  assign ls_aw_addr  = lm_wr_addr;
  assign ls_aw_len   = {4'd0, lm_wr_len};
  assign ls_w_valid  = lm_wr_active && !lm_wr_w_done;
  assign ls_w_last   = (lm_wr_beat == lm_wr_len);

  // write data by source
  wire [1:0] lm_beat2 = lm_wr_beat[1:0];
  wire [63:0] lm_v_out = lm_v_entry[lm_v_issue];
  wire lm_v_odd = lm_v_tile[lm_v_issue][0];
  reg [127:0] lm_w_data;
  reg [15:0] lm_w_strb;
  always @(*) begin
    case (lm_wr_src)
      SRC_VICTIM: begin
        lm_w_data = {lm_v_out, lm_v_out};
        lm_w_strb = lm_v_odd ? 16'hFF00 : 16'h00FF;
      end
      SRC_COMBINE: begin
        lm_w_data = lm_burst_data;
        lm_w_strb = lm_burst_strb;
      end
      SRC_RECORD: begin
        lm_w_data = lm_rec_buf[lm_beat2*128+:128];
        lm_w_strb = 16'hFFFF;
      end
      SRC_STATE: begin
        lm_w_data = su_slot_state[lm_beat2[0]*128+:128];
        lm_w_strb = 16'hFFFF;
      end
      default: begin
        lm_w_data = 128'd0;
        lm_w_strb = 16'hFFFF;
      end
    endcase
  end

  assign ls_w_data     = lm_w_data;
  assign ls_w_strb     = lm_w_strb;
  assign ls_slot_sel   = lm_wr_slot;
  assign lm_burst_beat = lm_wr_first + lm_beat2;
  assign lm_burst_done = lm_wr_finish && (lm_wr_src == SRC_COMBINE);

  // table clear
  wire lm_clear_pick = lm_start_burst && lm_pick_clear;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_clear_addr <= 32'd0;
      lm_clear_left <= 16'd0;
      lm_clear_out  <= 6'd0;
    end else if (lm_start) begin
      lm_clear_addr <= lm_pb_base;
      lm_clear_left <= lm_table_beats;
      lm_clear_out  <= 6'd0;
    end else begin
      if (lm_clear_pick) begin
        lm_clear_addr <= lm_clear_addr + {23'd0, lm_clear_len1, 4'd0};
        lm_clear_left <= lm_clear_left - {11'd0, lm_clear_len1};
      end
      lm_clear_out <= lm_clear_out + {5'd0, lm_clear_pick}
                      - {5'd0, lm_b_fire && (lm_track_kind == RSP_CLEAR)};
    end
  end

  wire lm_clear_done = (lm_clear_left == 16'd0) && (lm_clear_out == 6'd0);

  // record buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_rec_full <= 1'b0;
    end else if (lm_rec_valid && lm_rec_ready) begin
      lm_rec_full <= 1'b1;
    end else if (lm_wr_finish && lm_wr_src == SRC_RECORD) begin
      lm_rec_full <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lm_rec_valid && lm_rec_ready) begin
      lm_rec_buf  <= lm_rec_data;
      lm_rec_addr <= lm_pool_base + {2'd0, lm_rec_granule, 6'd0};
    end
  end

  assign lm_rec_ready = !lm_rec_full;

  // draw-state requests, cleared once the data has gone out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_ds_req <= 4'd0;
    end else begin
      if (lm_wr_finish && lm_wr_src == SRC_STATE) begin
        lm_ds_req[lm_wr_slot] <= 1'b0;
      end
      if (lm_ds_valid) begin
        lm_ds_req[lm_ds_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lm_ds_valid) begin
      lm_ds_gran[lm_ds_slot] <= lm_ds_granule;
    end
  end

  assign lm_ds_pending = lm_ds_req;

  // write-back buffer
  wire lm_v_pop = lm_b_fire && (lm_track_kind == RSP_VICTIM);
  wire lm_v_issued = lm_wr_finish && (lm_wr_src == SRC_VICTIM);
  reg [VDEPTH-1:0] lm_fwd_match;
  reg [63:0] lm_fwd_data;
  integer v;
  always @(*) begin
    lm_fwd_data = 64'd0;
    for (v = 0; v < VDEPTH; v = v + 1) begin
      lm_fwd_match[v] = lm_v_used[v] && !lm_v_super[v] && (lm_v_tile[v] == lm_fwd_tile);
      if (lm_fwd_match[v]) lm_fwd_data = lm_fwd_data | lm_v_entry[v];
    end
  end

  assign lm_fwd_hit   = |lm_fwd_match;
  assign lm_fwd_entry = lm_fwd_data;
  assign lm_vic_room  = (lm_v_count <= VROOM_LEVEL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_v_used     <= {VDEPTH{1'b0}};
      lm_v_super    <= {VDEPTH{1'b0}};
      lm_v_head     <= 3'd0;
      lm_v_issue    <= 3'd0;
      lm_v_tail     <= 3'd0;
      lm_v_count    <= 4'd0;
      lm_v_unissued <= 4'd0;
    end else begin
      if (lm_fwd_take) begin
        lm_v_super <= lm_v_super | lm_fwd_match;
      end
      if (lm_vic_valid) begin
        lm_v_used[lm_v_tail]  <= 1'b1;
        lm_v_super[lm_v_tail] <= 1'b0;
        lm_v_tail             <= lm_v_tail + 3'd1;
      end
      if (lm_v_issued) begin
        lm_v_issue <= lm_v_issue + 3'd1;
      end
      if (lm_v_pop) begin
        lm_v_used[lm_v_head] <= 1'b0;
        lm_v_head            <= lm_v_head + 3'd1;
      end
      lm_v_count    <= lm_v_count + {3'd0, lm_vic_valid} - {3'd0, lm_v_pop};
      lm_v_unissued <= lm_v_unissued + {3'd0, lm_vic_valid} - {3'd0, lm_v_issued};
    end
  end

  always @(posedge clk) begin
    if (lm_vic_valid) begin
      lm_v_tile[lm_v_tail]  <= lm_vic_tile;
      lm_v_entry[lm_v_tail] <= lm_vic_entry;
    end
  end

  // response tracking, one entry per burst
  reg [1:0] lm_aw_kind;
  always @(*) begin
    case (lm_wr_src)
      SRC_CLEAR: lm_aw_kind = RSP_CLEAR;
      SRC_VICTIM: lm_aw_kind = RSP_VICTIM;
      default: lm_aw_kind = RSP_PLAIN;
    endcase
  end

  tn_fifo #(
      .WIDTH(2),
      .DEPTH(TRACK_DEPTH)
  ) u_write_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lm_aw_fire),
      .in_ready (lm_track_ready),
      .in_data  (lm_aw_kind),
      .out_valid(lm_track_valid),
      .out_ready(lm_b_fire),
      .out_data (lm_track_kind),
      .level    (lm_track_level)
  );

  assign ls_b_ready = 1'b1;

  // fills
  wire lm_ar_fire = ls_ar_valid && ax_ls_ar_ready;
  wire [37:0] lm_fill_req_data = {
    lm_fill_req_line, lm_fill_req_tile[0], lm_pb_base + {13'd0, lm_fill_req_tile[15:1], 4'd0}
  };
  wire lm_fr_valid;
  wire [37:0] lm_fr_data;

  tn_fifo #(
      .WIDTH(38),
      .DEPTH(FILL_DEPTH)
  ) u_fill_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lm_fill_req_valid),
      .in_ready (lm_fr_ready),
      .in_data  (lm_fill_req_data),
      .out_valid(lm_fr_valid),
      .out_ready(lm_ar_fire),
      .out_data (lm_fr_data),
      .level    (lm_fr_level)
  );

  assign ls_ar_valid = lm_fr_valid && lm_clear_done;
  assign ls_ar_addr  = lm_fr_data[31:0];
  assign ls_ar_len   = 8'd0;

  wire lm_rt_valid;
  wire [5:0] lm_rt_data;

  tn_fifo #(
      .WIDTH(6),
      .DEPTH(FILL_DEPTH)
  ) u_fill_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lm_ar_fire),
      .in_ready (lm_rt_ready),
      .in_data  (lm_fr_data[37:32]),
      .out_valid(lm_rt_valid),
      .out_ready(ax_ls_r_valid),
      .out_data (lm_rt_data),
      .level    (lm_rt_level)
  );

  assign ls_r_ready = 1'b1;
  assign lm_fill_valid = ax_ls_r_valid;
  assign lm_fill_line = lm_rt_data[5:1];
  assign lm_fill_entry = lm_rt_data[0] ? ax_ls_r_data[127:64] : ax_ls_r_data[63:0];
  assign lm_fill_error = (ax_ls_r_resp != TN_RESP_OKAY);

  assign lm_idle = lm_clear_done && !lm_rec_full && (lm_ds_req == 4'd0) && (lm_v_count == 4'd0)
                   && !lm_wr_active && (lm_track_level == 6'd0) && !lm_fr_valid && !lm_rt_valid;

endmodule
