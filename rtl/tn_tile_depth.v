// Depth buffer with its read-modify-write pipeline
//
// Requests from release (od_zt) and the rasterizer (rs_zt) are merged with
// release first and run through read, select, test and write stages. The
// test stage takes its old word from the RAM, the clear value, or a write
// still in flight, so any request sees every older request's update. A
// request to the same word as the one just ahead of it waits one clock, which
// keeps the test logic out of the forwarding loop.

module tn_tile_depth (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_depth_fmt,
    input  wire [31:0] cfg_clear_depth,
    input  wire        ax_render_start,
    input  wire        rs_zt_valid,
    output wire        tl_zr_ready,
    input  wire        rs_zt_kind,
    input  wire [ 7:0] rs_zt_word,
    input  wire [ 3:0] rs_zt_mask,
    input  wire [95:0] rs_zt_depth,
    input  wire [85:0] rs_zt_zs,
    input  wire        rs_zt_facing,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tile position names the owner; the descriptor flags are not needed.
    input  wire [19:0] rs_zt_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        tl_zr_valid,
    output wire [ 3:0] tl_zr_pass,
    input  wire        od_zt_valid,
    output wire        tl_zo_ready,
    input  wire        od_zt_kind,
    input  wire [ 7:0] od_zt_word,
    input  wire [ 3:0] od_zt_mask,
    input  wire [95:0] od_zt_depth,
    input  wire [85:0] od_zt_zs,
    input  wire        od_zt_facing,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [19:0] od_zt_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        tl_zo_valid,
    output wire [ 3:0] tl_zo_pass
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines far more than one unit uses.
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // request kinds and compact draw-state fields
  localparam [0:0] ZT_TEST = 1'b0;
  localparam [0:0] ZT_TILE = 1'b1;
  localparam integer NWORD = 256;
  localparam integer BANK_AW = TN_WADDR_W - 1;
  localparam integer CTL_W = 6;  // depth enable, write, function, stencil enable
  localparam integer REQ_W = TN_WADDR_W + 4 + 4 * TN_Z_W + CTL_W + TN_DS_FACE_W;

  // zs slice offsets
  localparam integer ZS_DEPTH_EN = TN_DS_DEPTH_EN - TN_ZS_LSB;
  localparam integer ZS_DEPTH_WR = TN_DS_DEPTH_WR - TN_ZS_LSB;
  localparam integer ZS_DEPTH_FN = TN_DS_DEPTH_FN - TN_ZS_LSB;
  localparam integer ZS_STEN_EN = TN_DS_STEN_EN - TN_ZS_LSB;
  localparam integer ZS_FRONT = TN_DS_STEN_FRONT - TN_ZS_LSB;
  localparam integer ZS_BACK = TN_DS_STEN_BACK - TN_ZS_LSB;

  // out of reset
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // pipeline state
  reg zt_valid_s1;
  reg zt_order_s1;
  reg zt_kind_s1;
  reg [TN_TILE_XY_W*2-1:0] zt_tile_s1;
  reg [REQ_W-1:0] zt_req_s1;
  reg zt_valid_s2;
  reg zt_order_s2;
  reg zt_kind_s2;
  reg [TN_TILE_XY_W*2-1:0] zt_tile_s2;
  reg [REQ_W-1:0] zt_req_s2;
  reg zt_clear_s2;
  reg zt_valid_s3;
  reg zt_order_s3;
  reg zt_kind_s3;
  reg [TN_TILE_XY_W*2-1:0] zt_tile_s3;
  reg [REQ_W-1:0] zt_req_s3;
  reg [TN_WORD_W-1:0] zt_old_s3;
  reg zt_valid_s4;
  reg zt_order_s4;
  reg zt_kind_s4;
  reg [TN_TILE_XY_W*2-1:0] zt_tile_s4;
  reg [TN_WADDR_W-1:0] zt_word_s4;
  reg [TN_WORD_W-1:0] zt_new_s4;
  reg [3:0] zt_pass_s4;
  reg zt_wr_s5;
  reg [TN_WADDR_W-1:0] zt_word_s5;
  reg [TN_WORD_W-1:0] zt_new_s5;

  // request fields at stage 1
  wire [TN_WADDR_W-1:0] word_s1 = zt_req_s1[REQ_W-1-:TN_WADDR_W];

  // same word as the request just ahead: hold it one clock
  wire [TN_WADDR_W-1:0] word_s2 = zt_req_s2[REQ_W-1-:TN_WADDR_W];
  wire hazard_s1 = zt_valid_s1 && zt_valid_s2 && (zt_kind_s1 == ZT_TEST) &&
      (zt_kind_s2 == ZT_TEST) && (word_s1 == word_s2);
  wire hold_s1 = hazard_s1;

  // a tile handover drains the pipeline before anything follows it
  wire tile_busy = (zt_valid_s1 && zt_kind_s1 == ZT_TILE) ||
      (zt_valid_s2 && zt_kind_s2 == ZT_TILE) || (zt_valid_s3 && zt_kind_s3 == ZT_TILE);

  // arbitration, release first
  wire accept_open = run_q && !hold_s1 && !tile_busy;
  assign tl_zo_ready = accept_open;
  assign tl_zr_ready = accept_open && !od_zt_valid;
  wire take_order = od_zt_valid && accept_open;
  wire take_rast = rs_zt_valid && tl_zr_ready;

  // compact request
  function [REQ_W-1:0] pack_request;
    input [TN_WADDR_W-1:0] word;
    input [3:0] mask;
    input [4*TN_Z_W-1:0] depth;
    input [TN_ZS_W-1:0] zs;
    input facing;
    begin
      pack_request = {
        word,
        mask,
        depth,
        zs[ZS_DEPTH_EN],
        zs[ZS_DEPTH_WR],
        zs[ZS_DEPTH_FN+:3],
        zs[ZS_STEN_EN],
        facing ? zs[ZS_FRONT+:TN_DS_FACE_W] : zs[ZS_BACK+:TN_DS_FACE_W]
      };
    end
  endfunction

  wire [REQ_W-1:0] order_req = pack_request(
      od_zt_word, od_zt_mask, od_zt_depth, od_zt_zs, od_zt_facing
  );
  wire [REQ_W-1:0] rast_req = pack_request(
      rs_zt_word, rs_zt_mask, rs_zt_depth, rs_zt_zs, rs_zt_facing
  );

  // fast-clear bits
  reg [NWORD-1:0] zt_clear_q;
  wire tile_commit = zt_valid_s4 && (zt_kind_s4 == ZT_TILE);

  // ownership: a handover for the tile that already owns the buffer is dropped
  reg own_valid_q;
  reg [TN_TILE_XY_W*2-1:0] own_tile_q;
  wire tile_new = !own_valid_q || (own_tile_q != zt_tile_s4);
  wire clear_all = ax_render_start || (tile_commit && tile_new);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
      own_tile_q  <= {TN_TILE_XY_W * 2{1'b0}};
    end else if (ax_render_start) begin
      own_valid_q <= 1'b0;
    end else if (tile_commit) begin
      own_valid_q <= 1'b1;
      own_tile_q  <= zt_tile_s4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zt_clear_q <= {NWORD{1'b1}};
    end else if (clear_all) begin
      zt_clear_q <= {NWORD{1'b1}};
    end else if (zt_valid_s4 && zt_kind_s4 == ZT_TEST) begin
      zt_clear_q[zt_word_s4] <= 1'b0;
    end
  end

  // stage 1: request register and RAM read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zt_valid_s1 <= 1'b0;
    end else if (!hold_s1) begin
      zt_valid_s1 <= take_order || take_rast;
    end
  end

  always @(posedge clk) begin
    if (!hold_s1 && (take_order || take_rast)) begin
      zt_order_s1 <= take_order;
      zt_kind_s1  <= take_order ? od_zt_kind : rs_zt_kind;
      zt_tile_s1  <= take_order ? od_zt_tile[TN_TD_TX+:16] : rs_zt_tile[TN_TD_TX+:16];
      zt_req_s1   <= take_order ? order_req : rast_req;
    end
  end

  wire                 rd_bank_s1 = word_s1[0];
  wire                 rd_en_s1 = zt_valid_s1 && (zt_kind_s1 == ZT_TEST);
  wire [TN_WORD_W-1:0] bank_data                                         [0:1];
  reg                  rd_bank_s2;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      tn_ram_1r1w #(
          .DEPTH (NWORD / 2),
          .WIDTH (TN_WORD_W),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (zt_valid_s4 && (zt_kind_s4 == ZT_TEST) && (zt_word_s4[0] == bank)),
          .wr_addr(zt_word_s4[TN_WADDR_W-1:1]),
          .wr_data(zt_new_s4),
          .wr_mask({TN_WORD_W{1'b1}}),
          .rd_en  (rd_en_s1 && (rd_bank_s1 == bank)),
          .rd_addr(word_s1[TN_WADDR_W-1:1]),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  // stage 2: old word from RAM, clear value or a write in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zt_valid_s2 <= 1'b0;
    end else begin
      zt_valid_s2 <= zt_valid_s1 && !hold_s1;
    end
  end

  always @(posedge clk) begin
    if (zt_valid_s1 && !hold_s1) begin
      zt_order_s2 <= zt_order_s1;
      zt_kind_s2  <= zt_kind_s1;
      zt_tile_s2  <= zt_tile_s1;
      zt_req_s2   <= zt_req_s1;
      zt_clear_s2 <= zt_clear_q[word_s1];
      rd_bank_s2  <= rd_bank_s1;
    end
  end

  wire [31:0] clear_lane = (cfg_depth_fmt == TN_ZFMT_D16) ?
      {16'd0, cfg_clear_depth[23:8]} : cfg_clear_depth;
  wire [TN_WORD_W-1:0] clear_word = {4{clear_lane}};
  wire hit_s4 = zt_valid_s4 && (zt_kind_s4 == ZT_TEST) && (zt_word_s4 == word_s2);
  wire hit_s5 = zt_wr_s5 && (zt_word_s5 == word_s2);
  wire [TN_WORD_W-1:0] old_word_s2 = hit_s4 ? zt_new_s4 :
      hit_s5 ? zt_new_s5 : zt_clear_s2 ? clear_word : bank_data[rd_bank_s2];

  // stage 3: per-lane test
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zt_valid_s3 <= 1'b0;
    end else begin
      zt_valid_s3 <= zt_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (zt_valid_s2) begin
      zt_order_s3 <= zt_order_s2;
      zt_kind_s3  <= zt_kind_s2;
      zt_tile_s3  <= zt_tile_s2;
      zt_req_s3   <= zt_req_s2;
      zt_old_s3   <= old_word_s2;
    end
  end

  wire [TN_WADDR_W-1:0] word_s3 = zt_req_s3[REQ_W-1-:TN_WADDR_W];
  wire [3:0] mask_s3 = zt_req_s3[REQ_W-1-TN_WADDR_W-:4];
  wire [4*TN_Z_W-1:0] depth_s3 = zt_req_s3[REQ_W-1-TN_WADDR_W-4-:4*TN_Z_W];
  wire [CTL_W-1:0] ctl_s3 = zt_req_s3[TN_DS_FACE_W+:CTL_W];
  wire [TN_DS_FACE_W-1:0] face_s3 = zt_req_s3[TN_DS_FACE_W-1:0];
  wire [TN_WORD_W-1:0] new_word_s3;
  wire [3:0] pass_s3;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      tn_zs_test u_zs_test (
          .depth_fmt(cfg_depth_fmt),
          .lane_en  (mask_s3[lane]),
          .stored   (zt_old_s3[32*lane+:32]),
          .sample_z (depth_s3[TN_Z_W*lane+:TN_Z_W]),
          .depth_en (ctl_s3[5]),
          .depth_wr (ctl_s3[4]),
          .depth_fn (ctl_s3[3:1]),
          .sten_en  (ctl_s3[0]),
          .face     (face_s3),
          .result   (new_word_s3[32*lane+:32]),
          .pass     (pass_s3[lane])
      );
    end
  endgenerate

  // stage 4: write and respond
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zt_valid_s4 <= 1'b0;
      zt_wr_s5    <= 1'b0;
    end else begin
      zt_valid_s4 <= zt_valid_s3;
      zt_wr_s5    <= zt_valid_s4 && (zt_kind_s4 == ZT_TEST);
    end
  end

  always @(posedge clk) begin
    if (zt_valid_s3) begin
      zt_order_s4 <= zt_order_s3;
      zt_kind_s4  <= zt_kind_s3;
      zt_tile_s4  <= zt_tile_s3;
      zt_word_s4  <= word_s3;
      zt_new_s4   <= new_word_s3;
      zt_pass_s4  <= pass_s3;
    end
    if (zt_valid_s4) begin
      zt_word_s5 <= zt_word_s4;
      zt_new_s5  <= zt_new_s4;
    end
  end

  assign tl_zo_valid = zt_valid_s4 && (zt_kind_s4 == ZT_TEST) && zt_order_s4;
  assign tl_zr_valid = zt_valid_s4 && (zt_kind_s4 == ZT_TEST) && !zt_order_s4;
  assign tl_zo_pass  = zt_pass_s4;
  assign tl_zr_pass  = zt_pass_s4;

endmodule
