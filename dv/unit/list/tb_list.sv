// Smoke testbench for tn_list with a behavioral AXI memory and setup stand-in

`timescale 1ns / 1ps

module tb_list;

  localparam int TILES_X = 12;
  localparam int TILES_Y = 7;
  localparam int NTILES = TILES_X * TILES_Y;
  localparam logic [31:0] PB_BASE = 32'h0001_0FC0;
  localparam logic [31:0] PB_SIZE = 32'h0004_0000;
  localparam int LATENCY = 100;

  int   seed = 1;
  int   ntri = 400;
  int   errors = 0;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // DUT signals
  logic         ax_bin_start;
  logic         bn_lst_valid;
  logic         ls_bn_ready;
  logic [  1:0] bn_lst_kind;
  logic [511:0] bn_lst_record;
  logic [  1:0] bn_lst_slot;
  logic [ 15:0] bn_lst_tile;
  logic [ 16:0] bn_lst_ntiles;
  logic         su_probe_valid;
  logic         ls_probe_ready;
  logic [ 15:0] su_probe_tile;
  logic         su_slot_load;
  logic [  1:0] su_slot_load_idx;
  logic [  1:0] ls_slot_sel;
  logic [255:0] su_slot_state;
  logic         ls_slot_release;
  logic [  1:0] ls_slot_release_idx;
  logic         ls_ar_valid;
  logic         ax_ls_ar_ready;
  logic [ 31:0] ls_ar_addr;
  logic [  7:0] ls_ar_len;
  logic         ax_ls_r_valid;
  logic         ls_r_ready;
  logic [127:0] ax_ls_r_data;
  logic [  1:0] ax_ls_r_resp;
  logic         ax_ls_r_last;
  logic         ls_aw_valid;
  logic         ax_ls_aw_ready;
  logic [ 31:0] ls_aw_addr;
  logic [  7:0] ls_aw_len;
  logic         ls_w_valid;
  logic         ax_ls_w_ready;
  logic [127:0] ls_w_data;
  logic [ 15:0] ls_w_strb;
  logic         ls_w_last;
  logic         ax_ls_b_valid;
  logic         ls_b_ready;
  logic [  1:0] ax_ls_b_resp;
  logic         ls_bin_done;
  logic [ 23:0] ls_rec_count;
  logic [ 23:0] ls_top_granule;
  logic         ls_cnt_binned;

  tn_list dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_pb_base        (PB_BASE),
      .cfg_pb_size        (PB_SIZE),
      .cfg_tile_count     (17'(NTILES)),
      .ax_bin_start       (ax_bin_start),
      .bn_lst_valid       (bn_lst_valid),
      .ls_bn_ready        (ls_bn_ready),
      .bn_lst_kind        (bn_lst_kind),
      .bn_lst_record      (bn_lst_record),
      .bn_lst_slot        (bn_lst_slot),
      .bn_lst_tile        (bn_lst_tile),
      .bn_lst_ntiles      (bn_lst_ntiles),
      .su_probe_valid     (su_probe_valid),
      .ls_probe_ready     (ls_probe_ready),
      .su_probe_tile      (su_probe_tile),
      .su_slot_load       (su_slot_load),
      .su_slot_load_idx   (su_slot_load_idx),
      .ls_slot_sel        (ls_slot_sel),
      .su_slot_state      (su_slot_state),
      .ls_slot_release    (ls_slot_release),
      .ls_slot_release_idx(ls_slot_release_idx),
      .ls_ar_valid        (ls_ar_valid),
      .ax_ls_ar_ready     (ax_ls_ar_ready),
      .ls_ar_addr         (ls_ar_addr),
      .ls_ar_len          (ls_ar_len),
      .ax_ls_r_valid      (ax_ls_r_valid),
      .ls_r_ready         (ls_r_ready),
      .ax_ls_r_data       (ax_ls_r_data),
      .ax_ls_r_resp       (ax_ls_r_resp),
      .ax_ls_r_last       (ax_ls_r_last),
      .ls_aw_valid        (ls_aw_valid),
      .ax_ls_aw_ready     (ax_ls_aw_ready),
      .ls_aw_addr         (ls_aw_addr),
      .ls_aw_len          (ls_aw_len),
      .ls_w_valid         (ls_w_valid),
      .ax_ls_w_ready      (ax_ls_w_ready),
      .ls_w_data          (ls_w_data),
      .ls_w_strb          (ls_w_strb),
      .ls_w_last          (ls_w_last),
      .ax_ls_b_valid      (ax_ls_b_valid),
      .ls_b_ready         (ls_b_ready),
      .ax_ls_b_resp       (ax_ls_b_resp),
      .ls_bin_done        (ls_bin_done),
      .ls_rec_count       (ls_rec_count),
      .ls_top_granule     (ls_top_granule),
      .ls_cnt_binned      (ls_cnt_binned)
  );

  // memory stand-in, bytes fill with random data on first touch
  byte unsigned mem[int unsigned];

  function automatic byte unsigned mem_rd(int unsigned addr);
    if (!mem.exists(addr)) mem[addr] = 8'($urandom);
    return mem[addr];
  endfunction

  // Writes land in memory when their response is sent and reads sample memory
  // when their data is sent, so a read may pass an older write as on AXI.
  typedef struct {
    longint       due;
    int unsigned  addr;
    logic [127:0] data;
    logic [15:0]  strb;
    bit           last;
  } beat_t;

  beat_t  wq[$];
  longint bq[$];
  typedef struct {
    longint      due;
    int unsigned addr;
  } rd_t;
  rd_t rq[$];
  int unsigned aw_addr_q[$];
  int aw_len_q[$];
  int w_beat = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  initial begin
    #2000000;
    $display("FAIL tb_list: watchdog at cycle %0d", cycle);
    $display("  in valid %0d kind %0d tile %0d ready %0d binning %0d eof %0d flush %0d",
             bn_lst_valid, bn_lst_kind, bn_lst_tile, ls_bn_ready, dut.ls_binning, dut.ls_eof_seen,
             dut.ls_flush_state);
    $display("  q level %0d fills %0d rec_ready %0d res_ok %0d lc_room %0d vic_room %0d",
             dut.ls_q_level, dut.ls_fills_out, dut.lm_rec_ready, dut.res_ok, dut.lc_room,
             dut.lm_vic_room);
    $display("  lc_idle %0d lm_idle %0d wr_active %0d src %0d clear_left %0d clear_out %0d",
             dut.lc_idle, dut.lm_idle, dut.u_mem.lm_wr_active, dut.u_mem.lm_wr_src,
             dut.u_mem.lm_clear_left, dut.u_mem.lm_clear_out);
    if (rq.size() > 0) $display("  rq0 due %0d cycle %0d", rq[0].due, cycle);
    $display("  ds_req %b refs %0d %0d %0d %0d fr_level %0d rt_level %0d rq %0d wq %0d",
             dut.u_mem.lm_ds_req, slot_refs[0], slot_refs[1], slot_refs[2], slot_refs[3],
             dut.u_mem.lm_fr_level, dut.u_mem.lm_rt_level, rq.size(), wq.size());
    $finish;
  end

  // address and data acceptance
  always @(posedge clk) begin
    if (rst_n) begin
      if (ls_ar_valid && ax_ls_ar_ready) begin
        if (ls_ar_len != 0 || ls_ar_addr[3:0] != 0) begin
          $error("bad read burst %h len %0d", ls_ar_addr, ls_ar_len);
          errors++;
        end
        rq.push_back('{cycle + LATENCY + $urandom_range(0, 20), ls_ar_addr});
      end
      if (ls_aw_valid && ax_ls_aw_ready) begin
        if (ls_aw_addr[3:0] != 0 || ls_aw_len > 15
            || (ls_aw_addr[11:0] + (ls_aw_len + 1) * 16) > 4096
            || ls_aw_addr < PB_BASE || ls_aw_addr + (ls_aw_len + 1) * 16 > PB_BASE + PB_SIZE) begin
          $error("bad write burst %h len %0d", ls_aw_addr, ls_aw_len);
          errors++;
        end
        aw_addr_q.push_back(ls_aw_addr);
        aw_len_q.push_back(ls_aw_len);
      end
    end
  end

  // write beats are matched to addresses in order
  int unsigned w_addr_cur;
  int w_len_cur;
  bit w_have = 0;
  beat_t wbuf[$];
  always @(posedge clk) begin
    if (rst_n && ls_w_valid && ax_ls_w_ready) begin
      wbuf.push_back('{0, 0, ls_w_data, ls_w_strb, ls_w_last});
    end
    while (wbuf.size() > 0 && (w_have || aw_addr_q.size() > 0)) begin
      beat_t b;
      if (!w_have) begin
        w_addr_cur = aw_addr_q.pop_front();
        w_len_cur = aw_len_q.pop_front();
        w_beat = 0;
        w_have = 1;
      end
      b = wbuf.pop_front();
      b.addr = w_addr_cur + w_beat * 16;
      b.due = cycle + LATENCY / 2 + $urandom_range(0, 60);
      if (b.last != (w_beat == w_len_cur)) begin
        $error("wlast mismatch at beat %0d of %0d", w_beat, w_len_cur);
        errors++;
      end
      wq.push_back(b);
      w_beat++;
      if (b.last) begin
        w_have = 0;
      end
    end
  end

  // responses, in order per channel
  logic [127:0] r_data;
  always @(posedge clk) begin
    ax_ls_r_valid <= 0;
    ax_ls_b_valid <= 0;
    if (rst_n) begin
      if (rq.size() > 0 && rq[0].due <= cycle && $urandom_range(0, 3) != 0) begin
        rd_t r;
        r = rq.pop_front();
        for (int i = 0; i < 16; i++) r_data[i*8+:8] = mem_rd(r.addr + i);
        ax_ls_r_valid <= 1;
        ax_ls_r_data  <= r_data;
      end
      if (wq.size() > 0 && wq[0].due <= cycle) begin
        beat_t b;
        b = wq.pop_front();
        for (int i = 0; i < 16; i++) if (b.strb[i]) mem[b.addr+i] = b.data[i*8+:8];
        if (b.last) ax_ls_b_valid <= 1;
      end
    end
  end

  assign ax_ls_r_resp = 2'b00;
  assign ax_ls_r_last = 1'b1;
  assign ax_ls_b_resp = 2'b00;

  always @(posedge clk) begin
    ax_ls_ar_ready <= ($urandom_range(0, 3) != 0);
    ax_ls_aw_ready <= ($urandom_range(0, 3) != 0);
    ax_ls_w_ready  <= ($urandom_range(0, 4) != 0);
  end

  // draw-state slots as setup keeps them
  logic [255:0] slot_mem[4];
  int slot_refs[4];
  assign su_slot_state = slot_mem[ls_slot_sel];

  always @(posedge clk) begin
    if (ls_slot_release) begin
      slot_refs[ls_slot_release_idx]--;
      if (slot_refs[ls_slot_release_idx] < 0) begin
        $error("slot %0d released more often than used", ls_slot_release_idx);
        errors++;
      end
    end
  end

  // expected lists
  typedef struct {
    int rec;
    logic [255:0] state;
  } item_t;
  item_t expect_list[NTILES][$];
  logic [511:0] records[$];

  // probes from a random stream
  always @(posedge clk) begin
    if (!rst_n) begin
      su_probe_valid <= 0;
    end else begin
      su_probe_valid <= ($urandom_range(0, 5) == 0);
      su_probe_tile  <= 16'($urandom_range(0, NTILES - 1));
    end
  end

  // inputs change just after the clock edge and ready is sampled at the
  // falling edge, so the handshake is seen exactly as the DUT sees it
  task automatic send(input logic [1:0] kind, input logic [15:0] tile, input logic [1:0] slot,
                      input logic [511:0] rec);
    bit ready;
    while ($urandom_range(0, 3) == 0) @(posedge clk);
    #0.1;
    bn_lst_valid  = 1;
    bn_lst_kind   = kind;
    bn_lst_tile   = tile;
    bn_lst_slot   = slot;
    bn_lst_record = rec;
    bn_lst_ntiles = 17'd1;
    do begin
      @(negedge clk);
      ready = ls_bn_ready;
      @(posedge clk);
    end while (!ready);
    #0.1;
    bn_lst_valid = 0;
  endtask

  task automatic load_slot(input int slot);
    while (slot_refs[slot] != 0) @(posedge clk);
    slot_mem[slot] = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    @(posedge clk);
    #0.1;
    su_slot_load     = 1;
    su_slot_load_idx = 2'(slot);
    @(posedge clk);
    #0.1;
    su_slot_load = 0;
  endtask

  // stimulus
  int cur_slot = 0;
  int base_tile = 0;
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ntri=%d", ntri));
    process::self().srandom(seed);
    bn_lst_valid = 0;
    su_slot_load = 0;
    ax_bin_start = 0;
    for (int s = 0; s < 4; s++) slot_refs[s] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (3) @(posedge clk);
    #0.1;
    ax_bin_start = 1;
    @(posedge clk);
    #0.1;
    ax_bin_start = 0;
    load_slot(0);

    for (int t = 0; t < ntri; t++) begin
      automatic logic [511:0] rec;
      automatic int tiles[$];
      automatic int w, h, tx0, ty0;
      if ($urandom_range(0, 19) == 0) begin
        automatic int next = (cur_slot + 1 + $urandom_range(0, 2)) % 4;
        load_slot(next);
        cur_slot = next;
      end
      // a mesh walks across the target, with an occasional jump
      if ($urandom_range(0, 9) == 0) base_tile = $urandom_range(0, NTILES - 1);
      else if ($urandom_range(0, 2) == 0) base_tile = (base_tile + 1) % NTILES;
      tx0 = base_tile % TILES_X;
      ty0 = base_tile / TILES_X;
      w   = $urandom_range(1, 3);
      h   = $urandom_range(1, 2);
      if ($urandom_range(0, 49) == 0) begin
        w = 6;
        h = 5;
      end
      for (int y = ty0; y < ty0 + h && y < TILES_Y; y++)
      for (int x = tx0; x < tx0 + w && x < TILES_X; x++)
      if ($urandom_range(0, 5) != 0) tiles.push_back(y * TILES_X + x);
      for (int i = 0; i < 16; i++) rec[i*32+:32] = $urandom;
      records.push_back(rec);
      slot_refs[cur_slot]++;
      send(2'd0, 16'd0, 2'(cur_slot), rec);
      foreach (tiles[i]) begin
        send(2'd1, 16'(tiles[i]), 2'(cur_slot), '0);
        expect_list[tiles[i]].push_back('{t, slot_mem[cur_slot]});
      end
      send(2'd2, 16'd0, 2'(cur_slot), '0);
    end
    send(2'd3, 16'd0, 2'd0, '0);

    fork
      begin
        @(posedge clk iff ls_bin_done);
      end
      begin
        repeat (200000) @(posedge clk);
        $error("timeout waiting for ls_bin_done");
        errors++;
      end
    join_any
    disable fork;
    repeat (200) @(posedge clk);
    check_lists();
    if (errors == 0)
      $display("PASS tb_list seed %0d, %0d triangles, %0d cycles", seed, ntri, cycle);
    else $display("FAIL tb_list seed %0d: %0d errors", seed, errors);
    $finish;
  end

  function automatic logic [31:0] rd32(int unsigned addr);
    return {mem_rd(addr + 3), mem_rd(addr + 2), mem_rd(addr + 1), mem_rd(addr)};
  endfunction

  // decode every list from memory and compare
  task automatic check_lists();
    int unsigned table_bytes = ((NTILES * 8 + 63) / 64) * 64;
    int unsigned pool = PB_BASE + table_bytes;
    int granules = (PB_SIZE - table_bytes) / 64;
    if (ls_rec_count != records.size()) begin
      $error("record count %0d, expected %0d", ls_rec_count, records.size());
      errors++;
    end
    foreach (records[r]) begin
      logic [511:0] got;
      for (int i = 0; i < 16; i++) got[i*32+:32] = rd32(pool + 64 * r + 4 * i);
      if (got !== records[r]) begin
        $error("record %0d differs", r);
        errors++;
      end
    end
    for (int t = 0; t < NTILES; t++) begin
      logic [31:0] w0;
      logic [31:0] w1;
      item_t got[$];
      logic [255:0] state;
      bit have_state;
      w0 = rd32(PB_BASE + 8 * t);
      w1 = rd32(PB_BASE + 8 * t + 4);
      have_state = 0;
      if (w0[31]) begin
        int g, tail, count, hops, used;
        g = w0[23:0];
        tail = w1[23:0];
        count = w1[27:24];
        hops = 0;
        forever begin
          used = (g == tail) ? count : 15;
          if (g < ls_top_granule || g >= granules) begin
            $error("tile %0d chunk %0d outside the top allocation", t, g);
            errors++;
            break;
          end
          for (int e = 0; e < used; e++) begin
            logic [31:0] ent;
            ent = rd32(pool + 64 * g + 4 * e);
            if (ent[31:30] == 2'd1) begin
              for (int i = 0; i < 8; i++) state[i*32+:32] = rd32(pool + 64 * ent[23:0] + 4 * i);
              have_state = 1;
            end else if (ent[31:30] == 2'd0) begin
              if (!have_state) begin
                $error("tile %0d run before any draw state", t);
                errors++;
              end
              for (int r = 0; r <= ent[29:24]; r++) got.push_back('{ent[23:0] + r, state});
            end else begin
              $error("tile %0d bad entry %h", t, ent);
              errors++;
            end
          end
          if (g == tail) break;
          begin
            logic [31:0] link;
            link = rd32(pool + 64 * g + 60);
            if (!link[31]) begin
              $error("tile %0d broken link in chunk %0d", t, g);
              errors++;
              break;
            end
            g = link[23:0];
          end
          if (++hops > 1000) begin
            $error("tile %0d chain loops", t);
            errors++;
            break;
          end
        end
      end
      if (got.size() != expect_list[t].size()) begin
        $error("tile %0d has %0d items, expected %0d", t, got.size(), expect_list[t].size());
        errors++;
      end else begin
        foreach (got[i]) begin
          if (got[i].rec != expect_list[t][i].rec || got[i].state !== expect_list[t][i].state) begin
            $error("tile %0d item %0d: record %0d, expected %0d", t, i, got[i].rec,
                   expect_list[t][i].rec);
            errors++;
            break;
          end
        end
      end
    end
  endtask

endmodule
