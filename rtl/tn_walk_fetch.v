// Walker back end: record and draw-state fetch, ordered output to tn_rast
//
// Commands from the front end are issued in order on the record port. A run
// is fetched in bursts of up to four records into a ring of record slots, and
// a draw state is looked up in a four-line cache keyed by granule and fetched
// on a miss. Both live in four 128-bit lane RAMs, one beat per lane, and
// responses on one ID come back in issue order, so the ring needs no tags. An
// output queue keeps the items in list order, and the RAM read register is
// the output stage for records and states, so one item leaves per clock.

module tn_walk_fetch #(
    parameter integer NSLOT  = 60,
    parameter integer SLOT_W = 6
) (
    input wire        clk,
    input wire        rst_n,
    input wire        wk_start,
    input wire [31:0] wk_pool_base,

    // commands from the front end
    input  wire        wk_cmd_valid,
    output wire        wk_cmd_ready,
    input  wire [ 1:0] wk_cmd_kind,
    input  wire [35:0] wk_cmd_data,

    // record memory port
    output wire         wk_rec_ar_valid,
    input  wire         ax_wkr_ar_ready,
    output wire [ 31:0] wk_rec_ar_addr,
    output wire [  7:0] wk_rec_ar_len,
    input  wire         ax_wkr_r_valid,
    output wire         wk_rec_r_ready,
    input  wire [127:0] ax_wkr_r_data,
    // only resp bit 1 marks an error, EXOKAY never comes back
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] ax_wkr_r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         ax_wkr_r_last,

    // items to tn_rast
    output wire         wk_rs_valid,
    input  wire         rs_wk_ready,
    output wire [  1:0] wk_rs_kind,
    output wire [511:0] wk_rs_data
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMD_W = 2 + TN_TD_W;
  localparam integer OQ_W = 2 + TN_TD_W;
  localparam integer OQ_DEPTH = 16;
  localparam integer OQ_ADDR_W = 4;
  localparam integer NLINE = 4;
  localparam integer REF_W = 5;
  localparam integer BURST_RECS = 4;
  localparam integer BEAT_W = TN_AXI_DATA_W;
  localparam integer REC_BEATS = TN_RECORD_W / BEAT_W;

  localparam [1:0] IS_CMD = 2'd0;
  localparam [1:0] IS_LOOKUP = 2'd1;
  localparam [1:0] IS_STATE = 2'd2;
  localparam [1:0] IS_RUN = 2'd3;

  // Ring pointers hold a slot index and a wrap bit. The ring need not be a
  // power of two, because the top NLINE rows of the RAMs hold the state lines.
  function automatic [SLOT_W:0] ring_next;
    input [SLOT_W:0] pointer;
    begin
      if (pointer[SLOT_W-1:0] == NSLOT[SLOT_W-1:0] - 1'b1) begin
        ring_next = {!pointer[SLOT_W], {SLOT_W{1'b0}}};
      end else begin
        ring_next = pointer + 1'b1;
      end
    end
  endfunction

  integer             line;
  integer             step;
  integer             index;
  integer             entry;

  // ---------------------------------------------------------------------------
  // command queue

  wire    [CMD_W-1:0] wk_cmd_head;
  wire                wk_cmd_empty;
  wire                wk_cmd_full;
  wire                wk_cmd_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // only the fullness of the command queue matters here
  tn_walk_fifo #(
      .WIDTH (CMD_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_cmd_valid && !wk_cmd_full),
      .push_data({wk_cmd_kind, wk_cmd_data}),
      .pop      (wk_cmd_pop),
      .head     (wk_cmd_head),
      .empty    (wk_cmd_empty),
      .full     (wk_cmd_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wk_cmd_ready = !wk_cmd_full;

  wire [      1:0] wk_head_kind = wk_cmd_head[CMD_W-1-:2];
  wire [     23:0] wk_head_gran = wk_cmd_head[23:0];
  wire [      6:0] wk_head_len = wk_cmd_head[30:24];

  // ---------------------------------------------------------------------------
  // draw-state cache

  reg  [      1:0] wk_is_q;
  reg  [     23:0] wk_is_gran_q;
  reg  [     31:0] wk_is_addr_q;
  reg  [      6:0] wk_is_left_q;
  reg              wk_is_hit_q;
  reg  [      1:0] wk_is_line_q;
  reg  [ SLOT_W:0] wk_resv_q;
  reg              wk_ar_valid_q;
  reg  [     31:0] wk_ar_addr_q;
  reg  [      7:0] wk_ar_len_q;

  reg  [NLINE-1:0] wk_line_valid_q;
  reg  [NLINE-1:0] wk_line_filled_q;
  reg  [NLINE-1:0] wk_line_err_q;
  reg  [     23:0] wk_line_tag_q                          [0:NLINE-1];
  reg  [REF_W-1:0] wk_line_ref_q                          [0:NLINE-1];
  reg  [      1:0] wk_victim_last_q;

  // lookup
  reg              wk_hit;
  reg  [      1:0] wk_hit_line;

  always @(*) begin
    wk_hit      = 1'b0;
    wk_hit_line = 2'd0;
    for (line = 0; line < NLINE; line = line + 1) begin
      if (wk_line_valid_q[line] && (wk_line_tag_q[line] == wk_is_gran_q)) begin
        wk_hit      = 1'b1;
        wk_hit_line = line[1:0];
      end
    end
  end

  // Victims rotate so that the states of neighboring tiles survive a while,
  // and a line still named by a queued STATE item is never replaced.
  reg       wk_victim_any;
  reg [1:0] wk_victim;
  reg [1:0] wk_victim_probe;

  always @(*) begin
    wk_victim_any = 1'b0;
    wk_victim     = 2'd0;
    for (step = NLINE - 1; step >= 0; step = step - 1) begin
      wk_victim_probe = wk_victim_last_q + 2'd1 + step[1:0];
      if (wk_line_ref_q[wk_victim_probe] == {REF_W{1'b0}}) begin
        wk_victim_any = 1'b1;
        wk_victim     = wk_victim_probe;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // issue

  wire wk_oq_full;
  wire wk_rord_full;
  wire wk_ar_free = !wk_ar_valid_q || ax_wkr_ar_ready;

  // records per burst: at most four, the run's rest, and what fits before 4 KiB
  wire [2:0] wk_to_page = (wk_is_addr_q[11:6] > 6'd60) ? 3'd0 - wk_is_addr_q[8:6] : BURST_RECS[2:0];
  wire [2:0] wk_left_cap = (wk_is_left_q > BURST_RECS[6:0]) ? BURST_RECS[2:0] : wk_is_left_q[2:0];
  wire [2:0] wk_nrec = (wk_to_page < wk_left_cap) ? wk_to_page : wk_left_cap;
  wire [SLOT_W:0] wk_free = NSLOT[SLOT_W:0] - wk_resv_q;

  wire wk_cmd_take = (wk_is_q == IS_CMD) && !wk_cmd_empty;
  wire wk_push_mark = wk_cmd_take && !wk_oq_full &&
                      ((wk_head_kind == TN_WK_TILE_BEGIN) || (wk_head_kind == TN_WK_TILE_END));
  wire wk_push_run = wk_cmd_take && !wk_oq_full && (wk_head_kind == TN_WK_PRIM);
  wire wk_take_st = wk_cmd_take && (wk_head_kind == TN_WK_STATE);
  wire wk_st_hit = (wk_is_q == IS_STATE) && wk_is_hit_q && !wk_oq_full;
  wire wk_st_miss   = (wk_is_q == IS_STATE) && !wk_is_hit_q && !wk_oq_full && wk_victim_any &&
                      wk_ar_free && !wk_rord_full;
  wire wk_run_issue = (wk_is_q == IS_RUN) && (wk_free >= {{(SLOT_W - 2) {1'b0}}, wk_nrec}) && wk_ar_free &&
                      !wk_rord_full;
  wire wk_st_line_push = wk_st_hit || wk_st_miss;
  wire [1:0] wk_st_line = wk_is_hit_q ? wk_is_line_q : wk_victim;

  assign wk_cmd_pop = wk_push_mark || wk_push_run || wk_take_st;

  wire wk_oq_push = wk_push_mark || wk_push_run || wk_st_line_push;
  wire [OQ_W-1:0] wk_oq_in = wk_st_line_push ? {TN_WK_STATE, {(TN_TD_W - 2) {1'b0}}, wk_st_line} :
      wk_push_run ? {TN_WK_PRIM, {(TN_TD_W - 7) {1'b0}}, wk_head_len} :
      {wk_head_kind, wk_cmd_head[TN_TD_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_is_q      <= IS_CMD;
      wk_is_gran_q <= 24'd0;
      wk_is_addr_q <= 32'd0;
      wk_is_left_q <= 7'd0;
      wk_is_hit_q  <= 1'b0;
      wk_is_line_q <= 2'd0;
    end else if (wk_start) begin
      wk_is_q <= IS_CMD;
    end else begin
      case (wk_is_q)
        IS_CMD: begin
          if (wk_take_st) begin
            wk_is_gran_q <= wk_head_gran;
            wk_is_q      <= IS_LOOKUP;
          end else if (wk_push_run) begin
            wk_is_addr_q <= wk_pool_base + {2'd0, wk_head_gran, 6'd0};
            wk_is_left_q <= wk_head_len;
            wk_is_q      <= IS_RUN;
          end
        end
        IS_LOOKUP: begin
          wk_is_hit_q  <= wk_hit;
          wk_is_line_q <= wk_hit_line;
          wk_is_addr_q <= wk_pool_base + {2'd0, wk_is_gran_q, 6'd0};
          wk_is_q      <= IS_STATE;
        end
        IS_STATE: begin
          if (wk_st_line_push) begin
            wk_is_q <= IS_CMD;
          end
        end
        IS_RUN: begin
          if (wk_run_issue) begin
            wk_is_addr_q <= wk_is_addr_q + {23'd0, wk_nrec, 6'd0};
            wk_is_left_q <= wk_is_left_q - {4'd0, wk_nrec};
            if (wk_is_left_q == {4'd0, wk_nrec}) begin
              wk_is_q <= IS_CMD;
            end
          end
        end
        default: wk_is_q <= IS_CMD;
      endcase
    end
  end

  // record port address register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ar_valid_q <= 1'b0;
      wk_ar_addr_q  <= 32'd0;
      wk_ar_len_q   <= 8'd0;
    end else if (wk_start) begin
      wk_ar_valid_q <= 1'b0;
    end else if (wk_st_miss) begin
      wk_ar_valid_q <= 1'b1;
      wk_ar_addr_q  <= wk_is_addr_q;
      wk_ar_len_q   <= 8'd1;
    end else if (wk_run_issue) begin
      wk_ar_valid_q <= 1'b1;
      wk_ar_addr_q  <= wk_is_addr_q;
      wk_ar_len_q   <= {3'd0, wk_nrec, 2'd0} - 8'd1;
    end else if (ax_wkr_ar_ready) begin
      wk_ar_valid_q <= 1'b0;
    end
  end

  assign wk_rec_ar_valid = wk_ar_valid_q;
  assign wk_rec_ar_addr  = wk_ar_addr_q;
  assign wk_rec_ar_len   = wk_ar_len_q;

  // ---------------------------------------------------------------------------
  // responses in issue order

  reg                  wk_r_ready_q;
  reg                  wk_st_beat_q;
  reg                  wk_st_err_q;
  reg  [     SLOT_W:0] wk_wr_q;
  reg  [REC_BEATS-1:0] wk_wr_lane_q;
  reg                  wk_rec_err_q;
  reg  [    NSLOT-1:0] wk_slot_err_q;
  wire [          2:0] wk_rord_head;
  wire                 wk_rord_empty;

  wire                 wk_r_beat = ax_wkr_r_valid && wk_r_ready_q && !wk_rord_empty;
  wire                 wk_r_state = wk_rord_head[2];
  wire [          1:0] wk_r_line = wk_rord_head[1:0];
  wire                 wk_r_err = ax_wkr_r_resp[1];
  wire                 wk_st_beat = wk_r_beat && wk_r_state;
  wire                 wk_rc_beat = wk_r_beat && !wk_r_state;
  wire                 wk_rc_done = wk_rc_beat && wk_wr_lane_q[REC_BEATS-1];

  /* verilator lint_off PINCONNECTEMPTY */
  // outstanding bursts are bounded by the record and line reservations
  tn_walk_fifo #(
      .WIDTH (3),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_rord (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_st_miss || wk_run_issue),
      .push_data({wk_st_miss, wk_victim}),
      .pop      (wk_r_beat && ax_wkr_r_last),
      .head     (wk_rord_head),
      .empty    (wk_rord_empty),
      .full     (wk_rord_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_r_ready_q  <= 1'b0;
      wk_st_beat_q  <= 1'b0;
      wk_st_err_q   <= 1'b0;
      wk_wr_q       <= {(SLOT_W + 1) {1'b0}};
      wk_wr_lane_q  <= {{(REC_BEATS - 1) {1'b0}}, 1'b1};
      wk_rec_err_q  <= 1'b0;
      wk_slot_err_q <= {NSLOT{1'b0}};
    end else begin
      wk_r_ready_q <= 1'b1;
      if (wk_start) begin
        wk_st_beat_q <= 1'b0;
        wk_st_err_q  <= 1'b0;
        wk_wr_q      <= {(SLOT_W + 1) {1'b0}};
        wk_wr_lane_q <= {{(REC_BEATS - 1) {1'b0}}, 1'b1};
        wk_rec_err_q <= 1'b0;
      end else begin
        if (wk_st_beat) begin
          wk_st_beat_q <= ax_wkr_r_last ? 1'b0 : !wk_st_beat_q;
          wk_st_err_q  <= ax_wkr_r_last ? 1'b0 : (wk_st_err_q || wk_r_err);
        end
        if (wk_rc_beat) begin
          wk_wr_lane_q <= {wk_wr_lane_q[REC_BEATS-2:0], wk_wr_lane_q[REC_BEATS-1]};
          wk_rec_err_q <= wk_rc_done ? 1'b0 : (wk_rec_err_q || wk_r_err);
        end
        if (wk_rc_done) begin
          wk_slot_err_q[wk_wr_q[SLOT_W-1:0]] <= wk_rec_err_q || wk_r_err;
          wk_wr_q                            <= ring_next(wk_wr_q);
        end
      end
    end
  end

  assign wk_rec_r_ready = wk_r_ready_q;

  // ---------------------------------------------------------------------------
  // record buffer

  // The lane RAMs hold the record ring in their low rows and the draw-state
  // cache lines in the top NLINE rows, so states need no flop copy. Each beat
  // is written whole into its own lane, so no write mask fans out from logic,
  // and a record or a state still leaves in one read.
  localparam integer RAM_DEPTH = 1 << SLOT_W;
  localparam integer RAM_AW = SLOT_W;

  reg [SLOT_W:0] wk_rd_q;
  reg [6:0] wk_run_q;
  wire [TN_RECORD_W-1:0] wk_ram_rd_data;
  wire [RAM_AW-1:0] wk_ram_rd_addr;
  wire wk_ram_rd;

  wire [   RAM_AW-1:0] wk_ram_wr_addr = wk_r_state ? {{(SLOT_W - 2) {1'b1}}, wk_r_line} : wk_wr_q[SLOT_W-1:0];
  wire [REC_BEATS-1:0] wk_lane_wr = ({REC_BEATS{wk_rc_beat}} & wk_wr_lane_q) |
                                    {{(REC_BEATS - 2) {1'b0}}, wk_st_beat && wk_st_beat_q,
                                     wk_st_beat && !wk_st_beat_q};

  genvar lane;
  generate
    for (lane = 0; lane < REC_BEATS; lane = lane + 1) begin : g_lane
      tn_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (BEAT_W),
          .ADDR_W(RAM_AW)
      ) u_records (
          .clk    (clk),
          .wr_en  (wk_lane_wr[lane]),
          .wr_addr(wk_ram_wr_addr),
          .wr_data(ax_wkr_r_data),
          .wr_mask({BEAT_W{1'b1}}),
          .rd_en  (wk_ram_rd),
          .rd_addr(wk_ram_rd_addr),
          .rd_data(wk_ram_rd_data[lane*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // output queue

  wire [OQ_W-1:0] wk_oq_head;
  wire            wk_oq_empty;
  wire            wk_oq_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // only empty and full are needed
  tn_walk_fifo #(
      .WIDTH (OQ_W),
      .DEPTH (OQ_DEPTH),
      .ADDR_W(OQ_ADDR_W)
  ) u_oq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wk_start),
      .push     (wk_oq_push),
      .push_data(wk_oq_in),
      .pop      (wk_oq_pop),
      .head     (wk_oq_head),
      .empty    (wk_oq_empty),
      .full     (wk_oq_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [1:0] wk_oq_kind = wk_oq_head[OQ_W-1-:2];
  wire [1:0] wk_oq_line = wk_oq_head[1:0];
  wire [6:0] wk_oq_len = wk_oq_head[6:0];

  wire wk_is_mark  = !wk_oq_empty &&
                     ((wk_oq_kind == TN_WK_TILE_BEGIN) || (wk_oq_kind == TN_WK_TILE_END));
  wire wk_is_state = !wk_oq_empty && (wk_oq_kind == TN_WK_STATE);
  wire wk_is_prim = !wk_oq_empty && (wk_oq_kind == TN_WK_PRIM);

  // head item: read into the RAM register, staged as a marker, or dropped
  wire wk_slot_avail = (wk_wr_q != wk_rd_q);
  wire wk_slot_err = wk_slot_err_q[wk_rd_q[SLOT_W-1:0]];
  wire wk_run_last = (wk_run_q + 7'd1 == wk_oq_len);
  wire wk_read_state = wk_is_state && wk_line_filled_q[wk_oq_line];
  wire wk_read_prim = wk_is_prim && wk_slot_avail && !wk_slot_err;
  wire wk_drop_state = wk_is_state && wk_line_err_q[wk_oq_line];
  wire wk_drop_prim = wk_is_prim && wk_slot_avail && wk_slot_err;

  assign wk_ram_rd_addr = wk_is_state ? {{(SLOT_W - 2) {1'b1}}, wk_oq_line} : wk_rd_q[SLOT_W-1:0];

  // ---------------------------------------------------------------------------
  // output stage

  // Two items wait for tn_rast: a marker in its own register and a record or
  // state in the RAM read register, which keeps its data while rd_en is low.
  // wk_m_first_q says which of the two is older when both are held.
  reg wk_mv_q;
  reg [1:0] wk_m_kind_q;
  reg [TN_TD_W-1:0] wk_m_desc_q;
  reg wk_rv_q;
  reg wk_r_prim_q;
  reg wk_m_first_q;

  wire wk_show_m = wk_mv_q && (wk_m_first_q || !wk_rv_q);
  wire wk_show_r = wk_rv_q && !wk_show_m;

  // rs_wk_ready comes late from tn_rast, so each decision below is split
  // into a part known from our own registers (_now) and a part that also
  // needs the ready, and the ready enters at the last gate.
  wire wk_m_load_now = wk_is_mark && !wk_mv_q;
  wire wk_m_load_rdy = wk_is_mark && wk_show_m;
  wire wk_ram_rd_now = (wk_read_state || wk_read_prim) && !wk_rv_q;
  wire wk_ram_rd_rdy = (wk_read_state || wk_read_prim) && wk_show_r;
  wire wk_slot_take_now = wk_drop_prim || (wk_read_prim && !wk_rv_q);
  wire wk_slot_take_rdy = wk_read_prim && wk_show_r;
  wire wk_st_done_now = wk_drop_state || (wk_read_state && !wk_rv_q);
  wire wk_st_done_rdy = wk_read_state && wk_show_r;
  wire wk_pop_now = wk_m_load_now || wk_st_done_now || (wk_slot_take_now && wk_run_last);
  wire wk_pop_rdy = wk_m_load_rdy || wk_st_done_rdy || (wk_slot_take_rdy && wk_run_last);

  wire wk_m_load = wk_m_load_now || (wk_m_load_rdy && rs_wk_ready);
  assign wk_ram_rd = wk_ram_rd_now || (wk_ram_rd_rdy && rs_wk_ready);
  wire wk_slot_take = wk_slot_take_now || (wk_slot_take_rdy && rs_wk_ready);
  wire wk_st_done = wk_st_done_now || (wk_st_done_rdy && rs_wk_ready);
  assign wk_oq_pop = wk_pop_now || (wk_pop_rdy && rs_wk_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_rd_q      <= {(SLOT_W + 1) {1'b0}};
      wk_run_q     <= 7'd0;
      wk_mv_q      <= 1'b0;
      wk_m_kind_q  <= TN_WK_TILE_BEGIN;
      wk_rv_q      <= 1'b0;
      wk_r_prim_q  <= 1'b0;
      wk_m_first_q <= 1'b0;
    end else if (wk_start) begin
      wk_rd_q  <= {(SLOT_W + 1) {1'b0}};
      wk_run_q <= 7'd0;
      wk_mv_q  <= 1'b0;
      wk_rv_q  <= 1'b0;
    end else begin
      wk_mv_q <= wk_m_load || (wk_mv_q && !(wk_show_m && rs_wk_ready));
      wk_rv_q <= wk_ram_rd || (wk_rv_q && !(wk_show_r && rs_wk_ready));
      if (wk_m_load) begin
        wk_m_kind_q  <= wk_oq_kind;
        wk_m_first_q <= 1'b0;
      end
      if (wk_ram_rd) begin
        wk_r_prim_q  <= wk_is_prim;
        wk_m_first_q <= 1'b1;
      end
      if (wk_slot_take) begin
        wk_rd_q  <= ring_next(wk_rd_q);
        wk_run_q <= wk_run_last ? 7'd0 : wk_run_q + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (wk_m_load) begin
      wk_m_desc_q <= wk_oq_head[TN_TD_W-1:0];
    end
  end

  // Slot reservations are taken at issue and given back one clock after the
  // slot is read out. The late return keeps rs_wk_ready out of the count and
  // only ever holds back an issue by one clock.
  reg wk_slot_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_slot_take_q <= 1'b0;
      wk_resv_q      <= {(SLOT_W + 1) {1'b0}};
    end else if (wk_start) begin
      wk_slot_take_q <= 1'b0;
      wk_resv_q      <= {(SLOT_W + 1) {1'b0}};
    end else begin
      wk_slot_take_q <= wk_slot_take;
      wk_resv_q <= wk_resv_q + (wk_run_issue ? {{(SLOT_W - 2) {1'b0}}, wk_nrec} : {(SLOT_W + 1) {1'b0}}) -
                   {{SLOT_W{1'b0}}, wk_slot_take_q};
    end
  end

  // A marker shows its descriptor in the low bits. A state shows only the
  // two lanes its line was written to, so the output never carries stale RAM
  // contents and holds still while a marker waits.
  wire wk_show_prim = !wk_show_m && wk_r_prim_q;
  wire [TN_RECORD_W-1:0] wk_show_mask = {
    {(TN_RECORD_W / 2) {wk_show_prim}}, {(TN_RECORD_W / 2 - TN_TD_W) {!wk_show_m}}, {TN_TD_W{1'b0}}
  };

  assign wk_rs_valid = wk_mv_q || wk_rv_q;
  assign wk_rs_kind = wk_show_m ? wk_m_kind_q : wk_r_prim_q ? TN_WK_PRIM : TN_WK_STATE;
  assign wk_rs_data = (wk_ram_rd_data & wk_show_mask) |
                      {{(TN_RECORD_W - TN_TD_W) {1'b0}},
                       wk_show_m ? wk_m_desc_q : wk_ram_rd_data[TN_TD_W-1:0]};

  // ---------------------------------------------------------------------------
  // cache line bookkeeping

  // reference count with and without this clock's STATE leaving
  reg [REF_W-1:0] wk_ref_kept[0:NLINE-1];
  reg [REF_W-1:0] wk_ref_held[0:NLINE-1];

  always @(*) begin
    for (entry = 0; entry < NLINE; entry = entry + 1) begin
      if (wk_st_line_push && (wk_st_line == entry[1:0])) begin
        wk_ref_kept[entry] = wk_line_ref_q[entry] + 1'b1;
        wk_ref_held[entry] = wk_line_ref_q[entry];
      end else begin
        wk_ref_kept[entry] = wk_line_ref_q[entry];
        wk_ref_held[entry] = wk_line_ref_q[entry] - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_line_valid_q  <= {NLINE{1'b0}};
      wk_line_filled_q <= {NLINE{1'b0}};
      wk_line_err_q    <= {NLINE{1'b0}};
      wk_victim_last_q <= 2'd3;
      for (index = 0; index < NLINE; index = index + 1) begin
        wk_line_tag_q[index] <= 24'd0;
        wk_line_ref_q[index] <= {REF_W{1'b0}};
      end
    end else if (wk_start) begin
      wk_line_valid_q  <= {NLINE{1'b0}};
      wk_line_filled_q <= {NLINE{1'b0}};
      wk_line_err_q    <= {NLINE{1'b0}};
      for (index = 0; index < NLINE; index = index + 1) begin
        wk_line_ref_q[index] <= {REF_W{1'b0}};
      end
    end else begin
      if (wk_st_miss) begin
        wk_line_valid_q[wk_victim]  <= 1'b1;
        wk_line_filled_q[wk_victim] <= 1'b0;
        wk_line_err_q[wk_victim]    <= 1'b0;
        wk_line_tag_q[wk_victim]    <= wk_is_gran_q;
        wk_victim_last_q            <= wk_victim;
      end
      if (wk_st_beat && ax_wkr_r_last) begin
        if (wk_st_err_q || wk_r_err) begin
          wk_line_err_q[wk_r_line]   <= 1'b1;
          wk_line_valid_q[wk_r_line] <= 1'b0;
        end else begin
          wk_line_filled_q[wk_r_line] <= 1'b1;
        end
      end

      // the late done term selects between two sums prepared in advance
      for (index = 0; index < NLINE; index = index + 1) begin
        if (wk_st_done && (wk_oq_line == index[1:0])) begin
          wk_line_ref_q[index] <= wk_ref_held[index];
        end else begin
          wk_line_ref_q[index] <= wk_ref_kept[index];
        end
      end
    end
  end

endmodule
