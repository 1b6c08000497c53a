// Smoke testbench for tn_bin against a brute-force tile overlap test

`timescale 1ns / 1ps

module tb_bin;

  int   seed = 1;
  int   ntri = 300;
  int   msaa = 0;
  int   width = 1920;
  int   height = 1080;
  int   errors = 0;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic         cfg_msaa;
  logic [  7:0] cfg_tiles_x_m1;
  logic         su_bin_valid;
  logic         bn_su_ready;
  logic [  1:0] su_bin_kind;
  logic [511:0] su_bin_record;
  logic [  1:0] su_bin_slot;
  logic         bn_lst_valid;
  logic         ls_bn_ready;
  logic [  1:0] bn_lst_kind;
  logic [511:0] bn_lst_record;
  logic [  1:0] bn_lst_slot;
  logic [ 15:0] bn_lst_tile;
  logic [ 16:0] bn_lst_ntiles;

  tn_bin dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_msaa      (cfg_msaa),
      .cfg_tiles_x_m1(cfg_tiles_x_m1),
      .su_bin_valid  (su_bin_valid),
      .bn_su_ready   (bn_su_ready),
      .su_bin_kind   (su_bin_kind),
      .su_bin_record (su_bin_record),
      .su_bin_slot   (su_bin_slot),
      .bn_lst_valid  (bn_lst_valid),
      .ls_bn_ready   (ls_bn_ready),
      .bn_lst_kind   (bn_lst_kind),
      .bn_lst_record (bn_lst_record),
      .bn_lst_slot   (bn_lst_slot),
      .bn_lst_tile   (bn_lst_tile),
      .bn_lst_ntiles (bn_lst_ntiles)
  );

  // expected items, built from the arithmetic rules
  typedef struct {
    logic [1:0]   kind;
    int           tile;
    int           ntiles;
    logic [511:0] record;
    int           slot;
  } item_t;
  item_t expect_q[$];
  longint cycle = 0;
  longint busy_cycles = 0;
  int appends_total = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic longint fl(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  task automatic make_triangle(input longint x[3], input longint y[3], input int slot,
                               output bit keep, output logic [511:0] rec_out);
    longint d, a[3], b[3], e_anchor[3], xmin, xmax, ymin, ymax, tsz, ax, ay;
    int va[3], vb[3], tx0, tx1, ty0, ty1, s;
    logic [511:0] rec;
    va = '{1, 2, 0};
    vb = '{2, 0, 1};
    d = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    keep = 0;
    if (d == 0) return;
    s = (d > 0) ? 1 : -1;
    xmin = fl((x[0] < x[1] ? (x[0] < x[2] ? x[0] : x[2]) : (x[1] < x[2] ? x[1] : x[2])), 256);
    ymin = fl((y[0] < y[1] ? (y[0] < y[2] ? y[0] : y[2]) : (y[1] < y[2] ? y[1] : y[2])), 256);
    xmax = fl((x[0] > x[1] ? (x[0] > x[2] ? x[0] : x[2]) : (x[1] > x[2] ? x[1] : x[2])), 256);
    ymax = fl((y[0] > y[1] ? (y[0] > y[2] ? y[0] : y[2]) : (y[1] > y[2] ? y[1] : y[2])), 256);
    if (xmin > width - 1 || ymin > height - 1) return;
    if (xmax > width - 1) xmax = width - 1;
    if (ymax > height - 1) ymax = height - 1;
    tsz = msaa ? 16 : 32;
    ax  = 256 * tsz * fl(xmin, tsz);
    ay  = 256 * tsz * fl(ymin, tsz);
    rec = '0;
    for (int k = 0; k < 3; k++) begin
      longint bias;
      a[k] = -s * (y[vb[k]] - y[va[k]]);
      b[k] = s * (x[vb[k]] - x[va[k]]);
      bias = (a[k] > 0 || (a[k] == 0 && b[k] > 0)) ? 0 : 1;
      e_anchor[k] = a[k] * (ax - x[va[k]]) + b[k] * (ay - y[va[k]]) - bias;
      rec[45*k+:45] = e_anchor[k][44:0];
      rec[135+44*k+:22] = a[k][21:0];
      rec[157+44*k+:22] = b[k][21:0];
    end
    rec[403+:12] = xmin[11:0];
    rec[415+:12] = ymin[11:0];
    rec[427+:12] = xmax[11:0];
    rec[439+:12] = ymax[11:0];
    rec[451+:32] = $urandom;
    keep = 1;
    rec_out = rec;
    tx0 = fl(xmin, tsz);
    tx1 = fl(xmax, tsz);
    ty0 = fl(ymin, tsz);
    ty1 = fl(ymax, tsz);
    expect_q.push_back('{2'd0, 0, (tx1 - tx0 + 1) * (ty1 - ty0 + 1), rec, slot});
    for (int ty = ty0; ty <= ty1; ty++) begin
      for (int tx = tx0; tx <= tx1; tx++) begin
        bit hit = 1;
        for (int k = 0; k < 3; k++) begin
          longint cx = 256 * tsz * tx + (a[k] > 0 ? 256 * tsz : 0);
          longint cy = 256 * tsz * ty + (b[k] > 0 ? 256 * tsz : 0);
          if (e_anchor[k] + a[k] * (cx - ax) + b[k] * (cy - ay) < 0) hit = 0;
        end
        if (hit) begin
          expect_q.push_back('{2'd1, ty * (fl(width - 1, tsz) + 1) + tx, 0, '0, slot});
          appends_total++;
        end
      end
    end
    expect_q.push_back('{2'd2, 0, 0, '0, slot});
  endtask

  // output side: random backpressure and in-order comparison
  always @(posedge clk) begin
    ls_bn_ready <= ($urandom_range(0, 4) != 0);
    if (rst_n && bn_lst_valid && ls_bn_ready) begin
      if (expect_q.size() == 0) begin
        $error("unexpected item kind %0d tile %0d", bn_lst_kind, bn_lst_tile);
        errors++;
      end else begin
        item_t e;
        e = expect_q.pop_front();
        if (e.kind != bn_lst_kind || (e.kind == 1 && e.tile != bn_lst_tile)
            || (e.kind == 0 && (e.ntiles != bn_lst_ntiles || e.record !== bn_lst_record))
            || (e.kind != 3 && e.slot != bn_lst_slot)) begin
          $error(
              "item mismatch: got kind %0d tile %0d ntiles %0d, expected kind %0d tile %0d ntiles %0d",
              bn_lst_kind, bn_lst_tile, bn_lst_ntiles, e.kind, e.tile, e.ntiles);
          errors++;
        end
      end
    end
  end

  task automatic send(input logic [1:0] kind, input logic [511:0] rec, input int slot);
    bit ready;
    #0.1;
    su_bin_valid  = 1;
    su_bin_kind   = kind;
    su_bin_record = rec;
    su_bin_slot   = 2'(slot);
    do begin
      @(negedge clk);
      ready = bn_su_ready;
      @(posedge clk);
    end while (!ready);
    #0.1;
    su_bin_valid = 0;
  endtask

  initial begin
    longint x[3], y[3];
    bit keep;
    logic [511:0] rec;
    longint start;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ntri=%d", ntri));
    void'($value$plusargs("msaa=%d", msaa));
    process::self().srandom(seed);
    cfg_msaa = 1'(msaa);
    cfg_tiles_x_m1 = 8'((width - 1) / (msaa ? 16 : 32));
    su_bin_valid = 0;
    repeat (4) @(posedge clk);
    rst_n = 1;
    repeat (2) @(posedge clk);
    start = cycle;
    for (int t = 0; t < ntri; t++) begin
      automatic int kind = $urandom_range(0, 9);
      automatic longint cx = $urandom_range(0, width * 256 - 1);
      automatic longint cy = $urandom_range(0, height * 256 - 1);
      for (int v = 0; v < 3; v++) begin
        if (kind < 6) begin
          x[v] = cx + $urandom_range(0, 60 * 256);
          y[v] = cy + $urandom_range(0, 60 * 256);
        end else if (kind < 8) begin
          x[v] = $urandom_range(0, 2400 * 256);
          y[v] = $urandom_range(0, 1400 * 256);
        end else begin
          x[v] = (v == 2) ? x[0] + $urandom_range(0, 3 * 256) : $urandom_range(0, width * 256);
          y[v] = (v == 2) ? y[0] + $urandom_range(0, 3 * 256) : $urandom_range(0, height * 256);
        end
        if (x[v] >= 2 ** 21) x[v] = 2 ** 21 - 1;
        if (y[v] >= 2 ** 21) y[v] = 2 ** 21 - 1;
      end
      // tiles on exact tile boundaries
      if ($urandom_range(0, 4) == 0) begin
        x[0] = (x[0] / (256 * 32)) * 256 * 32;
        x[1] = x[0];
      end
      make_triangle(x, y, t % 4, keep, rec);
      if (keep) send(2'd0, rec, t % 4);
    end
    expect_q.push_back('{2'd3, 0, 0, '0, 0});
    send(2'd1, '0, 0);
    fork
      wait (expect_q.size() == 0);
      begin
        repeat (2000000) @(posedge clk);
        $error("timeout with %0d items left", expect_q.size());
        errors++;
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);
    if (errors == 0)
      $display(
          "PASS tb_bin seed %0d msaa %0d: %0d triangles, %0d appends, %0d cycles",
          seed,
          msaa,
          ntri,
          appends_total,
          cycle - start
      );
    else $display("FAIL tb_bin seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
