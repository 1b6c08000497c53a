// Rasterizer idle clocks per tile change and quad rate, bound into tn_top

// The monitor keeps plain counters with blocking updates, as the other models do.
/* verilator lint_off BLKSEQ */

module tb_perf_monitor (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_msaa,
    input logic       ax_render_start,
    input logic [1:0] ax_render_mode,
    input logic       tl_render_done,
    input logic       rs_od_valid,
    input logic       od_rs_ready,
    input logic [1:0] rs_od_kind,
    input logic       od_cnt_released,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic [3:0] s_axis_type
);

  // Only the item kinds of the rast-to-order stream are needed here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint IDLE_BUDGET = 64;
  localparam int RESUMED_QUADS = 256;

  string out_dir;
  initial if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";

  wire quad_offered = rs_od_valid && rs_od_kind == TN_RO_QUAD;
  wire quad_sent = quad_offered && od_rs_ready;
  wire tile_sent = rs_od_valid && od_rs_ready && rs_od_kind == TN_RO_TILE;

  logic rendering;
  logic resumed;
  logic held_open;
  int held_quads;
  logic seen_quad;
  int tiles_crossed;
  longint cycle;
  longint idle_run;
  longint render_clocks;
  longint released;
  longint quads;
  longint first_quad;
  longint last_quad;
  longint raster_clocks;
  longint changes;
  longint changes_1x;
  longint idle_at_end;
  longint idle_max;
  longint idle_sum;
  longint after_end_max;
  longint empty_runs;
  longint held_idle;
  longint resumed_changes;
  longint resumed_max;
  longint resumed_sum;
  longint render_started;
  longint render_spans[$];

  // Tile changes
  // A change runs from the last quad of one tile to the first quad of the
  // next. Clocks in it where the rasterizer offers no quad count as idle,
  // while a quad held back by the order unit does not. A gap that crosses
  // empty tiles is paced by their writebacks, so we report it apart.
  //
  // In a resumed render a reload that lags can also stall the new tile
  // after its first quad, at the depth port or in the ordered queue. There a
  // change also counts, up to the tile's 256th quad, every clock in which
  // the rasterizer offers no quad or the order unit holds one back, so the
  // resumed figure is an upper bound that includes the tile's own gaps.
  function automatic void close_resumed();
    if (held_open) begin
      resumed_changes++;
      resumed_sum += held_idle;
      if (held_idle > resumed_max) resumed_max = held_idle;
      if (held_idle > IDLE_BUDGET)
        $display("perf cycle %0d: resumed tile change with %0d idle or held clocks", cycle,
                 held_idle);
    end
    held_open = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rendering = 1'b0;
      seen_quad = 1'b0;
      tiles_crossed = 0;
      cycle = 0;
      idle_run = 0;
      render_clocks = 0;
      released = 0;
      quads = 0;
      first_quad = 0;
      last_quad = 0;
      raster_clocks = 0;
      changes = 0;
      changes_1x = 0;
      idle_at_end = 0;
      idle_max = 0;
      idle_sum = 0;
      after_end_max = 0;
      empty_runs = 0;
      resumed = 1'b0;
      held_open = 1'b0;
      held_quads = 0;
      held_idle = 0;
      resumed_changes = 0;
      resumed_max = 0;
      resumed_sum = 0;
      render_started = 0;
      render_spans.delete();
    end else begin
      cycle++;

      if (ax_render_start) begin
        close_resumed();
        rendering = 1'b1;
        render_started = cycle;
        resumed = ax_render_mode[1];
        seen_quad = 1'b0;
        tiles_crossed = 0;
      end

      if (rendering) begin
        render_clocks++;
        if (od_cnt_released) released++;
      end

      if (seen_quad && !quad_offered) idle_run++;
      if (held_open && (!quad_offered || !od_rs_ready)) held_idle++;
      if (tile_sent) begin
        close_resumed();
        if (tiles_crossed == 0) idle_at_end = idle_run;
        tiles_crossed++;
      end

      if (quad_sent) begin
        if (seen_quad && tiles_crossed > 1) begin
          empty_runs++;
          $display("perf cycle %0d: %0d idle clocks across %0d empty tiles", cycle, idle_run,
                   tiles_crossed - 1);
        end else if (seen_quad && tiles_crossed == 1) begin
          changes++;
          if (!cfg_msaa) begin
            changes_1x++;
            idle_sum += idle_run;
            if (idle_run > idle_max) idle_max = idle_run;
            if (idle_run - idle_at_end > after_end_max) after_end_max = idle_run - idle_at_end;
            if (resumed) begin
              held_open  = 1'b1;
              held_quads = 0;
              held_idle  = idle_run;
            end
            if (idle_run > IDLE_BUDGET)
              $display(
                  "perf cycle %0d: tile change with %0d idle clocks, %0d of them after the tile end",
                  cycle,
                  idle_run,
                  idle_run - idle_at_end
              );
          end
        end
        if (!seen_quad) first_quad = cycle;
        seen_quad = 1'b1;
        tiles_crossed = 0;
        idle_run = 0;
        last_quad = cycle;
        quads++;
        if (held_open && ++held_quads == RESUMED_QUADS) close_resumed();
      end

      // Each render adds its own span from first to last quad.
      if (rendering && tl_render_done) begin
        close_resumed();
        rendering = 1'b0;
        render_spans.push_back(cycle - render_started + 1);
        if (seen_quad) raster_clocks += last_quad - first_quad + 1;
      end
    end
  end

  function automatic longint idle_mean();
    return (changes_1x != 0) ? (idle_sum + changes_1x / 2) / changes_1x : 0;
  endfunction

  function automatic real ratio(input longint top, input longint bottom);
    return (bottom != 0) ? real'(top) / real'(bottom) : 0.0;
  endfunction

  // Binning rate in steady state: clocks between the first and the last
  // triangle packet taken, over the triangles between them
  longint triangles;
  longint first_triangle;
  longint last_triangle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      triangles = 0;
      first_triangle = 0;
      last_triangle = 0;
    end else if (s_axis_tvalid && s_axis_tready && s_axis_type == TN_PKT_TRIANGLE) begin
      if (triangles == 0) first_triangle = cycle;
      last_triangle = cycle;
      triangles++;
    end
  end

  // Summary
  // The APB driver has written result.txt before the simulation ends, so
  // the figures are appended to it. A run that never got that far gets none.
  final begin
    int fd;
    $display("perf tile_changes %0d (%0d at 1x)", changes, changes_1x);
    $display("perf tile_change_idle_max %0d", idle_max);
    $display("perf tile_change_idle_mean %0d", idle_mean());
    $display("perf tile_change_idle_after_end_max %0d", after_end_max);
    $display("perf gaps_across_empty_tiles %0d", empty_runs);
    $display("perf resumed_tile_changes %0d at 1x", resumed_changes);
    $display("perf resumed_tile_change_idle_max %0d", resumed_max);
    $display("perf resumed_tile_change_idle_mean %0d",
             (resumed_changes != 0) ? (resumed_sum + resumed_changes / 2) / resumed_changes : 0);
    $display("perf quads_issued %0d over %0d raster clocks, %.3f per clock", quads, raster_clocks,
             ratio(quads, raster_clocks));
    $display("perf quads_released %0d over %0d render clocks, %.3f per clock", released,
             render_clocks, ratio(released, render_clocks));
    fd = $fopen({out_dir, "/result.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      fd = $fopen({out_dir, "/result.txt"}, "a");
      $fdisplay(fd, "tile_change_count %0d", changes_1x);
      $fdisplay(fd, "tile_change_idle_max %0d", idle_max);
      $fdisplay(fd, "tile_change_idle_mean %0d", idle_mean());
      // no resumed change, no figure
      if (resumed_changes != 0) begin
        $fdisplay(fd, "resumed_tile_change_count %0d", resumed_changes);
        $fdisplay(fd, "resumed_tile_change_idle_max %0d", resumed_max);
      end
      $fdisplay(fd, "raster_quads %0d", quads);
      $fdisplay(fd, "raster_clocks %0d", raster_clocks);
      $fdisplay(fd, "bin_triangles %0d", triangles);
      $fdisplay(fd, "bin_span_clocks %0d", last_triangle - first_triangle);
      foreach (render_spans[k]) $fdisplay(fd, "render_clocks_%0d %0d", k, render_spans[k]);
      $fclose(fd);
    end
  end

endmodule

bind tn_top tb_perf_monitor u_perf_monitor (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_msaa(cfg_msaa),
    .ax_render_start(ax_render_start),
    .ax_render_mode(ax_render_mode),
    .tl_render_done(tl_render_done),
    .rs_od_valid(rs_od_valid),
    .od_rs_ready(od_rs_ready),
    .rs_od_kind(rs_od_kind),
    .od_cnt_released(od_cnt_released),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_type(s_axis_tdata[3:0])
);
