// Tile writeback and raw color save
//
// A token swaps the color buffers and starts a job on the ended tile. An
// address generator walks the tile's framebuffer rows (or the save area) and
// issues one burst per row, split at 4 KiB, while the reader streams word
// pairs out of the spare buffer, gathers each row into beats, resolves 4x
// samples and packs RGB565. Beats wait in a small FIFO and each burst length
// is queued at its address handshake, which sets wlast on the data side. The
// token waits for tok_allow, which says the spare buffer is ready for the
// next tile, and the reader reports how far it has read the spare so that a
// reload can follow it.

module tn_tile_wb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cfg_msaa,
    input  wire [  1:0] cfg_color_fmt,
    input  wire [ 11:0] cfg_width_m1,
    input  wire [ 11:0] cfg_height_m1,
    input  wire [  7:0] cfg_tiles_x_m1,
    input  wire [ 31:0] cfg_fb_base,
    input  wire [ 31:0] cfg_fb_pitch,
    input  wire [ 31:0] cfg_save_base,
    input  wire         od_tok_valid,
    output wire         tl_tok_ready,
    input  wire         tok_allow,
    input  wire [ 19:0] od_tok_tile,
    output wire         swap,
    output wire         spare_clear,
    output wire         wb_rd_en,
    output wire [  6:0] wb_rd_pair,
    input  wire [255:0] wb_rd_data,
    output wire         wb_busy,
    output wire         wb_idle,
    output wire         wb_read_all,
    output wire [  7:0] wb_read_words,
    output wire         wb_aw_valid,
    input  wire         wb_aw_ready,
    output wire [ 31:0] wb_aw_addr,
    output wire [  7:0] wb_aw_len,
    output wire         wb_w_valid,
    input  wire         wb_w_ready,
    output wire [127:0] wb_w_data,
    output wire [ 15:0] wb_w_strb,
    output wire         wb_w_last
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines far more than one unit uses.
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_AW = 2;
  localparam integer BEAT_W = TN_AXI_DATA_W + TN_AXI_STRB_W;
  localparam integer BLEN_DEPTH = 4;
  localparam integer SAVE_TILE_SHIFT = 13;  // 8 KiB of save area per tile
  localparam integer RAW_ROWS = 16;
  localparam integer RAW_ROW_BYTES = 256;

  // address generator states
  localparam [1:0] AG_IDLE = 2'd0;
  localparam [1:0] AG_MUL = 2'd1;
  localparam [1:0] AG_FIRST = 2'd2;
  localparam [1:0] AG_SECOND = 2'd3;

  // out of reset
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // job state
  reg rd_active_q;
  reg [1:0] rd_wait_q;
  reg [1:0] ag_state_q;
  reg rd_valid_s1;
  reg rd_valid_s2;
  wire       job_active = rd_active_q || (rd_wait_q != 2'd0) || (ag_state_q != AG_IDLE) ||
      rd_valid_s1 || rd_valid_s2;
  wire tok_take = od_tok_valid && tl_tok_ready;

  assign tl_tok_ready = run_q && !job_active && tok_allow;
  assign swap = tok_take;

  // job parameters
  wire [7:0] tok_tx = od_tok_tile[TN_TD_TX+:8];
  wire [7:0] tok_ty = od_tok_tile[TN_TD_TY+:8];
  wire tok_raw = od_tok_tile[TN_TD_SAVE];
  wire fmt16 = (cfg_color_fmt == TN_CFMT_RGB565);

  // visible extent of the tile, from the target size
  wire [13:0] tile_x0 = cfg_msaa ? {2'd0, tok_tx, 4'd0} : {1'b0, tok_tx, 5'd0};
  wire [13:0] tile_y0 = cfg_msaa ? {2'd0, tok_ty, 4'd0} : {1'b0, tok_ty, 5'd0};
  wire [13:0] x_room = {2'd0, cfg_width_m1} - tile_x0;
  wire [13:0] y_room = {2'd0, cfg_height_m1} - tile_y0;
  wire [4:0] tile_m1 = cfg_msaa ? 5'd15 : 5'd31;
  wire x_none = x_room[13];
  wire y_none = y_room[13];
  wire [4:0] tok_xlast = (x_room[12:0] >= {8'd0, tile_m1}) ? tile_m1 : x_room[4:0];
  wire [5:0]  tok_rows = y_none ? 6'd0 :
      (y_room[12:0] >= {8'd0, tile_m1}) ? ({1'b0, tile_m1} + 6'd1) : ({1'b0, y_room[4:0]} + 6'd1);
  wire [4:0]  tok_nbeats = x_none ? 5'd0 : fmt16 ? ({2'd0, tok_xlast[4:3]} + 5'd1) :
      ({2'd0, tok_xlast[4:2]} + 5'd1);

  reg job_raw_q;
  reg [7:0] job_ty_q;
  reg [4:0] job_xlast_q;
  reg job_xnone_q;
  reg [5:0] job_rows_q;
  reg [4:0] job_nbeats_q;

  // In a reloading render every word of the spare gets a reload beat before
  // the next token, and beats already land while we read, so the spare is
  // not cleared at the end.
  reg job_reload_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_reload_q <= 1'b0;
    end else if (tok_take) begin
      job_reload_q <= od_tok_tile[TN_TD_RELOAD];
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      job_raw_q    <= tok_raw;
      job_ty_q     <= tok_ty;
      job_xlast_q  <= tok_xlast;
      job_xnone_q  <= x_none;
      job_rows_q   <= tok_raw ? RAW_ROWS[5:0] : tok_rows;
      job_nbeats_q <= tok_raw ? 5'd16 : tok_nbeats;
    end
  end

  // address generator
  reg [31:0] ag_addr_q;
  reg [31:0] ag_mult_q;
  reg [2:0] ag_bit_q;
  reg [5:0] ag_row_q;
  reg [31:0] ag_step_q;
  wire [31:0] x_bytes = cfg_msaa ? (fmt16 ? {19'd0, tok_tx, 5'd0} : {18'd0, tok_tx, 6'd0}) :
      (fmt16 ? {18'd0, tok_tx, 6'd0} : {17'd0, tok_tx, 7'd0});
  wire [31:0] raw_x = {24'd0, tok_tx} << SAVE_TILE_SHIFT;
  wire [31:0] pitch_rows = cfg_msaa ? {cfg_fb_pitch[27:0], 4'd0} : {cfg_fb_pitch[26:0], 5'd0};
  wire [31:0] raw_rows = {23'd0, {1'b0, cfg_tiles_x_m1} + 9'd1} << SAVE_TILE_SHIFT;

  wire [8:0] to_4k = 9'd256 - {1'b0, ag_addr_q[11:4]};
  wire ag_split = ({4'd0, job_nbeats_q} > to_4k);
  wire [4:0] first_len = ag_split ? to_4k[4:0] : job_nbeats_q;
  wire [4:0] second_len = job_nbeats_q - to_4k[4:0];
  wire [31:0] next_4k = {ag_addr_q[31:12] + 20'd1, 12'd0};

  reg [2:0] blen_count_q;
  wire blen_full = (blen_count_q == BLEN_DEPTH[2:0]);
  wire ag_emit = (ag_state_q == AG_FIRST) || (ag_state_q == AG_SECOND);
  assign wb_aw_valid = ag_emit && !blen_full;
  assign wb_aw_addr  = (ag_state_q == AG_SECOND) ? next_4k : ag_addr_q;
  wire [4:0] aw_beats = (ag_state_q == AG_SECOND) ? second_len : first_len;
  assign wb_aw_len = {3'd0, aw_beats - 5'd1};
  wire aw_take = wb_aw_valid && wb_aw_ready;
  wire row_end = aw_take && ((ag_state_q == AG_SECOND) || !ag_split);
  wire rows_none = (job_rows_q == 6'd0) || (job_nbeats_q == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_state_q <= AG_IDLE;
    end else begin
      case (ag_state_q)
        AG_IDLE: begin
          if (tok_take) begin
            ag_state_q <= AG_MUL;
          end
        end
        AG_MUL: begin
          if (ag_bit_q == 3'd7) begin
            ag_state_q <= rows_none ? AG_IDLE : AG_FIRST;
          end
        end
        AG_FIRST: begin
          if (aw_take) begin
            if (ag_split) begin
              ag_state_q <= AG_SECOND;
            end else if (ag_row_q + 6'd1 == job_rows_q) begin
              ag_state_q <= AG_IDLE;
            end
          end
        end
        default: begin
          if (aw_take) begin
            ag_state_q <= (ag_row_q + 6'd1 == job_rows_q) ? AG_IDLE : AG_FIRST;
          end
        end
      endcase
    end
  end

  // Tile row offset by shift and add over the bits of ty, one bit per clock,
  // to avoid a multiplier on the pitch.
  always @(posedge clk) begin
    if (tok_take) begin
      ag_addr_q <= tok_raw ? (cfg_save_base + raw_x) : (cfg_fb_base + x_bytes);
      ag_mult_q <= tok_raw ? raw_rows : pitch_rows;
      ag_step_q <= tok_raw ? RAW_ROW_BYTES : cfg_fb_pitch;
      ag_bit_q  <= 3'd0;
      ag_row_q  <= 6'd0;
    end else if (ag_state_q == AG_MUL) begin
      if (job_ty_q[ag_bit_q]) begin
        ag_addr_q <= ag_addr_q + ag_mult_q;
      end
      ag_mult_q <= {ag_mult_q[30:0], 1'b0};
      ag_bit_q  <= ag_bit_q + 3'd1;
    end else if (row_end) begin
      ag_addr_q <= ag_addr_q + ag_step_q;
      ag_row_q  <= ag_row_q + 6'd1;
    end
  end

  // burst lengths in address order
  reg  [4:0] blen_q                                                       [0:BLEN_DEPTH-1];
  reg  [1:0] blen_wr_q;
  reg  [1:0] blen_rd_q;
  reg  [3:0] w_beat_q;
  wire       w_take = wb_w_valid && wb_w_ready;
  wire [4:0] blen_head = blen_q[blen_rd_q];
  wire       burst_end = w_take && ({1'b0, w_beat_q} + 5'd1 == blen_head);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blen_count_q <= 3'd0;
      blen_wr_q    <= 2'd0;
      blen_rd_q    <= 2'd0;
      w_beat_q     <= 4'd0;
    end else begin
      blen_count_q <= blen_count_q + {2'd0, aw_take} - {2'd0, burst_end};
      if (aw_take) begin
        blen_wr_q <= blen_wr_q + 2'd1;
      end
      if (burst_end) begin
        blen_rd_q <= blen_rd_q + 2'd1;
        w_beat_q  <= 4'd0;
      end else if (w_take) begin
        w_beat_q <= w_beat_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      blen_q[blen_wr_q] <= aw_beats;
    end
  end

  // reader: one word pair per clock while the beat FIFO has room
  reg  [7:0] rd_index_q;
  reg  [2:0] fifo_count_q;
  reg        beat_s1;
  reg        beat_s2;
  wire [2:0] beats_ahead = fifo_count_q + {2'd0, beat_s1} + {2'd0, beat_s2};
  wire       rd_go = rd_active_q && (beats_ahead < FIFO_DEPTH[2:0]);
  wire       rd_final = rd_go && (rd_index_q == 8'd255);

  assign wb_rd_en = rd_go;
  assign spare_clear = rd_final && !job_reload_q;

  // The reader starts two clocks after the swap, because the color write
  // pipeline can still be landing the ended tile's last writes until then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q   <= 2'd0;
      rd_active_q <= 1'b0;
      rd_index_q  <= 8'd0;
    end else if (tok_take) begin
      rd_wait_q  <= 2'd1;
      rd_index_q <= 8'd0;
    end else if (rd_wait_q != 2'd0) begin
      rd_wait_q   <= {rd_wait_q[0], 1'b0};
      rd_active_q <= rd_wait_q[1];
    end else if (rd_go) begin
      rd_active_q <= !rd_final;
      rd_index_q  <= rd_index_q + 8'd1;
    end
  end

  // Per-mode walk of the read index. At 1x the index is row, then quad pair;
  // at 4x it is row, quad pair, then sample, so the four samples of a pixel
  // arrive back to back. RGB565 takes two quad pairs per beat.
  wire [7:0] idx = rd_index_q;
  wire       msaa = cfg_msaa;
  wire [4:0] row = msaa ? {1'b0, idx[7:4]} : idx[7:3];
  wire [2:0] pair_x = msaa ? {1'b0, idx[3:2]} : idx[2:0];
  wire [1:0] sample = idx[1:0];
  wire       row_odd = msaa ? idx[4] : idx[3];
  wire       half = pair_x[0];
  wire       sample_last = !msaa || (sample == 2'd3);
  wire       beat_end = job_raw_q || (sample_last && (!fmt16 || half));
  assign wb_rd_pair = job_raw_q ? idx[7:1] :
      msaa ? {idx[1:0], idx[7:5], idx[3:2]} : {idx[7:4], idx[2:0]};

  wire          row_vis = ({1'b0, row} < job_rows_q) && !job_xnone_q;
  reg     [3:0] pixel_vis;
  integer       pix;
  always @(*) begin
    for (pix = 0; pix < 4; pix = pix + 1) begin
      pixel_vis[pix] = row_vis && ({pair_x, 2'd0} + pix[4:0] <= job_xlast_q);
    end
  end

  // stage 1: RAM data arrives
  reg       raw_s1;
  reg       high_s1;
  reg       odd_s1;
  reg       half_s1;
  reg       first_s1;
  reg       last_s1;
  reg [3:0] vis_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      beat_s1     <= 1'b0;
      beat_s2     <= 1'b0;
    end else begin
      rd_valid_s1 <= rd_go;
      rd_valid_s2 <= rd_valid_s1;
      beat_s1     <= rd_go && beat_end;
      beat_s2     <= beat_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_go) begin
      raw_s1   <= job_raw_q;
      high_s1  <= idx[0];
      odd_s1   <= row_odd;
      half_s1  <= half;
      first_s1 <= msaa && (sample == 2'd0);
      last_s1  <= sample_last;
      vis_s1   <= job_raw_q ? 4'hF : pixel_vis;
    end
  end

  // pick the row's four pixels out of the two quad words
  wire [127:0] word0 = wb_rd_data[0+:128];
  wire [127:0] word1 = wb_rd_data[128+:128];
  wire [127:0] row_pixels = odd_s1 ? {word1[127:64], word0[127:64]} : {word1[63:0], word0[63:0]};

  reg  [127:0] px_s2;
  reg          raw_s2;
  reg          half_s2;
  reg          first_s2;
  reg          last_s2;
  reg  [  3:0] vis_s2;

  always @(posedge clk) begin
    if (rd_valid_s1) begin
      px_s2    <= raw_s1 ? (high_s1 ? word1 : word0) : row_pixels;
      raw_s2   <= raw_s1;
      half_s2  <= half_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      vis_s2   <= vis_s1;
    end
  end

  // stage 2: resolve and pack
  function [39:0] unpack;
    input [1:0] fmt;
    input [31:0] value;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: unpack = {8'd0, value[31:30], value[29:20], value[19:10], value[9:0]};
        TN_CFMT_RGB565: unpack = {10'd0, 5'd0, value[4:0], 4'd0, value[10:5], 5'd0, value[15:11]};
        default:
        unpack = {2'd0, value[31:24], 2'd0, value[23:16], 2'd0, value[15:8], 2'd0, value[7:0]};
      endcase
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // No format has more than eight alpha bits, so the top two stay unused.
  function [31:0] pack;
    input [1:0] fmt;
    input [39:0] chan;
    begin
      case (fmt)
        TN_CFMT_RGB10A2: pack = {chan[31:30], chan[29:20], chan[19:10], chan[9:0]};
        TN_CFMT_RGB565: pack = {16'd0, chan[4:0], chan[15:10], chan[24:20]};
        default: pack = {chan[37:30], chan[27:20], chan[17:10], chan[7:0]};
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [47:0] acc_q    [0:3];
  wire [31:0] pixel_out[0:3];

  genvar pixel;
  genvar chan;
  generate
    for (pixel = 0; pixel < 4; pixel = pixel + 1) begin : g_pixel
      wire [39:0] chan_in = unpack(cfg_color_fmt, px_s2[32*pixel+:32]);
      wire [47:0] sum_now;
      wire [39:0] chan_avg;

      for (chan = 0; chan < 4; chan = chan + 1) begin : g_chan
        assign sum_now[12*chan+:12] = (first_s2 ? 12'd0 : acc_q[pixel][12*chan+:12]) +
            {2'd0, chan_in[10*chan+:10]};
        // (sum + 2) >> 2 is the quotient plus bit 1 of the sum
        assign chan_avg[10*chan+:10] = sum_now[12*chan+2+:10] + {9'd0, sum_now[12*chan+1]};
      end

      assign pixel_out[pixel] = (!msaa || raw_s2) ? px_s2[32*pixel+:32] : pack(
          cfg_color_fmt, chan_avg
      );

      always @(posedge clk) begin
        if (rd_valid_s2) begin
          acc_q[pixel] <= sum_now;
        end
      end
    end
  endgenerate

  // beat assembly; RGB565 keeps the first half until the second arrives
  reg [63:0] half_data_q;
  reg [7:0] half_strb_q;
  wire [63:0] half_data = {
    pixel_out[3][15:0], pixel_out[2][15:0], pixel_out[1][15:0], pixel_out[0][15:0]
  };
  wire [7:0] half_strb = {{2{vis_s2[3]}}, {2{vis_s2[2]}}, {2{vis_s2[1]}}, {2{vis_s2[0]}}};
  wire [127:0] full_data = {pixel_out[3], pixel_out[2], pixel_out[1], pixel_out[0]};
  wire [15:0] full_strb = {{4{vis_s2[3]}}, {4{vis_s2[2]}}, {4{vis_s2[1]}}, {4{vis_s2[0]}}};
  wire packed16 = fmt16 && !raw_s2;
  wire [BEAT_W-1:0] beat = packed16 ? {half_strb, half_strb_q, half_data, half_data_q} :
      {full_strb, full_data};

  always @(posedge clk) begin
    if (rd_valid_s2 && last_s2 && packed16 && !half_s2) begin
      half_data_q <= half_data;
      half_strb_q <= half_strb;
    end
  end

  wire push = beat_s2 && (beat[BEAT_W-1-:TN_AXI_STRB_W] != {TN_AXI_STRB_W{1'b0}});

  // beat FIFO
  reg [BEAT_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] fifo_wr_q;
  reg [FIFO_AW-1:0] fifo_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= 3'd0;
      fifo_wr_q    <= {FIFO_AW{1'b0}};
      fifo_rd_q    <= {FIFO_AW{1'b0}};
    end else begin
      fifo_count_q <= fifo_count_q + {2'd0, push} - {2'd0, w_take};
      if (push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (w_take) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_q[fifo_wr_q] <= beat;
    end
  end

  wire [BEAT_W-1:0] fifo_head = fifo_q[fifo_rd_q];
  assign wb_w_valid = (fifo_count_q != 3'd0) && (blen_count_q != 3'd0);
  assign wb_w_data = fifo_head[TN_AXI_DATA_W-1:0];
  assign wb_w_strb = fifo_head[BEAT_W-1-:TN_AXI_STRB_W];
  assign wb_w_last = ({1'b0, w_beat_q} + 5'd1 == blen_head);

  // job status for the handover control
  assign wb_busy = job_active;
  assign wb_idle = !job_active && (fifo_count_q == 3'd0) && (blen_count_q == 3'd0);

  // Leading words of the spare, in word order, that every read has passed.
  // Raw reads go in word order. At 1x each quad row is read for two pixel
  // rows, so only finished quad rows count. At 4x the sample indices
  // interleave, so only the finished quad rows of sample index 0 count.
  assign wb_read_all = !rd_active_q && (rd_wait_q == 2'd0);
  assign wb_read_words = job_raw_q ? rd_index_q : msaa ? {2'd0, rd_index_q[7:5], 3'd0} :
      {rd_index_q[7:4], 4'd0};

endmodule
