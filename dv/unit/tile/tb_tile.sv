// Unit testbench of tn_tile against a behavioral model of the tile buffers

`timescale 1ns / 1ps

module tb_tile;

  localparam int NWORD = 256;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         cfg_msaa = 1'b0;
  logic [  1:0] cfg_color_fmt = 2'd0;
  logic         cfg_depth_fmt = 1'b0;
  logic [ 11:0] cfg_width_m1 = 12'd255;
  logic [ 11:0] cfg_height_m1 = 12'd255;
  logic [  7:0] cfg_tiles_x_m1 = 8'd7;
  logic [ 31:0] cfg_fb_base = 32'h1000_0000;
  logic [ 31:0] cfg_fb_pitch = 32'd1024;
  logic [ 31:0] cfg_save_base = 32'h2000_0000;
  logic [ 31:0] cfg_clear_color = 32'h11223344;
  logic [ 31:0] cfg_clear_depth = 32'h5A_FFFFFF;
  logic         cfg_depth_store = 1'b0;
  logic         ax_render_start = 1'b0;

  logic         rs_zt_valid = 1'b0;
  logic         tl_zr_ready;
  logic         rs_zt_kind = 1'b0;
  logic [  7:0] rs_zt_word = '0;
  logic [  3:0] rs_zt_mask = '0;
  logic [ 95:0] rs_zt_depth = '0;
  logic [ 85:0] rs_zt_zs = '0;
  logic         rs_zt_facing = 1'b0;
  logic [ 35:0] rs_zt_tile = '0;
  logic         tl_zr_valid;
  logic [  3:0] tl_zr_pass;
  logic         rs_zn_valid = 1'b0;
  logic         tl_zn_ready;
  logic [  3:0] rs_zn_block = '0;
  logic [ 15:0] rs_zn_tile = '0;
  logic         tl_own_valid;
  logic [ 15:0] tl_own_tile;
  logic [ 15:0] tl_own_ready;
  logic         tl_hand_done;
  logic         od_sb_any = 1'b0;
  logic         od_zt_valid = 1'b0;
  logic         tl_zo_ready;
  logic         od_zt_kind = 1'b0;
  logic [  7:0] od_zt_word = '0;
  logic [  3:0] od_zt_mask = '0;
  logic [ 95:0] od_zt_depth = '0;
  logic [ 85:0] od_zt_zs = '0;
  logic         od_zt_facing = 1'b0;
  logic [ 35:0] od_zt_tile = '0;
  logic         tl_zo_valid;
  logic [  3:0] tl_zo_pass;

  logic         od_ct_rd_valid = 1'b0;
  logic [  7:0] od_ct_rd_word = '0;
  logic         tl_ct_rd_valid;
  logic [127:0] tl_ct_rd_data;
  logic         od_ct_wr_valid = 1'b0;
  logic [  7:0] od_ct_wr_word = '0;
  logic [127:0] od_ct_wr_data = '0;
  logic [  3:0] od_ct_wr_lanes = '0;
  logic         od_tok_valid = 1'b0;
  logic         tl_tok_ready;
  logic [ 19:0] od_tok_tile = '0;

  logic         tl_ar_valid;
  logic         ax_tl_ar_ready = 1'b0;
  logic [ 31:0] tl_ar_addr;
  logic [  7:0] tl_ar_len;
  logic         ax_tl_r_valid = 1'b0;
  logic         tl_r_ready;
  logic [127:0] ax_tl_r_data = '0;
  logic [  1:0] ax_tl_r_resp = '0;
  logic         ax_tl_r_last = 1'b0;
  logic         tl_aw_valid;
  logic         ax_tl_aw_ready = 1'b0;
  logic [ 31:0] tl_aw_addr;
  logic [  7:0] tl_aw_len;
  logic         tl_w_valid;
  logic         ax_tl_w_ready = 1'b0;
  logic [127:0] tl_w_data;
  logic [ 15:0] tl_w_strb;
  logic         tl_w_last;
  logic         ax_tl_b_valid = 1'b0;
  logic         tl_b_ready;
  logic [  1:0] ax_tl_b_resp = 2'b00;
  logic         tl_render_done;

  tn_tile dut (.*);

  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("%0t ERROR %s", $time, msg);
  endtask

  // ---------------------------------------------------------------------
  // depth model

  logic [31:0] zmodel        [NWORD] [4];
  bit          zclear        [NWORD];
  bit          zown_valid;
  logic [15:0] zown_tile;
  logic [19:0] zown_desc;
  logic [19:0] hand_q        [    $];
  int          hand_done = 0;
  logic [ 3:0] exp_zo        [    $];
  logic [ 3:0] exp_zr        [    $];
  logic [ 7:0] word_zo       [    $];
  logic [ 7:0] word_zr       [    $];

  function automatic bit cmp_fn(input logic [2:0] fn, input logic [23:0] a, input logic [23:0] b);
    case (fn)
      0: return 0;
      1: return a < b;
      2: return a == b;
      3: return a <= b;
      4: return a > b;
      5: return a != b;
      6: return a >= b;
      default: return 1;
    endcase
  endfunction

  function automatic logic [7:0] apply_op(input logic [2:0] op, input logic [7:0] s,
                                          input logic [7:0] ref_value, input logic [7:0] wmask);
    logic [7:0] r;
    case (op)
      0: r = s;
      1: r = 0;
      2: r = ref_value;
      3: r = (s == 255) ? 8'd255 : s + 1;
      4: r = (s == 0) ? 8'd0 : s - 1;
      5: r = ~s;
      6: r = s + 1;
      default: r = s - 1;
    endcase
    return (s & ~wmask) | (r & wmask);
  endfunction

  // one sample through steps 1 to 3 of the per-sample operations
  function automatic bit sample_ops(input bit d16, inout logic [31:0] slot, input logic [23:0] z,
                                    input logic [85:0] zs, input bit facing);
    bit den = zs[0], dwr = zs[1], sen = zs[5];
    logic [ 2:0] dfn = zs[4:2];
    logic [35:0] face = facing ? zs[49:14] : zs[85:50];
    logic [7:0] ref_value = face[19:12], rmask = face[27:20], wmask = face[35:28];
    logic [ 7:0] s = slot[31:24];
    logic [23:0] stored_z = d16 ? {8'd0, slot[15:0]} : slot[23:0];
    logic [23:0] zv = d16 ? {8'd0, z[15:0]} : z;
    if (d16) sen = 0;
    if (sen && !cmp_fn(face[2:0], {16'd0, ref_value & rmask}, {16'd0, s & rmask})) begin
      slot[31:24] = apply_op(face[5:3], s, ref_value, wmask);
      return 0;
    end
    if (den && !cmp_fn(dfn, zv, stored_z)) begin
      if (sen) slot[31:24] = apply_op(face[8:6], s, ref_value, wmask);
      return 0;
    end
    if (sen) slot[31:24] = apply_op(face[11:9], s, ref_value, wmask);
    if (den && dwr) begin
      if (d16) slot[15:0] = z[15:0];
      else slot[23:0] = z;
    end
    return 1;
  endfunction

  function automatic logic [31:0] depth_clear_lane();
    return cfg_depth_fmt ? {16'd0, cfg_clear_depth[23:8]} : cfg_clear_depth;
  endfunction

  // save area: reads return what was written, or a fixed pattern
  logic [7:0] mem     [longint];
  bit         bad_beat[longint];

  function automatic logic [7:0] mem_byte(input longint a);
    if (mem.exists(a)) return mem[a];
    return 8'(a * 37 + (a >> 8) * 11 + 5);
  endfunction

  function automatic longint save_tile_base(input logic [19:0] desc);
    return longint'(cfg_save_base) + 8192 * (desc[15:8] * (cfg_tiles_x_m1 + 1) + desc[7:0]);
  endfunction

  function automatic logic [127:0] saved_word(input longint a);
    logic [127:0] v;
    for (int k = 0; k < 16; k++) v[8*k+:8] = mem_byte(a + k);
    return v;
  endfunction

  task automatic load_depth(input logic [19:0] desc);
    longint base = save_tile_base(desc) + 4096;
    for (int w = 0; w < NWORD; w++) begin
      logic [127:0] v = saved_word(base + 16 * w);
      if (bad_beat.exists(base + 16 * w)) continue;
      for (int l = 0; l < 4; l++) zmodel[w][l] = v[32*l+:32];
      zclear[w] = 0;
    end
  endtask

  task automatic expect_depth_save(input logic [19:0] desc);
    longint base = save_tile_base(desc) + 4096;
    for (int w = 0; w < NWORD; w++) begin
      for (int l = 0; l < 4; l++) begin
        logic [31:0] v = zclear[w] ? depth_clear_lane() : zmodel[w][l];
        for (int k = 0; k < 4; k++) expect_mem[base+16*w+4*l+k] = v[8*k+:8];
      end
    end
  endtask

  task automatic model_depth(input bit kind, input logic [7:0] word, input logic [3:0] mask,
                             input logic [95:0] depth, input logic [85:0] zs, input bit facing,
                             input logic [19:0] tile, output logic [3:0] pass);
    pass = 0;
    if (kind) begin
      if (!zown_valid || zown_tile != tile[15:0]) begin
        if (zown_valid && (zown_desc[18] || cfg_depth_store)) expect_depth_save(zown_desc);
        for (int w = 0; w < NWORD; w++) zclear[w] = 1;
        if (tile[17]) load_depth(tile);
        if (hand_q.size() == 0 && tile[17]) load_color(ccur, tile);
        hand_q.push_back(tile);
        hand_done++;
      end
      zown_valid = 1;
      zown_tile  = tile[15:0];
      zown_desc  = tile;
      return;
    end
    if (zclear[word]) begin
      for (int l = 0; l < 4; l++) zmodel[word][l] = depth_clear_lane();
      zclear[word] = 0;
    end
    for (int l = 0; l < 4; l++) begin
      if (mask[l]) begin
        logic [31:0] slot = zmodel[word][l];
        pass[l] = sample_ops(cfg_depth_fmt, slot, depth[24*l+:24], zs, facing);
        zmodel[word][l] = slot;
      end
    end
  endtask

  task automatic model_order();
    logic [3:0] pass;
    model_depth(od_zt_kind, od_zt_word, od_zt_mask, od_zt_depth, od_zt_zs, od_zt_facing,
                od_zt_tile, pass);
    if (!od_zt_kind) begin
      exp_zo.push_back(pass);
      word_zo.push_back(od_zt_word);
    end
  endtask

  task automatic model_rast();
    logic [3:0] pass;
    model_depth(rs_zt_kind, rs_zt_word, rs_zt_mask, rs_zt_depth, rs_zt_zs, rs_zt_facing,
                rs_zt_tile, pass);
    if (!rs_zt_kind) begin
      exp_zr.push_back(pass);
      word_zr.push_back(rs_zt_word);
    end
  endtask

  // Accepted requests update the model in acceptance order. Of two taken in
  // one clock, release goes first unless the rasterizer's is a handover.
  always @(posedge clk) begin
    logic [3:0] e;
    logic [7:0] w;
    bit order_take, rast_take;
    if (rst_n) begin
      order_take = od_zt_valid && tl_zo_ready;
      rast_take  = rs_zt_valid && tl_zr_ready;
      if (rast_take && rs_zt_kind) model_rast();
      if (order_take) model_order();
      if (rast_take && !rs_zt_kind) model_rast();
      if (tl_zo_valid) begin
        checks++;
        if (exp_zo.size() == 0) fail("release response with nothing pending");
        else begin
          e = exp_zo.pop_front();
          w = word_zo.pop_front();
          if (e !== tl_zo_pass)
            fail($sformatf(
                 "release pass %h expected %h, word %0d of tile %h", tl_zo_pass, e, w, zown_desc));
        end
      end
      if (tl_zr_valid) begin
        checks++;
        if (exp_zr.size() == 0) fail("rasterizer response with nothing pending");
        else begin
          e = exp_zr.pop_front();
          w = word_zr.pop_front();
          if (e !== tl_zr_pass)
            fail($sformatf(
                 "rasterizer pass %h expected %h, word %0d of tile %h", tl_zr_pass, e, w, zown_desc
                 ));
        end
      end
    end
  end

  function automatic logic [85:0] random_zs(input bit simple);
    logic [85:0] zs = {$urandom, $urandom, $urandom};
    if (simple) begin
      zs[0]   = 1;
      zs[1]   = 1;
      zs[4:2] = 3'd1;
      zs[5]   = 0;
    end
    return zs;
  endfunction

  function automatic logic [95:0] random_depth();
    logic [95:0] d;
    for (int l = 0; l < 4; l++) begin
      // few distinct values so that equal compares happen
      d[24*l+:24] = {$urandom_range(0, 3), 14'h0, 8'($urandom_range(0, 3))} | 24'h3F0000;
      if ($urandom_range(0, 3) == 0) d[24*l+:24] = 24'($urandom);
    end
    return d;
  endfunction

  int depth_cycles_left = 0;
  int depth_word_span = 4;
  logic [7:0] depth_word_mask = 8'hFF;
  int depth_tile_rate = 0;
  bit depth_simple = 0;
  logic [15:0] depth_tile_pos = 0;

  // request generator: a new request only after the previous one was taken
  always @(negedge clk) begin
    if (depth_cycles_left > 0) begin
      depth_cycles_left--;
      if (!od_zt_valid && $urandom_range(0, 2) != 0) begin
        od_zt_valid  = 1;
        od_zt_kind   = 0;
        od_zt_word   = 8'($urandom_range(0, depth_word_span - 1)) & depth_word_mask;
        od_zt_mask   = 4'($urandom);
        od_zt_depth  = random_depth();
        od_zt_zs     = random_zs(depth_simple);
        od_zt_facing = 1'($urandom);
        od_zt_tile   = {4'd0, depth_tile_pos};
        if (depth_tile_rate != 0 && $urandom_range(0, depth_tile_rate) == 0) begin
          od_zt_kind = 1;
          if ($urandom_range(0, 1)) depth_tile_pos = 16'($urandom);
          od_zt_tile = {4'd0, depth_tile_pos};
        end
      end
      if (!rs_zt_valid && $urandom_range(0, 1) != 0) begin
        rs_zt_valid  = 1;
        rs_zt_kind   = 0;
        rs_zt_word   = 8'($urandom_range(0, depth_word_span - 1)) & depth_word_mask;
        rs_zt_mask   = 4'($urandom);
        rs_zt_depth  = random_depth();
        rs_zt_zs     = random_zs(depth_simple);
        rs_zt_facing = 1'($urandom);
        rs_zt_tile   = {4'd0, depth_tile_pos};
        if (depth_tile_rate != 0 && $urandom_range(0, depth_tile_rate) == 0) begin
          rs_zt_kind = 1;
          if ($urandom_range(0, 1)) depth_tile_pos = 16'($urandom);
          rs_zt_tile = {4'd0, depth_tile_pos};
        end
      end
    end
  end

  // drop a request once the clock edge took it
  always @(posedge clk) begin
    if (od_zt_valid && tl_zo_ready) od_zt_valid <= 0;
    if (rs_zt_valid && tl_zr_ready) rs_zt_valid <= 0;
  end

  task automatic run_depth(input int cycles, input int span, input int tile_rate, input bit simple);
    depth_word_span = span;
    depth_tile_rate = tile_rate;
    depth_simple = simple;
    depth_cycles_left = cycles;
    wait (depth_cycles_left == 0);
    wait (!od_zt_valid && !rs_zt_valid);
    // a test may still wait in the pipeline for a word being saved or filled
    for (int n = 0; n < 4000 && (exp_zo.size() != 0 || exp_zr.size() != 0); n++) @(posedge clk);
    repeat (10) @(posedge clk);
    if (exp_zo.size() != 0 || exp_zr.size() != 0) fail("depth responses missing");
  endtask

  // ---------------------------------------------------------------------
  // color model

  logic [127:0] cmodel          [2] [NWORD];
  bit           cclear          [2] [NWORD];
  int           ccur = 0;
  logic [127:0] exp_rd          [$];
  int           rd_pipe         [$];

  int           tokens_done = 0;

  function automatic logic [127:0] color_word(input int b, input int w);
    return cclear[b][w] ? {4{cfg_clear_color}} : cmodel[b][w];
  endfunction

  task automatic load_color(input int b, input logic [19:0] desc);
    longint base = save_tile_base(desc);
    for (int w = 0; w < NWORD; w++) begin
      cclear[b][w] = bad_beat.exists(base + 16 * w);
      cmodel[b][w] = saved_word(base + 16 * w);
    end
  endtask

  always @(posedge clk) begin
    logic [127:0] e;
    logic [127:0] old;
    if (rst_n) begin
      if (tl_ct_rd_valid) begin
        checks++;
        if (exp_rd.size() == 0) fail("color read data with nothing pending");
        else begin
          e = exp_rd.pop_front();
          if (e !== tl_ct_rd_data) fail($sformatf("color read %h expected %h", tl_ct_rd_data, e));
        end
      end
      if (od_ct_rd_valid) exp_rd.push_back(color_word(ccur, od_ct_rd_word));
      if (od_ct_wr_valid) begin
        old = color_word(ccur, od_ct_wr_word);
        for (int l = 0; l < 4; l++) begin
          if (od_ct_wr_lanes[l]) old[32*l+:32] = od_ct_wr_data[32*l+:32];
        end
        cmodel[ccur][od_ct_wr_word] = old;
        cclear[ccur][od_ct_wr_word] = 0;
      end
      // The ended tile is written back, and the other buffer comes in cleared
      // or reloaded for the next handover's tile.
      if (od_tok_valid && tl_tok_ready) begin
        expect_tile(ccur, od_tok_tile);
        if (od_tok_tile[16] && zown_valid && (zown_desc[18] || cfg_depth_store))
          expect_depth_save(zown_desc);
        for (int w = 0; w < NWORD; w++) cclear[ccur][w] = 1;
        ccur = 1 - ccur;
        tokens_done++;
        if (hand_q.size() > tokens_done && hand_q[tokens_done][17])
          load_color(ccur, hand_q[tokens_done]);
      end
    end
  end

  task automatic color_traffic(input int cycles, input int span, input int write_all);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      od_ct_rd_valid = 1'($urandom_range(0, 2) == 0);
      od_ct_rd_word  = 8'($urandom_range(0, span - 1));
      od_ct_wr_valid = 1'($urandom_range(0, 1));
      od_ct_wr_word  = write_all ? 8'(n) : 8'($urandom_range(0, span - 1));
      od_ct_wr_data  = {$urandom, $urandom, $urandom, $urandom};
      od_ct_wr_lanes = 4'($urandom);
      if (write_all && n < NWORD && $urandom_range(0, 7) != 0) od_ct_wr_valid = 1;
    end
    @(negedge clk);
    od_ct_rd_valid = 0;
    od_ct_wr_valid = 0;
  endtask

  // ---------------------------------------------------------------------
  // memory model for the write channels

  logic [ 7:0] expect_mem        [longint];
  bit          written           [longint];
  logic [31:0] aw_addr_q         [$];
  int          aw_len_q          [$];
  int          b_delay_q         [$];
  int          w_beat = 0;
  int          aw_ready_pct = 70;
  int          w_ready_pct = 80;
  int          bursts = 0;

  always @(negedge clk) begin
    ax_tl_aw_ready = rst_n && ($urandom_range(0, 99) < aw_ready_pct);
    ax_tl_w_ready  = rst_n && (aw_addr_q.size() != 0) && ($urandom_range(0, 99) < w_ready_pct);
  end

  always @(posedge clk) begin
    logic [31:0] base;
    if (rst_n) begin
      if (tl_aw_valid && ax_tl_aw_ready) begin
        if (tl_aw_len > 15) fail("burst longer than 16 beats");
        if (tl_aw_addr[3:0] != 0) fail("unaligned burst");
        if ((tl_aw_addr & 32'hFFF) + (tl_aw_len + 1) * 16 > 4096) fail("burst crosses 4 KiB");
        aw_addr_q.push_back(tl_aw_addr);
        aw_len_q.push_back(tl_aw_len);
        bursts++;
      end
      if (tl_w_valid && ax_tl_w_ready) begin
        base = aw_addr_q[0] + 16 * w_beat;
        for (int b = 0; b < 16; b++) begin
          if (tl_w_strb[b]) begin
            mem[longint'(base)+b] = tl_w_data[8*b+:8];
            written[longint'(base)+b] = 1;
          end
        end
        if (tl_w_last != (w_beat == aw_len_q[0])) fail("wlast misplaced");
        if (w_beat == aw_len_q[0]) begin
          void'(aw_addr_q.pop_front());
          void'(aw_len_q.pop_front());
          b_delay_q.push_back($urandom_range(1, 20));
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
  end

  int b_timer = 0;
  always @(negedge clk) begin
    if (ax_tl_b_valid && tl_b_ready) ax_tl_b_valid = 0;
    if (!ax_tl_b_valid && b_delay_q.size() != 0) begin
      if (b_timer >= b_delay_q[0]) begin
        void'(b_delay_q.pop_front());
        ax_tl_b_valid = 1;
        b_timer = 0;
      end else begin
        b_timer++;
      end
    end
  end

  // read channel: bursts answered in order after a random latency
  int     ar_ready_pct = 70;
  int     r_gap_pct = 20;
  longint rd_addr_q           [$];
  int     rd_len_q            [$];
  longint rd_due_q            [$];
  int     rd_beat = 0;
  longint cycle = 0;
  int     read_bursts = 0;
  int     read_errors = 0;
  int     rd_latency_min = 6;
  int     rd_latency_max = 60;

  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    ax_tl_ar_ready = rst_n && ($urandom_range(0, 99) < ar_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_addr_q.delete();
      rd_len_q.delete();
      rd_due_q.delete();
      rd_beat = 0;
    end else begin
      if (tl_ar_valid && ax_tl_ar_ready) begin
        checks++;
        if (tl_ar_len > 15) fail("read burst longer than 16 beats");
        if (tl_ar_addr[3:0] != 0) fail("unaligned read burst");
        if ((tl_ar_addr & 32'hFFF) + (tl_ar_len + 1) * 16 > 4096) fail("read burst crosses 4 KiB");
        rd_addr_q.push_back(tl_ar_addr);
        rd_len_q.push_back(tl_ar_len);
        rd_due_q.push_back(cycle + $urandom_range(rd_latency_min, rd_latency_max));
        read_bursts++;
      end
      if (ax_tl_r_valid) begin
        if (!tl_r_ready) fail("read data refused");
        if (ax_tl_r_resp != 0) read_errors++;
        if (rd_beat == rd_len_q[0]) begin
          void'(rd_addr_q.pop_front());
          void'(rd_len_q.pop_front());
          void'(rd_due_q.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end
    end
  end

  always @(negedge clk) begin
    longint a;
    ax_tl_r_valid = 0;
    if (rst_n && rd_addr_q.size() != 0 && cycle >= rd_due_q[0] && $urandom_range(
            0, 99
        ) >= r_gap_pct) begin
      a = rd_addr_q[0] + 16 * rd_beat;
      ax_tl_r_valid = 1;
      ax_tl_r_data = saved_word(a);
      ax_tl_r_resp = bad_beat.exists(a) ? 2'b10 : 2'b00;
      ax_tl_r_last = (rd_beat == rd_len_q[0]);
    end
  end

  int done_pulses = 0;
  always @(posedge clk) if (rst_n && tl_render_done) done_pulses++;

  // expected framebuffer bytes of one tile, from the tile buffer layout
  function automatic logic [9:0] chan_of(input logic [1:0] fmt, input logic [31:0] v, input int c);
    case (fmt)
      1: return (c == 3) ? 10'(v[31:30]) : 10'((v >> (10 * c)) & 32'h3FF);
      2: return (c == 0) ? 10'(v[15:11]) : (c == 1) ? 10'(v[10:5]) : (c == 2) ? 10'(v[4:0]) : 10'd0;
      default: return 10'((v >> (8 * c)) & 32'hFF);
    endcase
  endfunction

  function automatic logic [31:0] pixel_of(input logic [1:0] fmt, input logic [9:0] ch[4]);
    case (fmt)
      1: return {ch[3][1:0], ch[2], ch[1], ch[0]};
      2: return {16'd0, ch[0][4:0], ch[1][5:0], ch[2][4:0]};
      default: return {ch[3][7:0], ch[2][7:0], ch[1][7:0], ch[0][7:0]};
    endcase
  endfunction

  task automatic expect_tile(input int b, input logic [19:0] desc);
    int tx = desc[7:0], ty = desc[15:8];
    int size = cfg_msaa ? 16 : 32;
    int bpp = (cfg_color_fmt == 2) ? 2 : 4;
    if (desc[18]) begin
      longint base = longint'(cfg_save_base) + 8192 * (ty * (cfg_tiles_x_m1 + 1) + tx);
      for (int w = 0; w < NWORD; w++) begin
        logic [127:0] v = color_word(b, w);
        for (int k = 0; k < 16; k++) expect_mem[base+16*w+k] = v[8*k+:8];
      end
      return;
    end
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        int px = tx * size + x, py = ty * size + y;
        logic [31:0] value;
        longint addr;
        if (px > cfg_width_m1 || py > cfg_height_m1) continue;
        if (!cfg_msaa) begin
          logic [127:0] w = color_word(b, 16 * (y / 2) + x / 2);
          value = w[32*((x%2)+2*(y%2))+:32];
        end else begin
          logic [9:0] ch[4];
          for (int c = 0; c < 4; c++) begin
            int sum = 2;
            for (int s = 0; s < 4; s++) begin
              logic [127:0] w = color_word(b, 64 * s + 8 * (y / 2) + x / 2);
              sum += chan_of(cfg_color_fmt, w[32*((x%2)+2*(y%2))+:32], c);
            end
            ch[c] = 10'(sum >> 2);
          end
          value = pixel_of(cfg_color_fmt, ch);
        end
        addr = longint'(cfg_fb_base) + longint'(py) * cfg_fb_pitch + px * bpp;
        for (int k = 0; k < bpp; k++) expect_mem[addr+k] = value[8*k+:8];
      end
    end
  endtask

  task automatic send_token(input logic [19:0] desc);
    @(negedge clk);
    od_tok_valid = 1;
    od_tok_tile  = desc;
    @(posedge clk);
    while (!tl_tok_ready) @(posedge clk);
    @(negedge clk);
    od_tok_valid = 0;
  endtask

  task automatic compare_memory(input string name);
    int bad = 0;
    foreach (expect_mem[a]) begin
      checks++;
      if (!written.exists(a)) begin
        if (bad++ < 5) fail($sformatf("%s: byte %h not written", name, a));
      end else if (mem[a] !== expect_mem[a]) begin
        if (bad++ < 5)
          fail($sformatf("%s: byte %h = %h expected %h", name, a, mem[a], expect_mem[a]));
      end
    end
    foreach (written[a]) begin
      if (!expect_mem.exists(a)) begin
        if (bad++ < 5) fail($sformatf("%s: stray byte written at %h", name, a));
      end
    end
    $display("%s: %0d bytes, %0d bursts, %0d mismatches", name, expect_mem.size(), bursts, bad);
    written.delete();
    expect_mem.delete();
    bursts = 0;
  endtask

  task automatic reset_models();
    @(negedge clk);
    rst_n = 0;
    od_zt_valid = 0;
    rs_zt_valid = 0;
    od_tok_valid = 0;
    od_ct_rd_valid = 0;
    od_ct_wr_valid = 0;
    depth_cycles_left = 0;
    ax_tl_b_valid = 0;
    b_delay_q.delete();
    aw_addr_q.delete();
    aw_len_q.delete();
    w_beat = 0;
    exp_zo.delete();
    exp_zr.delete();
    word_zo.delete();
    word_zr.delete();
    exp_rd.delete();
    for (int w = 0; w < NWORD; w++) zclear[w] = 1;
    for (int b = 0; b < 2; b++) for (int w = 0; w < NWORD; w++) cclear[b][w] = 1;
    zown_valid = 0;
    ccur = 0;
    hand_q.delete();
    hand_done   = 0;
    tokens_done = 0;
    done_pulses = 0;
    repeat (3) @(negedge clk);
    checks++;
    if (tl_zr_ready || tl_zo_ready || tl_tok_ready || tl_ar_valid || tl_aw_valid || tl_w_valid)
      fail("port open during reset");
    reset_release();
  endtask

  // Configuration is taken at a render start, so reset ends with one, in the
  // first clock out of reset.
  task automatic reset_release();
    rst_n = 1;
    ax_render_start = 1;
    @(negedge clk);
    ax_render_start = 0;
  endtask

  task automatic render_start();
    @(negedge clk);
    ax_render_start = 1;
    @(negedge clk);
    ax_render_start = 0;
    for (int b = 0; b < 2; b++) for (int w = 0; w < NWORD; w++) cclear[b][w] = 1;
    for (int w = 0; w < NWORD; w++) zclear[w] = 1;
    zown_valid = 0;
    hand_q.delete();
    hand_done   = 0;
    tokens_done = 0;
  endtask

  // two tiles in ping-pong; the second is filled while the first drains
  task automatic writeback_case(input string name, input bit msaa, input logic [1:0] fmt,
                                input int width, input int height, input logic [31:0] fb_base,
                                input logic [31:0] pitch, input logic [19:0] tile0,
                                input logic [19:0] tile1);
    int start;
    int cycles;
    cfg_msaa = msaa;
    cfg_color_fmt = fmt;
    cfg_width_m1 = 12'(width - 1);
    cfg_height_m1 = 12'(height - 1);
    cfg_fb_base = fb_base;
    cfg_fb_pitch = pitch;
    cfg_clear_color = $urandom;
    render_start();
    color_traffic(300, NWORD, 1);
    send_token(tile0);
    start = $time;
    color_traffic(300, NWORD, 1);
    send_token(tile1 | (20'd1 << 16));
    cycles = ($time - start) / 2;
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory($sformatf("%s (first tile to second token %0d clocks)", name, cycles));
  endtask

  // ---------------------------------------------------------------------
  // renders with depth handovers, saves and reloads

  localparam logic [19:0] TD_LAST = 20'h1_0000;
  localparam logic [19:0] TD_RELOAD = 20'h2_0000;
  localparam logic [19:0] TD_SAVE = 20'h4_0000;

  int stall_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && ((od_zt_valid && !od_zt_kind && !tl_zo_ready) ||
                  (rs_zt_valid && !rs_zt_kind && !tl_zr_ready)))
      stall_cycles++;
  end

  task automatic rast_tile(input logic [35:0] desc);
    @(negedge clk);
    while (rs_zt_valid) @(negedge clk);
    rs_zt_valid = 1;
    rs_zt_kind  = 1;
    rs_zt_tile  = desc;
    rs_zt_word  = 0;
    rs_zt_mask  = 0;
    wait (!rs_zt_valid);
  endtask

  task automatic rast_test(input logic [7:0] word);
    @(negedge clk);
    while (rs_zt_valid) @(negedge clk);
    rs_zt_valid  = 1;
    rs_zt_kind   = 0;
    rs_zt_word   = word;
    rs_zt_mask   = 4'hF;
    rs_zt_depth  = random_depth();
    rs_zt_zs     = random_zs(1);
    rs_zt_facing = 1;
    wait (!rs_zt_valid);
  endtask

  // handover descriptor of tile i, naming the tile handed over after it
  function automatic logic [35:0] hand_desc(input logic [19:0] descs[$], input int i);
    logic last = (i == descs.size() - 1);
    logic [19:0] desc = descs[i] | (last ? TD_LAST : 20'd0);
    return {last ? desc[15:0] : descs[i+1][15:0], desc};
  endfunction

  // tiles of one render: depth traffic per tile, color traffic and a token
  task automatic render_tiles(input string name, input logic [19:0] descs[$], input int tests,
                              input int span, input int color_cycles);
    int tested = 0;
    render_start();
    fork
      begin
        foreach (descs[i]) begin
          rast_tile(hand_desc(descs, i));
          run_depth(tests, span, 0, 0);
          tested++;
        end
      end
      begin
        foreach (descs[i]) begin
          wait (hand_done > i);
          color_traffic(color_cycles, NWORD, 0);
          wait (tested > i);
          send_token(descs[i] | ((i == descs.size() - 1) ? TD_LAST : 20'd0));
        end
      end
    join
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory(name);
  endtask

  function automatic void tiles_with(ref logic [19:0] descs[$], input logic [19:0] flags);
    foreach (descs[i]) descs[i] = {flags[19:16], descs[i][15:0]};
  endfunction

  // Handover cost: clocks from presenting a tile's handover to its acceptance,
  // then to the answer of a test on word 0 and of one on word 255.
  task automatic measure_render(input string name, input logic [19:0] descs[$]);
    int tested = 0;
    render_start();
    fork
      begin
        foreach (descs[i]) begin
          longint t0, t1, t2, t3;
          t0 = cycle;
          rast_tile(hand_desc(descs, i));
          t1 = cycle;
          rast_test(8'd0);
          wait (exp_zr.size() == 0);
          t2 = cycle;
          rast_test(8'd255);
          wait (exp_zr.size() == 0);
          t3 = cycle;
          repeat (8) @(posedge clk);
          tested++;
          $display("handover %s tile %0d: taken %0d, word 0 after %0d, word 255 after %0d", name,
                   i, t1 - t0, t2 - t1, t3 - t1);
        end
      end
      begin
        foreach (descs[i]) begin
          wait (hand_done > i);
          wait (tested > i);
          send_token(descs[i] | ((i == descs.size() - 1) ? TD_LAST : 20'd0));
        end
      end
    join
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory(name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int w = 0; w < NWORD; w++) zclear[w] = 1;
    for (int b = 0; b < 2; b++) for (int w = 0; w < NWORD; w++) cclear[b][w] = 1;

    // ready stays low in reset
    repeat (4) @(posedge clk);
    if (tl_zr_ready || tl_zo_ready || tl_tok_ready || tl_aw_valid || tl_w_valid || tl_b_ready)
      fail("port open during reset");
    @(negedge clk);
    reset_release();
    repeat (2) @(posedge clk);

    // depth port
    run_depth(3000, 2, 0, 1);
    run_depth(3000, 4, 0, 0);
    run_depth(3000, 16, 0, 0);
    run_depth(3000, 4, 40, 0);
    cfg_depth_fmt   = 1;
    cfg_clear_depth = 32'h00_80_1234;
    render_start();
    run_depth(3000, 3, 60, 0);
    cfg_depth_fmt = 0;
    render_start();
    run_depth(2000, 256, 100, 0);
    $display("depth port: %0d responses checked", checks);

    // color port
    color_traffic(2000, 6, 0);
    color_traffic(2000, 256, 0);
    repeat (4) @(posedge clk);

    // writeback and save
    writeback_case("1x RGBA8", 0, 0, 256, 256, 32'h1000_0000, 1024, 20'h0_0102, 20'h0_0103);
    writeback_case("1x RGB565 clipped", 0, 2, 100, 70, 32'h1000_0F80, 208, 20'h0_0203, 20'h0_0202);
    writeback_case("4x RGBA8", 1, 0, 64, 64, 32'h1000_0FF0, 4096, 20'h0_0101, 20'h0_0000);
    writeback_case("4x RGB10A2 clipped", 1, 1, 45, 37, 32'h1000_0040, 304, 20'h0_0202, 20'h0_0102);
    writeback_case("4x RGB565", 1, 2, 48, 48, 32'h1000_0010, 96, 20'h0_0001, 20'h0_0100);
    writeback_case("1x RGBA8 raw save", 0, 0, 256, 256, 32'h1000_0000, 1024, 20'h4_0305,
                   20'h4_0100);
    cfg_save_base = 32'h2000_0FC0;
    writeback_case("4x raw save unaligned", 1, 1, 256, 256, 32'h1000_0000, 1024, 20'h4_0001,
                   20'h0_0000);

    // reset in the middle of depth and color traffic, then traffic at once
    fork
      run_depth(600, 4, 50, 0);
      color_traffic(600, 8, 0);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        rst_n = 0;
        exp_zo.delete();
        exp_zr.delete();
        word_zo.delete();
        word_zr.delete();
        exp_rd.delete();
        for (int w = 0; w < NWORD; w++) zclear[w] = 1;
        for (int b = 0; b < 2; b++) for (int w = 0; w < NWORD; w++) cclear[b][w] = 1;
        zown_valid = 0;
        ccur = 0;
        repeat (3) @(negedge clk);
        checks++;
        if (tl_zr_ready || tl_zo_ready || tl_tok_ready || tl_ct_rd_valid || tl_zo_valid)
          fail("port open during reset");
        reset_release();
      end
    join
    $display("reset under traffic: done");

    // writeback rate with the memory always ready
    aw_ready_pct = 100;
    w_ready_pct = 100;
    cfg_save_base = 32'h2000_0000;
    beat_first = 0;
    beat_total = 0;
    writeback_case("1x RGBA8 full rate", 0, 0, 256, 256, 32'h1000_0000, 1024, 20'h0_0000,
                   20'h0_0001);
    // the first tile's 256 beats, while the second tile fills
    $display("writeback: 256 beats in %0d clocks", (beat_last - beat_first) / 2 + 1);
    checks++;
    if (256 * 100 < 90 * ((beat_last - beat_first) / 2 + 1))
      fail("writeback below 0.9 beats per clock");

    save_reload_cases();

    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  task automatic save_reload_cases();
    logic [19:0] tiles[$];
    int stalls;

    cfg_msaa = 0;
    cfg_color_fmt = 0;
    cfg_depth_fmt = 0;
    cfg_width_m1 = 255;
    cfg_height_m1 = 255;
    cfg_tiles_x_m1 = 7;
    cfg_fb_pitch = 1024;
    cfg_fb_base = 32'h1000_0000;
    cfg_save_base = 32'h2000_0040;
    cfg_clear_depth = 32'h5A_FFFFFF;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    ar_ready_pct = 60;
    r_gap_pct = 20;

    // partial render, then a resumed partial render, then the final render
    tiles = '{20'h0_0000, 20'h0_0001, 20'h0_0203, 20'h0_0700, 20'h0_0107};
    stalls = stall_cycles;
    tiles_with(tiles, TD_SAVE);
    render_tiles("partial render, SAVE", tiles, 1500, 256, 300);
    bad_beat[save_tile_base(tiles[1])+16*7] = 1;
    bad_beat[save_tile_base(tiles[1])+4096+16*9] = 1;
    bad_beat[save_tile_base(tiles[2])+4096+16*255] = 1;
    tiles_with(tiles, TD_RELOAD | TD_SAVE);
    render_tiles("resumed render, RELOAD and SAVE, read errors", tiles, 1500, 256, 300);
    bad_beat.delete();
    tiles_with(tiles, TD_RELOAD);
    cfg_depth_store = 1;
    render_tiles("final render, RELOAD and ZSTORE", tiles, 1500, 256, 300);
    $display("stalled test clocks on pending words: %0d", stall_cycles - stalls);
    checks++;
    if (stall_cycles == stalls) fail("no test ever waited on a pending word");

    // Tests on one bank only, so reload beats keep meeting pipeline writes.
    // Reads come back at full rate to fill the landing queues.
    ar_ready_pct = 100;
    r_gap_pct = 0;
    depth_word_mask = 8'hFE;
    tiles = '{20'h0_0404, 20'h0_0405, 20'h0_0406};
    tiles_with(tiles, TD_SAVE);
    render_tiles("partial render, even words", tiles, 1200, 256, 200);
    tiles_with(tiles, TD_RELOAD);
    render_tiles("final render, RELOAD, even words", tiles, 1200, 256, 200);
    depth_word_mask = 8'hFF;
    ar_ready_pct = 60;
    r_gap_pct = 20;

    // Reset in the middle of a resumed render, with preload, reload reads and
    // a depth save in flight, then a render at once.
    for (int cut = 150; cut < 1200; cut += 350) begin
      tiles_with(tiles, TD_RELOAD | TD_SAVE);
      render_start();
      fork
        begin
          rast_tile(tiles[0]);
          run_depth(300, 256, 0, 0);
          rast_tile(tiles[1]);
          run_depth(300, 256, 0, 0);
        end
        begin
          repeat (cut) @(posedge clk);
          reset_models();
        end
      join
      repeat (1500) @(posedge clk);
      written.delete();
      expect_mem.delete();
    end
    tiles_with(tiles, TD_RELOAD);
    render_tiles("final render after reset, RELOAD", tiles, 600, 256, 200);

    // depth store at a final render without reload, slow memory
    aw_ready_pct = 25;
    w_ready_pct = 30;
    tiles = '{20'h0_0505, 20'h0_0506, 20'h0_0605};
    render_tiles("final render, ZSTORE, write backpressure", tiles, 800, 16, 200);
    cfg_depth_store = 0;

    // 4x D16 RGB565 round trip, slow reads
    cfg_msaa = 1;
    cfg_color_fmt = 2;
    cfg_depth_fmt = 1;
    cfg_clear_depth = 32'h00_8123_45;
    cfg_width_m1 = 99;
    cfg_height_m1 = 63;
    cfg_tiles_x_m1 = 6;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    ar_ready_pct = 20;
    r_gap_pct = 60;
    tiles = '{20'h0_0000, 20'h0_0306, 20'h0_0102};
    tiles_with(tiles, TD_SAVE);
    render_tiles("4x partial render", tiles, 1000, 256, 200);
    tiles_with(tiles, TD_RELOAD);
    render_tiles("4x final render, RELOAD, read backpressure", tiles, 1000, 256, 200);

    // handover cost with the memory always ready and 100 clocks of read latency
    cfg_msaa = 0;
    cfg_color_fmt = 0;
    cfg_depth_fmt = 0;
    cfg_width_m1 = 255;
    cfg_height_m1 = 255;
    cfg_tiles_x_m1 = 7;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    rd_latency_min = 100;
    rd_latency_max = 100;
    tiles = '{20'h0_0300, 20'h0_0301, 20'h0_0302};
    measure_render("clear", tiles);
    tiles_with(tiles, TD_SAVE);
    measure_render("SAVE", tiles);
    tiles_with(tiles, TD_RELOAD | TD_SAVE);
    measure_render("RELOAD and SAVE", tiles);
    rd_latency_min = 6;
    rd_latency_max = 60;

    name_order_case();
    late_hold_case();
    chain_hold_case();
  endtask

  // Save order of named blocks: names given before the handover wait for it,
  // then the named blocks go first in the order named and the rest follow in
  // index order.
  int save_order[$];
  bit save_watch = 0;
  always @(posedge clk) begin
    if (save_watch && dut.u_depth.u_pending.sa_valid && dut.u_depth.u_pending.sa_ready)
      save_order.push_back(int'(dut.u_depth.u_pending.sa_block));
  end

  task automatic name_block(input logic [19:0] desc, input logic [3:0] block);
    @(negedge clk);
    rs_zn_valid = 1;
    rs_zn_block = block;
    rs_zn_tile  = desc[15:0];
    @(posedge clk);
    while (!tl_zn_ready) @(posedge clk);
    @(negedge clk);
    rs_zn_valid = 0;
  endtask

  task automatic name_order_case();
    logic [19:0] tiles[$];
    int expected[$];
    expected = '{9, 3, 12, 0, 1, 2, 4, 5, 6, 7, 8, 10, 11, 13, 14, 15};
    tiles = '{20'h0_0302, 20'h0_0303};
    tiles_with(tiles, TD_RELOAD | TD_SAVE);
    render_start();
    fork
      begin
        rast_tile(tiles[0]);
        wait (hand_done > 0);
        repeat (700) @(posedge clk);
        name_block(tiles[1], 4'd9);
        name_block(tiles[1], 4'd3);
        name_block(tiles[1], 4'd12);
        checks++;
        if (!tl_own_valid || tl_own_tile != tiles[0][15:0] || tl_own_ready != 16'hffff)
          fail($sformatf("owner %h ready %h before the second handover", tl_own_tile, tl_own_ready
               ));
        save_order.delete();
        save_watch = 1;
        rast_tile(tiles[1] | TD_LAST);
        wait (tl_own_valid && tl_own_tile == tiles[1][15:0]);
        checks++;
        if (tl_own_ready != 16'h0000)
          fail($sformatf("ready %h at the handover", tl_own_ready));
        wait (tl_own_ready == 16'hffff);
        save_watch = 0;
      end
      begin
        wait (hand_done > 0);
        send_token(tiles[0]);
        wait (hand_done > 1);
        wait (tl_own_ready == 16'hffff);
        send_token(tiles[1] | TD_LAST);
      end
    join
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory("named blocks");
    checks++;
    if (save_order != expected) fail($sformatf("save order %p, expected %p", save_order, expected));
    else $display("named blocks: saved in the order %p", save_order);
  endtask

  // In a reloading render a handover made while the owner is held passes the
  // hold on. The second tile's save waits for the first tile's color save, so
  // the third tile is held, and the fourth takes the hold over.
  task automatic chain_hold_case();
    logic [19:0] tiles[$];
    tiles = '{20'h0_0104, 20'h0_0105, 20'h0_0106, 20'h0_0107};
    tiles_with(tiles, TD_RELOAD | TD_SAVE);
    render_start();
    od_sb_any = 1;
    rast_tile(tiles[0]);
    rast_tile(tiles[1]);
    wait (dut.u_depth.block_pending != 16'h0000);
    wait (dut.u_depth.block_pending == 16'h0000);
    send_token(tiles[0]);
    rast_tile(tiles[2]);
    wait (dut.u_depth.block_pending != 16'h0000);
    wait (dut.u_depth.block_pending == 16'h0000);
    repeat (20) @(posedge clk);
    checks++;
    if (!dut.u_depth.late_hold) fail("the third tile's save did not wait 96 clocks");
    send_token(tiles[1]);
    rast_tile(tiles[3] | TD_LAST);
    wait (dut.u_depth.block_pending != 16'h0000);
    wait (dut.u_depth.block_pending == 16'h0000);
    repeat (20) @(posedge clk);
    checks++;
    if (!dut.u_depth.chain_hold_q) fail("the hold was not passed on");
    checks++;
    if (tl_own_ready != 16'h0000)
      fail($sformatf("ready %h on a tile that holds the hold passed on", tl_own_ready));
    @(negedge clk);
    od_sb_any = 0;
    repeat (2) @(posedge clk);
    checks++;
    if (tl_own_ready != 16'hffff) fail($sformatf("ready %h after the late quads", tl_own_ready));
    else $display("chain hold: passed on in a reloading render, ready once no late quad is pending");
    send_token(tiles[2]);
    send_token(tiles[3] | TD_LAST);
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory("chain hold");
    checks++;
    if (!dut.u_depth.chain_hold_q) fail("the last tile of the render no longer held the hold");
    render_start();
    checks++;
    if (dut.u_depth.chain_hold_q) fail("the hold passed on into the next render");
  endtask

  // A handover whose save waits for the previous tile's writeback keeps the
  // mask clear past the save while late quads are pending.
  task automatic late_hold_case();
    logic [19:0] tiles[$];
    tiles = '{20'h0_0104, 20'h0_0105};
    tiles_with(tiles, TD_SAVE);
    render_start();
    od_sb_any = 1;
    rast_tile(tiles[0]);
    wait (hand_done > 0);
    send_token(tiles[0]);
    rast_tile(tiles[1] | TD_LAST);
    wait (dut.u_depth.block_pending != 16'h0000);
    wait (dut.u_depth.block_pending == 16'h0000);
    repeat (20) @(posedge clk);
    checks++;
    if (!dut.u_depth.late_hold) fail("the save did not wait 96 clocks for the writeback");
    checks++;
    if (tl_own_ready != 16'h0000)
      fail($sformatf("ready %h past the save with late quads pending", tl_own_ready));
    @(negedge clk);
    od_sb_any = 0;
    repeat (2) @(posedge clk);
    checks++;
    if (tl_own_ready != 16'hffff) fail($sformatf("ready %h after the late quads", tl_own_ready));
    else $display("late hold: mask ready once no late quad is pending");
    send_token(tiles[1] | TD_LAST);
    wait (done_pulses != 0);
    done_pulses = 0;
    repeat (5) @(posedge clk);
    compare_memory("late hold");
  endtask

  // beat rate
  longint beat_first = 0;
  longint beat_last = 0;
  int beat_total = 0;
  always @(posedge clk) begin
    if (tl_w_valid && ax_tl_w_ready) begin
      if (beat_total == 0) beat_first = $time;
      if (beat_total < 256) beat_last = $time;
      beat_total++;
    end
  end

  initial begin
    #4000000;
    fail("timeout");
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
