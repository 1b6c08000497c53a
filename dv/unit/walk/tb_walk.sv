// Walker and AXI master testbench: random lists in a behavioral memory

`timescale 1ns / 1ps

module tb_walk #(
    parameter int REC_SLOTS  = 16,
    parameter int REC_SLOT_W = 4
);

  localparam int TILES_X = 7;
  localparam int TILES_Y = 5;
  localparam int NTILE = TILES_X * TILES_Y;
  localparam int NSTATE = 5;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // configuration

  int unsigned        seed;
  int                 error_mode;
  int                 stall_pct;
  int                 latency;
  int                 prim_cost;
  int                 rate_scene;
  int                 max_gap;
  int                 reset_at;
  int                 base_pointer = 0;
  int                 base_chain = 0;
  int                 base_entry = 0;
  int unsigned        nrec;
  bit          [31:0] pb_base;
  bit          [31:0] pb_size;
  int unsigned        table_bytes;
  bit          [31:0] pool_base;
  int unsigned        pool_gran;
  int unsigned        top_gran;
  int unsigned        rec_count;

  logic        [31:0] cfg_pb_base;
  logic        [31:0] cfg_pb_size;
  logic        [ 7:0] cfg_tiles_x_m1 = TILES_X - 1;
  logic        [ 7:0] cfg_tiles_y_m1 = TILES_Y - 1;
  logic               ax_render_start = 0;
  logic        [ 1:0] ax_render_mode = 0;
  logic        [23:0] ls_rec_count;
  logic        [23:0] ls_top_granule;

  // ---------------------------------------------------------------------------
  // DUT and master

  logic wk_lst_ar_valid, ax_wkl_ar_ready, ax_wkl_r_valid, wk_lst_r_ready, ax_wkl_r_last;
  logic [ 31:0] wk_lst_ar_addr;
  logic [  7:0] wk_lst_ar_len;
  logic [127:0] ax_wkl_r_data;
  logic [  1:0] ax_wkl_r_resp;
  logic wk_rec_ar_valid, ax_wkr_ar_ready, ax_wkr_r_valid, wk_rec_r_ready, ax_wkr_r_last;
  logic [ 31:0] wk_rec_ar_addr;
  logic [  7:0] wk_rec_ar_len;
  logic [127:0] ax_wkr_r_data;
  logic [  1:0] ax_wkr_r_resp;
  logic         wk_rs_valid;
  logic         rs_wk_ready = 0;
  logic [  1:0] wk_rs_kind;
  logic [511:0] wk_rs_data;
  logic wk_err_pointer, wk_err_chain, wk_err_entry;

  logic [3:0] m_axi_awid, m_axi_arid, m_axi_awcache, m_axi_arcache;
  logic [31:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_arready = 0;
  logic [  3:0] m_axi_rid = 0;
  logic [127:0] m_axi_rdata = 0;
  logic [  1:0] m_axi_rresp = 0;
  logic         m_axi_rlast = 0;
  logic         m_axi_rvalid = 0;
  logic [  3:0] m_axi_bid = 0;
  logic [  1:0] m_axi_bresp = 0;
  logic         m_axi_bvalid = 0;
  logic ax_err_read, ax_err_write;

  /* verilator lint_off PINCONNECTEMPTY */
  tn_walk #(
      .REC_SLOTS (REC_SLOTS),
      .REC_SLOT_W(REC_SLOT_W)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_pb_base    (cfg_pb_base),
      .cfg_pb_size    (cfg_pb_size),
      .cfg_tiles_x_m1 (cfg_tiles_x_m1),
      .cfg_tiles_y_m1 (cfg_tiles_y_m1),
      .ax_render_start(ax_render_start),
      .ax_render_mode (ax_render_mode),
      .ls_rec_count   (ls_rec_count),
      .ls_top_granule (ls_top_granule),
      .wk_lst_ar_valid(wk_lst_ar_valid),
      .ax_wkl_ar_ready(ax_wkl_ar_ready),
      .wk_lst_ar_addr (wk_lst_ar_addr),
      .wk_lst_ar_len  (wk_lst_ar_len),
      .ax_wkl_r_valid (ax_wkl_r_valid),
      .wk_lst_r_ready (wk_lst_r_ready),
      .ax_wkl_r_data  (ax_wkl_r_data),
      .ax_wkl_r_resp  (ax_wkl_r_resp),
      .ax_wkl_r_last  (ax_wkl_r_last),
      .wk_rec_ar_valid(wk_rec_ar_valid),
      .ax_wkr_ar_ready(ax_wkr_ar_ready),
      .wk_rec_ar_addr (wk_rec_ar_addr),
      .wk_rec_ar_len  (wk_rec_ar_len),
      .ax_wkr_r_valid (ax_wkr_r_valid),
      .wk_rec_r_ready (wk_rec_r_ready),
      .ax_wkr_r_data  (ax_wkr_r_data),
      .ax_wkr_r_resp  (ax_wkr_r_resp),
      .ax_wkr_r_last  (ax_wkr_r_last),
      .wk_rs_valid    (wk_rs_valid),
      .rs_wk_ready    (rs_wk_ready),
      .wk_rs_kind     (wk_rs_kind),
      .wk_rs_data     (wk_rs_data),
      .wk_err_pointer (wk_err_pointer),
      .wk_err_chain   (wk_err_chain),
      .wk_err_entry   (wk_err_entry)
  );

  tn_axi_master u_master (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_ar_valid    (1'b0),
      .ax_ls_ar_ready (),
      .ls_ar_addr     (32'd0),
      .ls_ar_len      (8'd0),
      .ax_ls_r_valid  (),
      .ls_r_ready     (1'b1),
      .ax_ls_r_data   (),
      .ax_ls_r_resp   (),
      .ax_ls_r_last   (),
      .ls_aw_valid    (1'b0),
      .ax_ls_aw_ready (),
      .ls_aw_addr     (32'd0),
      .ls_aw_len      (8'd0),
      .ls_w_valid     (1'b0),
      .ax_ls_w_ready  (),
      .ls_w_data      (128'd0),
      .ls_w_strb      (16'd0),
      .ls_w_last      (1'b0),
      .ax_ls_b_valid  (),
      .ls_b_ready     (1'b1),
      .ax_ls_b_resp   (),
      .wk_lst_ar_valid(wk_lst_ar_valid),
      .ax_wkl_ar_ready(ax_wkl_ar_ready),
      .wk_lst_ar_addr (wk_lst_ar_addr),
      .wk_lst_ar_len  (wk_lst_ar_len),
      .ax_wkl_r_valid (ax_wkl_r_valid),
      .wk_lst_r_ready (wk_lst_r_ready),
      .ax_wkl_r_data  (ax_wkl_r_data),
      .ax_wkl_r_resp  (ax_wkl_r_resp),
      .ax_wkl_r_last  (ax_wkl_r_last),
      .wk_rec_ar_valid(wk_rec_ar_valid),
      .ax_wkr_ar_ready(ax_wkr_ar_ready),
      .wk_rec_ar_addr (wk_rec_ar_addr),
      .wk_rec_ar_len  (wk_rec_ar_len),
      .ax_wkr_r_valid (ax_wkr_r_valid),
      .wk_rec_r_ready (wk_rec_r_ready),
      .ax_wkr_r_data  (ax_wkr_r_data),
      .ax_wkr_r_resp  (ax_wkr_r_resp),
      .ax_wkr_r_last  (ax_wkr_r_last),
      .tl_ar_valid    (1'b0),
      .ax_tl_ar_ready (),
      .tl_ar_addr     (32'd0),
      .tl_ar_len      (8'd0),
      .ax_tl_r_valid  (),
      .tl_r_ready     (1'b1),
      .ax_tl_r_data   (),
      .ax_tl_r_resp   (),
      .ax_tl_r_last   (),
      .tl_aw_valid    (1'b0),
      .ax_tl_aw_ready (),
      .tl_aw_addr     (32'd0),
      .tl_aw_len      (8'd0),
      .tl_w_valid     (1'b0),
      .ax_tl_w_ready  (),
      .tl_w_data      (128'd0),
      .tl_w_strb      (16'd0),
      .tl_w_last      (1'b0),
      .ax_tl_b_valid  (),
      .tl_b_ready     (1'b1),
      .ax_tl_b_resp   (),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (1'b1),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (1'b1),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .ax_err_read    (ax_err_read),
      .ax_err_write   (ax_err_write)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // memory image

  bit [7:0] mem     [bit [31:0]];
  bit       err_beat[bit [31:0]];

  function automatic bit [7:0] mem_byte(bit [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr * 32'h9E37_79B1 >> 11);
  endfunction

  function automatic bit [127:0] mem_beat(bit [31:0] addr);
    bit [127:0] beat;
    for (int b = 0; b < 16; b++) beat[8*b+:8] = mem_byte({addr[31:4], 4'd0} + b);
    return beat;
  endfunction

  function automatic bit [31:0] mem_word(bit [31:0] addr);
    bit [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = mem_byte(addr + b);
    return word;
  endfunction

  task automatic put_bytes(bit [31:0] addr, bit [511:0] value, int nbytes);
    for (int b = 0; b < nbytes; b++) mem[addr+b] = value[8*b+:8];
  endtask

  function automatic bit is_err(bit [31:0] addr, int nbeats);
    for (int b = 0; b < nbeats; b++) if (err_beat.exists({addr[31:4], 4'd0} + 16 * b)) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] gran_addr(int unsigned granule);
    return pool_base + 64 * granule;
  endfunction

  // ---------------------------------------------------------------------------
  // scene

  int unsigned next_chunk;
  int unsigned state_gran [NSTATE];

  function automatic bit [511:0] random_wide();
    bit [511:0] value;
    for (int w = 0; w < 16; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  task automatic build_list(int tile, ref bit [31:0] entries[$]);
    int                 nchunk;
    int unsigned        chunks [$];
    int                 used;
    bit          [63:0] tentry;

    if (entries.size() == 0) begin
      tentry = 64'd0;
      tentry[31] = ($urandom_range(0, 3) == 0) ? 1'b0 : 1'b0;
      put_bytes(pb_base + 8 * tile, {448'd0, tentry}, 8);
      return;
    end
    nchunk = (entries.size() + 14) / 15;
    for (int c = 0; c < nchunk; c++) begin
      chunks.push_back(next_chunk);
      next_chunk--;
    end
    for (int c = 0; c < nchunk; c++) begin
      for (int i = 0; i < 15; i++) begin
        int k = 15 * c + i;
        if (k < entries.size()) put_bytes(gran_addr(chunks[c]) + 4 * i, {480'd0, entries[k]}, 4);
      end
      if (c + 1 < nchunk)
        put_bytes(gran_addr(chunks[c]) + 60, {480'd0, 1'b1, 7'd0, 24'(chunks[c+1])}, 4);
    end
    used   = entries.size() - 15 * (nchunk - 1);
    tentry = {4'd0, 4'(used), 24'(chunks[nchunk-1]), 1'b1, 7'd0, 24'(chunks[0])};
    put_bytes(pb_base + 8 * tile, {448'd0, tentry}, 8);
  endtask

  task automatic build_scene();
    bit [31:0] entries[$];
    int        n;

    table_bytes = ((NTILE * 8 + 63) / 64) * 64;
    pool_base   = pb_base + table_bytes;
    pool_gran   = (pb_size - table_bytes) / 64;
    rec_count   = nrec;
    for (int k = 0; k < nrec; k++) put_bytes(gran_addr(k), random_wide(), 64);
    for (int s = 0; s < NSTATE; s++) begin
      state_gran[s] = pool_gran - 1 - s;
      put_bytes(gran_addr(state_gran[s]), {256'd0, random_wide() >> 256}, 32);
    end
    next_chunk = pool_gran - 1 - NSTATE;

    for (int t = 0; t < NTILE; t++) begin
      entries.delete();
      if (rate_scene != 0) n = $urandom_range(30, 45);
      else n = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 40);
      for (int i = 0; i < n; i++) begin
        bit [31:0] entry;
        int        max_len;
        max_len = (rate_scene != 0) ? 4 : 20;
        if (i == 0 || $urandom_range(0, (rate_scene != 0) ? 9 : 5) == 0) begin
          entry = {2'd1, 6'd0, 24'(state_gran[$urandom_range(0, NSTATE-1)])};
        end else begin
          int first = $urandom_range(0, nrec - 1);
          int len = $urandom_range(1, (nrec - first < max_len) ? nrec - first : max_len);
          entry = {2'd0, 6'(len - 1), 24'(first)};
        end
        if (error_mode != 0) begin
          case ($urandom_range(
              0, 60
          ))
            0: entry = {2'd1, 6'd0, 24'(pool_gran + 3)};
            1: entry = {2'd0, 6'd30, 24'(nrec - 5)};
            2: entry = {2'd0, 6'd2, 24'(nrec + 7)};
            3: entry = {2'd2, entry[29:0]};
            default: ;
          endcase
        end
        entries.push_back(entry);
      end
      build_list(t, entries);
    end
    top_gran = next_chunk + 1;

    // a self-linked chunk chain on the last tile
    if (error_mode != 0) begin
      int unsigned g = next_chunk;
      put_bytes(gran_addr(g), {480'd0, 2'd0, 6'd0, 24'd1}, 4);
      for (int i = 1; i < 15; i++) put_bytes(gran_addr(g) + 4 * i, {480'd0, 2'd0, 6'd0, 24'(i)}, 4);
      put_bytes(gran_addr(g) + 60, {480'd0, 1'b1, 7'd0, 24'(g)}, 4);
      put_bytes(pb_base + 8 * (NTILE - 1), {448'd0, 4'd0, 4'd3, 24'(g - 1), 1'b1, 7'd0, 24'(g)}, 8);
      next_chunk--;
      top_gran = next_chunk + 1;
      // AXI errors on a few records and one table beat
      err_beat[gran_addr(3)+32] = 1;
      err_beat[gran_addr(50)] = 1;
      err_beat[pb_base+16] = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // reference walk, written from the list format

  typedef struct {
    bit [1:0]   kind;
    bit [511:0] data;
  } item_t;

  item_t expected[$];
  int    exp_pointer;
  int    exp_chain;
  int    exp_entry;

  function automatic bit in_pool(int unsigned g);
    return g >= top_gran && g < pool_gran;
  endfunction

  task automatic reference_walk();
    for (int t = 0; t < NTILE; t++) begin
      bit          [63:0] te;
      bit                 valid;
      bit          [19:0] desc;
      int unsigned        g;
      int unsigned        chain;
      bit                 stop;

      for (int b = 0; b < 8; b++) te[8*b+:8] = mem_byte(pb_base + 8 * t + b);
      valid = te[31] && !is_err(pb_base + 8 * t, 1);
      desc = {
        !valid,
        ax_render_mode[0],
        ax_render_mode[1],
        t == NTILE - 1,
        8'(t / TILES_X),
        8'(t % TILES_X)
      };
      expected.push_back('{2'd0, {492'd0, desc}});
      stop = !valid;
      g = te[23:0];
      chain = 1;
      if (!stop && !in_pool(g)) begin
        exp_pointer++;
        stop = 1;
      end
      while (!stop) begin
        bit        tail = (g == te[55:32]);
        int        n = tail ? te[59:56] : 15;
        bit [31:0] link;
        if (is_err(gran_addr(g), 4)) break;
        for (int i = 0; i < n && !stop; i++) begin
          bit [31:0] w = mem_word(gran_addr(g) + 4 * i);
          case (w[31:30])
            2'd0: begin
              int unsigned first = w[23:0];
              int unsigned len = w[29:24] + 1;
              if (first >= rec_count) begin
                exp_pointer++;
              end else begin
                if (first + len > rec_count) begin
                  len = rec_count - first;
                  exp_pointer++;
                end
                for (int k = first; k < first + len; k++) begin
                  bit [511:0] rec;
                  if (is_err(gran_addr(k), 4)) continue;
                  for (int b = 0; b < 64; b++) rec[8*b+:8] = mem_byte(gran_addr(k) + b);
                  expected.push_back('{2'd2, rec});
                end
              end
            end
            2'd1: begin
              if (!in_pool(w[23:0])) begin
                exp_pointer++;
                stop = 1;
              end else if (!is_err(gran_addr(w[23:0]), 2)) begin
                bit [511:0] st = 0;
                for (int b = 0; b < 32; b++) st[8*b+:8] = mem_byte(gran_addr(w[23:0]) + b);
                expected.push_back('{2'd1, st});
              end
            end
            default: begin
              exp_entry++;
              stop = 1;
            end
          endcase
        end
        if (stop || tail) break;
        link = mem_word(gran_addr(g) + 60);
        if (!link[31] || !in_pool(link[23:0])) begin
          exp_pointer++;
          break;
        end
        if (chain >= pool_gran - top_gran) begin
          exp_chain++;
          break;
        end
        g = link[23:0];
        chain++;
      end
      desc[19] = !valid;
      expected.push_back('{2'd3, {492'd0, desc}});
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI memory: random latency, interleaving across IDs, in order per ID

  typedef struct {
    bit [31:0] addr;
    int        beats;
    int        sent;
    longint    due;
  } burst_t;

  burst_t rd_q[4][$];
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      m_axi_arready <= 0;
      m_axi_rvalid  <= 0;
      for (int id = 0; id < 4; id++) rd_q[id].delete();
    end else begin
      m_axi_arready <= ($urandom_range(0, 99) >= stall_pct);
      if (m_axi_arvalid && m_axi_arready) begin
        rd_q[m_axi_arid[1:0]].push_back('{m_axi_araddr, m_axi_arlen + 1, 0,
                                        cycle + ((latency > 0) ? latency : $urandom_range(4, 60))});
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        int pick;
        int start;
        pick  = -1;
        start = $urandom_range(0, 3);
        m_axi_rvalid <= 0;
        if ($urandom_range(0, 99) >= stall_pct) begin
          for (int j = 0; j < 4; j++) begin
            int id;
            id = (start + j) % 4;
            if (pick < 0 && rd_q[id].size() > 0 && rd_q[id][0].due <= cycle) pick = id;
          end
        end
        if (pick >= 0) begin
          bit [31:0] a;
          a = rd_q[pick][0].addr + 16 * rd_q[pick][0].sent;
          m_axi_rvalid <= 1;
          m_axi_rid    <= 4'(pick);
          m_axi_rdata  <= mem_beat(a);
          m_axi_rresp  <= err_beat.exists({a[31:4], 4'd0}) ? 2'b10 : 2'b00;
          m_axi_rlast  <= (rd_q[pick][0].sent + 1 == rd_q[pick][0].beats);
          rd_q[pick][0].sent++;
          if (rd_q[pick][0].sent == rd_q[pick][0].beats) void'(rd_q[pick].pop_front());
        end
      end
    end
  end

  // burst rules seen at the master's output
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      if (m_axi_araddr[3:0] != 0 || m_axi_arlen > 15 ||
          ({20'd0, m_axi_araddr[11:0]} + 16 * (m_axi_arlen + 1) > 4096)) begin
        $error("bad burst addr %h len %0d", m_axi_araddr, m_axi_arlen);
        failures++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // rasterizer sink and checker

  int     failures = 0;
  int     received = 0;
  int     got_pointer = 0;
  int     got_chain = 0;
  int     got_entry = 0;
  int     got_read_err = 0;

  // rasterizer model: busy for prim_cost clocks after every PRIM
  int     busy = 0;
  int     prims = 0;
  longint first_prim = -1;
  longint last_prim = 0;
  bit     gap_open = 0;
  longint gap_start = 0;
  int     gaps = 0;
  longint gap_sum = 0;
  longint gap_max = 0;

  always @(posedge clk) begin
    int busy_next;
    bit take_prim;
    take_prim = rst_n && wk_rs_valid && rs_wk_ready && wk_rs_kind == 2'd2;
    busy_next = take_prim ? prim_cost - 1 : (busy > 0 ? busy - 1 : 0);
    busy <= busy_next;
    rs_wk_ready <= rst_n && (busy_next <= 0) && ($urandom_range(0, 99) >= stall_pct);
    if (take_prim) begin
      prims <= prims + 1;
      if (first_prim < 0) first_prim <= cycle;
      last_prim <= cycle;
      if (gap_open) begin
        gap_open <= 0;
        gaps     <= gaps + 1;
        gap_sum  <= gap_sum + (cycle - gap_start);
        if (cycle - gap_start > gap_max) gap_max <= cycle - gap_start;
      end
    end
    if (rst_n && wk_rs_valid && rs_wk_ready && wk_rs_kind == 2'd3) begin
      gap_open  <= 1;
      gap_start <= cycle;
    end
    got_pointer  <= got_pointer + wk_err_pointer;
    got_chain    <= got_chain + wk_err_chain;
    got_entry    <= got_entry + wk_err_entry;
    got_read_err <= got_read_err + ax_err_read;
    if (rst_n && wk_rs_valid && rs_wk_ready) begin
      item_t want;
      bit [511:0] mask;
      received <= received + 1;
      if (expected.size() == 0) begin
        $error("unexpected item kind %0d", wk_rs_kind);
        failures <= failures + 1;
      end else begin
        want = expected.pop_front();
        mask = (want.kind == 2'd1) ? {256'd0, {256{1'b1}}} : {512{1'b1}};
        if (wk_rs_kind != want.kind || (wk_rs_data & mask) != want.data) begin
          $error("item %0d: got kind %0d data %h, want kind %0d data %h", received, wk_rs_kind,
                 wk_rs_data[63:0], want.kind, want.data[63:0]);
          failures <= failures + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // run

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("errors=%d", error_mode)) error_mode = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("latency=%d", latency)) latency = 0;
    if (!$value$plusargs("cost=%d", prim_cost)) prim_cost = 0;
    if (!$value$plusargs("rate=%d", rate_scene)) rate_scene = 0;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    nrec = (rate_scene != 0) ? 800 : 120;
    void'($urandom(seed));
    pb_base = 32'h0001_0000 + 64 * $urandom_range(0, 63);
    pb_size = (rate_scene != 0) ? 32'h0001_0000 : 32'h0000_4000;
    cfg_pb_base = pb_base;
    cfg_pb_size = pb_size;
    build_scene();
    ls_rec_count   = 24'(rec_count);
    ls_top_granule = 24'(top_gran);
    ax_render_mode = 2'(seed % 4);
    reference_walk();

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (10) @(posedge clk);
    ax_render_start <= 1;
    @(posedge clk);
    ax_render_start <= 0;

    // Reset in mid-render, then start again in the first clock out of reset.
    // The memory model is reset with the block, as the interconnect must be.
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      rst_n <= 0;
      repeat (3) @(posedge clk);
      expected.delete();
      exp_pointer = 0;
      exp_chain   = 0;
      exp_entry   = 0;
      reference_walk();
      base_pointer = got_pointer;
      base_chain   = got_chain;
      base_entry   = got_entry;
      rst_n <= 1;
      ax_render_start <= 1;
      @(posedge clk);
      ax_render_start <= 0;
    end

    fork
      begin
        wait (expected.size() == 0);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (400000) @(posedge clk);
        $error("timeout with %0d items left", expected.size());
        failures++;
      end
    join_any

    got_pointer -= base_pointer;
    got_chain -= base_chain;
    got_entry -= base_entry;
    if (got_pointer != exp_pointer || got_chain != exp_chain || got_entry != exp_entry) begin
      $error("error pulses: pointer %0d/%0d chain %0d/%0d entry %0d/%0d", got_pointer, exp_pointer,
             got_chain, exp_chain, got_entry, exp_entry);
      failures++;
    end
    if (max_gap > 0 && gap_max > max_gap) begin
      $error("tile gap %0d clocks over the limit of %0d", gap_max, max_gap);
      failures++;
    end
    if (error_mode != 0 && got_read_err == 0) begin
      $error("no AXI read error reported");
      failures++;
    end
    if (failures == 0)
      $display(
          "PASS tb_walk seed %0d errors %0d items %0d pointer %0d chain %0d entry %0d",
          seed,
          error_mode,
          received,
          exp_pointer,
          exp_chain,
          exp_entry
      );
    else $display("FAIL tb_walk seed %0d: %0d failures", seed, failures);
    if (prims > 1 && gaps > 0)
      $display(
          "RATE latency %0d cost %0d: %0d prims in %0d clocks (%.3f per clock), tile gap mean %.1f max %0d over %0d changes",
          latency,
          prim_cost,
          prims,
          last_prim - first_prim + 1,
          real'(prims) / real'(last_prim - first_prim + 1),
          real'(gap_sum) / real'(gaps),
          gap_max,
          gaps
      );
    $finish;
  end

endmodule
