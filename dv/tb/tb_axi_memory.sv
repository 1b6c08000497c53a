// AXI4 memory with per-ID ordering, latency, error injection and a write log

// The model updates its own bookkeeping with blocking assignments, so that
// later steps in the same clock see earlier ones.
/* verilator lint_off BLKSEQ */

module tb_axi_memory
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output int unsigned error_responses,

    input  logic [  3:0] m_axi_awid,
    input  logic [ 31:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [127:0] m_axi_wdata,
    input  logic [ 15:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 31:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    output logic [  3:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,

    input  logic frame_end,
    input  int   frame_index,
    input  int   packets_accepted,
    output logic idle,
    output int   open_bursts,

    output logic        stray_beat,
    output int unsigned stray_reads,
    output int unsigned hold_stretches,
    output int unsigned hold_tile_reads
);

  localparam int NID = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [3:0]   id;
    logic [31:0]  addr;
    logic [7:0]   len;
    logic [7:0]   beat;
    logic         error;
    longint       due;
    int           serial;
    // writes: bytes landed per beat; reads: bytes left undefined per beat
    logic [255:0] bytes;
  } burst_t;

  int unsigned seed;
  int unsigned mean_latency;
  bit fixed_latency;
  bit backpressure;
  int unsigned error_id;
  logic [31:0] error_lo;
  logic [31:0] error_hi;
  bit error_enable;
  bit error_reads_only;
  string out_dir;
  tb_random rng;
  bit overwrite_enable;
  logic [31:0] overwrite_addr;
  logic [31:0] overwrite_data;
  bit overwrite_armed;
  int unsigned stray_delay;
  int unsigned stray_render;
  int unsigned write_hold_max;
  int unsigned read_hold_max;
  tb_random mode_rng;
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned ar_ready_percent;
  bit w_ahead;
  bit aw_after_w;
  int unsigned read_latency_max;
  int unsigned read_latency_id0;
  int unsigned write_latency_max;
  int unsigned b_idle_percent;
  tb_random channel_rng;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mem_lat=%d", mean_latency)) mean_latency = 20;
    if (!$value$plusargs("mem_fixed=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    error_enable = $value$plusargs("err_id=%d", error_id);
    if (!$value$plusargs("err_lo=%h", error_lo)) error_lo = 32'h0000_0000;
    if (!$value$plusargs("err_hi=%h", error_hi)) error_hi = 32'hFFFF_FFFF;
    if (!$value$plusargs("err_reads_only=%d", error_reads_only)) error_reads_only = 0;
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
    overwrite_enable = $value$plusargs("overwrite_addr=%h", overwrite_addr);
    if (!$value$plusargs("overwrite_data=%h", overwrite_data)) overwrite_data = '0;
    overwrite_armed = 1'b0;
    if (!$value$plusargs("stray_read=%d", stray_delay)) stray_delay = 0;
    if (!$value$plusargs("stray_render=%d", stray_render)) stray_render = 0;
    if (!$value$plusargs("hold_writes=%d", write_hold_max)) write_hold_max = 0;
    if (!$value$plusargs("hold_reads=%d", read_hold_max)) read_hold_max = 0;
    if (!$value$plusargs("aw_ready=%d", aw_ready_percent)) aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", w_ready_percent)) w_ready_percent = 100;
    if (!$value$plusargs("ar_ready=%d", ar_ready_percent)) ar_ready_percent = 100;
    if (!$value$plusargs("w_ahead=%d", w_ahead)) w_ahead = 0;
    if (!$value$plusargs("aw_after_w=%d", aw_after_w)) aw_after_w = 0;
    if (aw_after_w) w_ahead = 1;
    if (!$value$plusargs("read_lat=%d", read_latency_max)) read_latency_max = 0;
    if (!$value$plusargs("read_lat_id0=%d", read_latency_id0)) read_latency_id0 = 0;
    if (!$value$plusargs("write_lat=%d", write_latency_max)) write_latency_max = 0;
    if (!$value$plusargs("b_idle=%d", b_idle_percent)) b_idle_percent = 0;
    rng = new({32'hA11E_0000, seed});
    mode_rng = new({32'h57A1_0000, seed});
    channel_rng = new({32'h4EAD_0000, seed});
  end

  // Memory by 16-byte beat, and the cumulative strobe of every beat written since reset
  logic [127:0] memory[logic [27:0]];
  logic [15:0] written[logic [27:0]];

  // Outstanding traffic
  burst_t write_bursts[$];  // address accepted, data not complete, in AW order
  burst_t write_responses[NID][$];
  burst_t read_bursts[NID][$];
  burst_t open_writes[$];  // AW accepted, B not yet accepted
  longint cycle;
  int read_id;  // ID of the presented R beat, -1 when none
  int next_serial;

  // A byte written while a read of it is outstanding, or read while its write
  // awaits the response, is undefined to that read, because AXI orders
  // neither. The model returns random data for such bytes, so a design that
  // depends on them fails the check.
  task automatic poison_reads(input logic [27:0] beat_addr, input logic [15:0] strobe);
    for (int i = 0; i < NID; i++)
      foreach (read_bursts[i][k]) begin
        if (beat_addr >= read_bursts[i][k].addr[31:4] &&
          beat_addr <= read_bursts[i][k].addr[31:4] + 28'(read_bursts[i][k].len))
          read_bursts[i][k].bytes[16*int'(beat_addr-read_bursts[i][k].addr[31:4])+:16] |= strobe;
      end
  endtask

  function automatic logic [127:0] scramble(input logic [127:0] data, input logic [15:0] mask);
    logic [127:0] noise;
    noise = {rng.next(), rng.next(), rng.next(), rng.next()};
    for (int b = 0; b < 16; b++) if (mask[b]) data[8*b+:8] = data[8*b+:8] ^ (noise[8*b+:8] | 8'h01);
    return data;
  endfunction

  function automatic int outstanding_reads();
    int count;
    count = 0;
    for (int i = 0; i < NID; i++) count += read_bursts[i].size();
    return count;
  endfunction

  // With +mem_fixed=1 a read's first beat or a write response is due exactly
  // mem_lat clocks after the AR or the last W beat, if the channel is free.
  function automatic longint draw_due();
    int unsigned low;
    if (fixed_latency) return cycle + longint'(mean_latency) - 1;
    low = mean_latency / 2;
    if (low == 0) low = 1;
    return cycle + longint'(low) + longint'(rng.below(mean_latency + 1));
  endfunction

  // latency ranges of the channel modes, in place of the mean latency
  function automatic longint read_due(input logic [3:0] id);
    longint extra;
    if (read_latency_max == 0) return draw_due();
    extra = (id == 4'd0) ? longint'(read_latency_id0) : 0;
    return cycle + 1 + longint'(channel_rng.below(read_latency_max)) + extra;
  endfunction

  function automatic longint write_due();
    if (write_latency_max == 0) return draw_due();
    return cycle + 1 + longint'(channel_rng.below(write_latency_max));
  endfunction

  function automatic logic channel_ready(input int unsigned percent);
    if (percent >= 100) return 1'b1;
    return channel_rng.below(100) < percent;
  endfunction

  // With +err_reads_only=1 only reads get error responses, so the save of the
  // range lands and only its reload fails.
  function automatic bit burst_error(input bit read, input logic [3:0] id, input logic [31:0] addr,
                                     input logic [7:0] len);
    logic [31:0] last;
    last = addr + {20'd0, len, 4'hF};
    return error_enable && (read || !error_reads_only) && (32'(id) == error_id) &&
        (addr <= error_hi) && (last >= error_lo);
  endfunction

  function automatic bit overlaps(input logic [31:0] a_addr, input logic [7:0] a_len,
                                  input logic [31:0] b_addr, input logic [7:0] b_len);
    logic [32:0] a_end;
    logic [32:0] b_end;
    a_end = {1'b0, a_addr} + {21'd0, a_len, 4'h0} + 33'd16;
    b_end = {1'b0, b_addr} + {21'd0, b_len, 4'h0} + 33'd16;
    return ({1'b0, a_addr} < b_end) && ({1'b0, b_addr} < a_end);
  endfunction

  function automatic logic [127:0] read_beat(input logic [27:0] beat_addr);
    if (memory.exists(beat_addr)) return memory[beat_addr];
    return initial_beat(beat_addr, seed);
  endfunction

  // Reads see the overwrite word in place of what the block last wrote there,
  // while the dumps keep the block's own data for the list check.
  function automatic logic [127:0] read_seen(input logic [27:0] beat_addr);
    logic [127:0] beat;
    beat = read_beat(beat_addr);
    if (overwrite_armed && beat_addr == overwrite_addr[31:4])
      beat[32*overwrite_addr[3:2]+:32] = overwrite_data;
    return beat;
  endfunction

  task automatic write_beat(input logic [27:0] beat_addr, input logic [127:0] data,
                            input logic [15:0] strobe);
    logic [127:0] beat;
    beat = read_beat(beat_addr);
    for (int b = 0; b < 16; b++) if (strobe[b]) beat[8*b+:8] = data[8*b+:8];
    memory[beat_addr] = beat;
    if (overwrite_enable && beat_addr == overwrite_addr[31:4] && |strobe[4*overwrite_addr[3:2]+:4])
      overwrite_armed = 1'b1;
    if (written.exists(beat_addr)) written[beat_addr] = written[beat_addr] | strobe;
    else written[beat_addr] = strobe;
  endtask

  // Beats written since the last frame-done, as one "# frame N" section of
  // writes.hex. The driver has already counted the frame when frame_end is
  // seen. Frame 0 truncates the file, so a rerun after a reset starts afresh.
  task automatic dump_frame(input int frame);
    int fd;
    logic [127:0] data;
    fd = $fopen({out_dir, "/writes.hex"}, frame == 0 ? "w" : "a");
    if (fd == 0) begin
      $error("memory model: cannot write %s/writes.hex", out_dir);
      return;
    end
    $fdisplay(fd, "# frame %0d", frame);
    foreach (written[beat_addr]) begin
      data = memory[beat_addr];
      for (int b = 0; b < 16; b++) if (!written[beat_addr][b]) data[8*b+:8] = 8'h00;
      $fdisplay(fd, "%08x %032x %04x", {beat_addr, 4'h0}, data, written[beat_addr]);
    end
    $fclose(fd);
  endtask

  // Parameter-buffer image at every render start, for the per-pass list check.
  // A render starts with the walker's first read (ID 1), which the block issues
  // only after every binning write has its response. The image holds the beats
  // that the list unit (ID 0) wrote in this frame, and the number of packets
  // the block had taken by then.
  logic [15:0] list_written[logic [27:0]];
  int unsigned pass_count;
  bit rendering;

  task automatic dump_pass();
    int fd;
    logic [127:0] data;
    fd = $fopen($sformatf("%s/writes_f%0d_pass%0d.hex", out_dir, frame_index, pass_count), "w");
    if (fd == 0) begin
      $error("memory model: cannot write %s/writes_f%0d_pass%0d.hex", out_dir, frame_index,
             pass_count);
      return;
    end
    $fdisplay(fd, "# accepted %0d", packets_accepted);
    foreach (list_written[beat_addr]) begin
      data = memory[beat_addr];
      for (int b = 0; b < 16; b++) if (!list_written[beat_addr][b]) data[8*b+:8] = 8'h00;
      $fdisplay(fd, "%08x %032x %04x", {beat_addr, 4'h0}, data, list_written[beat_addr]);
    end
    $fclose(fd);
    list_written.delete();
    pass_count++;
  endtask

  // Tile-unit beats per render and 512-byte unit, for the save and reload
  // check: key {render, read, unit}. Render 255 means before any render.
  int unsigned tile_traffic[logic [31:0]];

  task automatic count_tile_beat(input bit read, input logic [27:0] beat_addr);
    logic [31:0] key;
    key = {8'(pass_count - 1), read, beat_addr[27:5]};
    if (tile_traffic.exists(key)) tile_traffic[key]++;
    else tile_traffic[key] = 1;
  endtask

  task automatic dump_tile_traffic(input int frame);
    int fd;
    fd = $fopen({out_dir, "/tiles.txt"}, frame == 0 ? "w" : "a");
    if (fd == 0) begin
      $error("memory model: cannot write %s/tiles.txt", out_dir);
      return;
    end
    $fdisplay(fd, "# frame %0d", frame);
    foreach (tile_traffic[key])
    $fdisplay(fd, "%0d %s %06x %0d", key[31:24], key[23] ? "R" : "W", key[22:0], tile_traffic[key]);
    $fclose(fd);
  endtask

  // Stray read beats (+stray_read=N). In frame 0, from N clocks into render
  // +stray_render (default 0), the model sends one beat on each of read IDs
  // 0 to 3 while that ID has nothing outstanding and another read or a write
  // is open, N clocks apart at least. ARREADY stays low while a stray is presented, so no read
  // of its ID can be accepted under it. stray_beat marks it for the checker.
  localparam int STRAY_IDS = 4;
  logic [STRAY_IDS-1:0] stray_sent;
  longint stray_next;

  function automatic int stray_pick();
    int start;
    if (stray_delay == 0 || frame_index != 0 || pass_count <= stray_render) return -1;
    if (stray_next < 0) stray_next = cycle + longint'(stray_delay);
    if (cycle < stray_next) return -1;
    start = int'(mode_rng.below(STRAY_IDS));
    for (int i = 0; i < STRAY_IDS; i++) begin
      int id;
      id = (start + i) % STRAY_IDS;
      if (!stray_sent[id] && read_bursts[id].size() == 0 &&
          (outstanding_reads() > 0 || open_writes.size() > 0))
        return id;
    end
    return -1;
  endfunction

  task automatic check_strays_sent();
    if (stray_delay != 0 && frame_index == 1 && stray_sent != '1)
      $error("memory model: frame 0 ended before a stray read beat on every ID (sent %b)",
             stray_sent);
  endtask

  // Long stalls of one direction against the other. With +hold_writes=L,
  // AWREADY and WREADY stay low for L/3 to L clocks, started at random while
  // a read is outstanding, and longer while a read beat waits to be taken, so
  // a block that refuses read data until its writes go hangs. With
  // +hold_reads=L no read beat starts for L/3 to L clocks, started at random
  // while the block presents a write, and longer while it still does. AWREADY
  // and WREADY are high one clock in eight meanwhile, so the writes wait too.
  bit writes_held;
  bit reads_held;
  bit hold_effective;
  longint hold_start;
  longint hold_longest;
  int unsigned beats_against_hold;
  longint hold_until;
  longint hold_next;
  localparam int REFUSED_LIMIT = 20_000;
  int refused_clocks;

  function automatic longint hold_length(input int unsigned longest);
    int unsigned length;
    length = longest / 3 + mode_rng.below(longest - longest / 3 + 1);
    return longint'(length);
  endfunction

  task automatic update_holds();
    bit write_waiting;
    write_waiting = m_axi_awvalid || m_axi_wvalid;

    // beats that still moved, and tile-unit reads taken while its own writes wait
    if (writes_held && m_axi_rvalid && m_axi_rready) beats_against_hold++;
    if (reads_held && m_axi_wvalid && m_axi_wready) beats_against_hold++;
    if (writes_held && m_axi_rvalid && m_axi_rready && m_axi_rid == 4'd3 &&
        (m_axi_awvalid && m_axi_awid == 4'd3 ||
         m_axi_wvalid && write_bursts.size() > 0 && write_bursts[0].id == 4'd3))
      hold_tile_reads++;

    // A beat refused this long under a write hold is the hang itself, so
    // stop here rather than at the watchdog.
    if (writes_held && m_axi_rvalid && !m_axi_rready) refused_clocks++;
    else refused_clocks = 0;
    if (refused_clocks == REFUSED_LIMIT)
      $fatal(1, "memory model: read beat on ID %0d refused for %0d clocks while writes are held",
             m_axi_rid, REFUSED_LIMIT);

    if (writes_held) begin
      if (write_waiting) hold_effective = 1'b1;
      if (cycle >= hold_until && !(m_axi_rvalid && !m_axi_rready)) begin
        writes_held = 1'b0;
        hold_next   = cycle + hold_length(write_hold_max);
        if (hold_effective) hold_stretches++;
        if (cycle - hold_start > hold_longest) hold_longest = cycle - hold_start;
      end
    end else if (write_hold_max != 0 && cycle >= hold_next && outstanding_reads() > 0 &&
                 mode_rng.chance(1, 16)) begin
      writes_held = 1'b1;
      hold_effective = 1'b0;
      hold_start = cycle;
      hold_until = cycle + hold_length(write_hold_max);
    end

    if (reads_held) begin
      if (outstanding_reads() > 0) hold_effective = 1'b1;
      if (cycle >= hold_until && !write_waiting) begin
        reads_held = 1'b0;
        hold_next  = cycle + hold_length(read_hold_max);
        if (hold_effective) hold_stretches++;
        if (cycle - hold_start > hold_longest) hold_longest = cycle - hold_start;
      end
    end else if (read_hold_max != 0 && cycle >= hold_next && write_waiting &&
                 mode_rng.chance(1, 16)) begin
      reads_held = 1'b1;
      hold_effective = 1'b0;
      hold_start = cycle;
      hold_until = cycle + hold_length(read_hold_max);
    end
  endtask

  function automatic logic write_ready();
    if (writes_held) return 1'b0;
    if (reads_held) return mode_rng.chance(1, 8);
    return backpressure ? rng.chance(3, 4) : 1'b1;
  endfunction

  task automatic report_holds();
    string moved;
    moved = write_hold_max != 0 ? "read" : "write";
    if (write_hold_max != 0 || read_hold_max != 0)
      $display("memory model: frame %0d: longest hold %0d, %0d %s beats moved; %0d holds, %0d held tile reads",
               frame_index - 1, hold_longest, beats_against_hold, moved, hold_stretches,
               hold_tile_reads);
    hold_longest = 0;
    beats_against_hold = 0;
  endtask

  // Write data ahead of its address (+w_ahead=1). AXI lets a slave take W
  // beats before the burst's AW, so the model keeps them in order and lands
  // them once the address is known. With +aw_after_w=1 awready is also held
  // low until the first W beat of the next burst has been taken.
  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
  } beat_t;

  beat_t early_beats[$];
  bit w_burst_open;
  longint w_bursts_begun;
  longint aw_bursts_taken;
  int unsigned w_ahead_bursts;

  task automatic check_w_ahead();
    if (!w_ahead) return;
    $display("memory model: frame %0d: %0d bursts with write data ahead of the address",
             frame_index - 1, w_ahead_bursts);
    if (w_ahead_bursts == 0)
      $error("memory model: frame %0d took no write data ahead of its address", frame_index - 1);
    w_ahead_bursts = 0;
  endtask

  // Write data lands at once; reads that overlap it see those bytes scrambled
  task automatic land_beat(input logic [127:0] data, input logic [15:0] strobe, input logic last);
    burst_t burst;
    burst = write_bursts[0];
    if (!burst.error) begin
      write_beat(burst.addr[31:4] + 28'(burst.beat), data, strobe);
      if (burst.id == 4'd0) begin
        if (list_written.exists(burst.addr[31:4] + 28'(burst.beat)))
          list_written[burst.addr[31:4]+28'(burst.beat)] |= strobe;
        else list_written[burst.addr[31:4]+28'(burst.beat)] = strobe;
      end
      if (burst.id == 4'd3) count_tile_beat(1'b0, burst.addr[31:4] + 28'(burst.beat));
      poison_reads(burst.addr[31:4] + 28'(burst.beat), strobe);
      foreach (open_writes[k])
      if (open_writes[k].serial == burst.serial)
        open_writes[k].bytes[16*int'(burst.beat)+:16] = strobe;
    end
    if (last != (burst.beat == burst.len))
      $error(
          "memory model: wlast %0d on beat %0d of %0d", last, burst.beat, burst.len + 1
      );
    if (burst.beat == burst.len) begin
      void'(write_bursts.pop_front());
      burst.due = write_due();
      write_responses[burst.id].push_back(burst);
    end else begin
      burst.beat++;
      write_bursts[0] = burst;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    burst_t burst;
    beat_t beat;
    logic aw_open;
    logic w_open;
    logic ar_open;
    int pick;
    int start;
    int stray_id;
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= '0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_rlast <= 1'b0;
      write_bursts.delete();
      open_writes.delete();
      early_beats.delete();
      w_burst_open = 1'b0;
      w_bursts_begun = 0;
      aw_bursts_taken = 0;
      w_ahead_bursts = 0;
      for (int i = 0; i < NID; i++) begin
        write_responses[i].delete();
        read_bursts[i].delete();
      end
      written.delete();
      list_written.delete();
      tile_traffic.delete();
      pass_count = 0;
      rendering  = 1'b0;
      idle <= 1'b1;
      open_bursts <= 0;
      read_id = -1;
      next_serial = 0;
      error_responses = 0;
      cycle = 0;
      if (rng != null) rng.reseed({32'hA11E_0000, seed});
      if (mode_rng != null) mode_rng.reseed({32'h57A1_0000, seed});
      if (channel_rng != null) channel_rng.reseed({32'h4EAD_0000, seed});
      stray_beat <= 1'b0;
      stray_reads = 0;
      stray_sent = '0;
      stray_next = -1;
      hold_stretches = 0;
      hold_tile_reads = 0;
      writes_held = 1'b0;
      reads_held = 1'b0;
      hold_effective = 1'b0;
      hold_start = 0;
      hold_longest = 0;
      beats_against_hold = 0;
      hold_until = 0;
      hold_next = 0;
      refused_clocks = 0;
    end else begin
      cycle++;
      update_holds();

      // frame boundary
      if (frame_end) begin
        check_strays_sent();
        check_w_ahead();
        report_holds();
        dump_frame(frame_index - 1);
        dump_tile_traffic(frame_index - 1);
        written.delete();
        list_written.delete();
        tile_traffic.delete();
        pass_count = 0;
        rendering  = 1'b0;
      end

      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        burst = '{
            id: m_axi_awid,
            addr: m_axi_awaddr,
            len: m_axi_awlen,
            beat: 8'd0,
            error: burst_error(1'b0, m_axi_awid, m_axi_awaddr, m_axi_awlen),
            due: 0,
            serial: next_serial,
            bytes: '0
        };
        next_serial++;
        aw_bursts_taken++;
        if (m_axi_awid == 4'd0) rendering = 1'b0;
        write_bursts.push_back(burst);
        open_writes.push_back(burst);
      end

      // Beats taken ahead of their address land once it is known
      while (early_beats.size() > 0 && write_bursts.size() > 0) begin
        beat = early_beats.pop_front();
        land_beat(beat.data, beat.strobe, beat.last);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_burst_open == 1'b0) w_bursts_begun++;
        if (early_beats.size() == 0 && write_bursts.size() > 0) begin
          land_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
        end else if (w_ahead) begin
          if (w_burst_open == 1'b0) w_ahead_bursts++;
          early_beats.push_back('{data: m_axi_wdata, strobe: m_axi_wstrb, last: m_axi_wlast});
        end else begin
          $error("memory model: write data without an accepted address");
        end
        w_burst_open = !m_axi_wlast;
      end

      // write response
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != RESP_OKAY) error_responses++;
        burst = write_responses[m_axi_bid].pop_front();
        foreach (open_writes[k]) begin
          if (open_writes[k].id == burst.id) begin
            open_writes.delete(k);
            break;
          end
        end
        m_axi_bvalid <= 1'b0;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        pick  = -1;
        start = int'(rng.below(NID));
        for (int i = 0; i < NID; i++) begin
          if (pick < 0 && write_responses[(start+i)%NID].size() > 0 &&
              write_responses[(start+i)%NID][0].due <= cycle)
            pick = (start + i) % NID;
        end
        if (backpressure && rng.chance(1, 4)) pick = -1;
        if (b_idle_percent != 0 && channel_rng.below(100) < b_idle_percent) pick = -1;
        if (pick >= 0) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= 4'(pick);
          m_axi_bresp <= write_responses[pick][0].error ? RESP_SLVERR : RESP_OKAY;
          // a presented response is only removed when accepted
          write_responses[pick][0].due = 64'h7FFF_FFFF_FFFF_FFFF;
        end
      end

      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arid == 4'd1 && !rendering) begin
          rendering = 1'b1;
          dump_pass();
        end
        burst = '{
            id: m_axi_arid,
            addr: m_axi_araddr,
            len: m_axi_arlen,
            beat: 8'd0,
            error: burst_error(1'b1, m_axi_arid, m_axi_araddr, m_axi_arlen),
            due: read_due(m_axi_arid),
            serial: 0,
            bytes: '0
        };
        foreach (open_writes[k])
        for (int b = 0; b <= int'(open_writes[k].len); b++) begin
          if (open_writes[k].addr[31:4] + 28'(b) >= m_axi_araddr[31:4] &&
              open_writes[k].addr[31:4] + 28'(b) <= m_axi_araddr[31:4] + 28'(m_axi_arlen))
            burst.bytes[16*int'(open_writes[k].addr[31:4]+28'(b)-m_axi_araddr[31:4])+:16] |=
                open_writes[k].bytes[16*b+:16];
        end
        if (m_axi_arid == 4'd3 && !burst.error)
          for (int b = 0; b <= int'(m_axi_arlen); b++)
            count_tile_beat(1'b1, m_axi_araddr[31:4] + 28'(b));
        read_bursts[m_axi_arid].push_back(burst);
      end

      // Read data, interleaved across IDs beat by beat, in order within an ID
      if (m_axi_rvalid && m_axi_rready && stray_beat) begin
        stray_reads++;
        stray_beat   <= 1'b0;
        m_axi_rvalid <= 1'b0;
      end else if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp != RESP_OKAY) error_responses++;
        burst = read_bursts[read_id][0];
        if (burst.beat == burst.len) begin
          void'(read_bursts[read_id].pop_front());
        end else begin
          burst.beat++;
          read_bursts[read_id][0] = burst;
        end
        m_axi_rvalid <= 1'b0;
        if (rng.chance(1, 4)) read_id = -1;
      end
      stray_id = -1;
      if (!m_axi_rvalid || m_axi_rready) stray_id = stray_pick();
      if (stray_id >= 0) begin
        $display("memory model: stray read beat on ID %0d at clock %0d", stray_id, cycle);
        stray_sent[stray_id] = 1'b1;
        stray_next = cycle + longint'(stray_delay);
        read_id = -1;
        stray_beat <= 1'b1;
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= 4'(stray_id);
        m_axi_rlast <= 1'b1;
        m_axi_rresp <= RESP_OKAY;
        m_axi_rdata <= {mode_rng.next(), mode_rng.next(), mode_rng.next(), mode_rng.next()};
      end else if (!m_axi_rvalid || m_axi_rready) begin
        pick = -1;
        if (read_id >= 0 && read_bursts[read_id].size() > 0 && read_bursts[read_id][0].due <= cycle)
          pick = read_id;
        start = int'(rng.below(NID));
        for (int i = 0; i < NID; i++) begin
          if (pick < 0 && read_bursts[(start+i)%NID].size() > 0 &&
              read_bursts[(start+i)%NID][0].due <= cycle)
            pick = (start + i) % NID;
        end
        if (backpressure && rng.chance(1, 4)) pick = -1;
        if (reads_held) pick = -1;
        read_id = pick;
        if (pick >= 0) begin
          burst = read_bursts[pick][0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= 4'(pick);
          m_axi_rlast <= (burst.beat == burst.len);
          m_axi_rresp <= burst.error ? RESP_SLVERR : RESP_OKAY;
          m_axi_rdata <= burst.error ? {rng.next(), rng.next(), rng.next(), rng.next()} : scramble(
              read_seen(burst.addr[31:4] + 28'(burst.beat)), burst.bytes[16*int'(burst.beat)+:16]
          );
        end
      end

      // ready signals for the next clock
      aw_open = write_ready();
      ar_open = (stray_id < 0 && !(stray_beat && !(m_axi_rvalid && m_axi_rready))) &&
          (backpressure ? rng.chance(3, 4) : 1'b1);
      w_open = (w_ahead || write_bursts.size() > 0) && write_ready();
      if (!channel_ready(aw_ready_percent)) aw_open = 1'b0;
      if (!channel_ready(w_ready_percent)) w_open = 1'b0;
      if (!channel_ready(ar_ready_percent)) ar_open = 1'b0;
      if (aw_after_w && w_bursts_begun <= aw_bursts_taken) aw_open = 1'b0;
      m_axi_awready <= aw_open;
      m_axi_arready <= ar_open;
      m_axi_wready <= w_open;
      idle <= (write_bursts.size() == 0) && (open_writes.size() == 0) && (outstanding_reads() == 0)
          && (early_beats.size() == 0);
      open_bursts <= open_writes.size() + outstanding_reads();
    end
  end

endmodule
