// Rasterizer idle clocks per tile change, quad rate and binning rate, bound into tn_top

// The monitor keeps plain counters with blocking updates, as the other models do.
/* verilator lint_off BLKSEQ */

module tb_perf_monitor (
    input logic clk,
    input logic rst_n,

    // ports of the block
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 7:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        sh_req_valid,
    input logic        sh_req_ready,
    input logic [11:0] sh_req_x,
    input logic [11:0] sh_req_y,
    input logic [ 3:0] m_axi_awid,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [ 3:0] m_axi_arid,
    input logic [31:0] m_axi_araddr,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [ 3:0] s_axis_type,

    // inside the block, for the quad rate and the render spans
    input logic       ax_render_start,
    input logic       tl_render_done,
    input logic       rs_od_valid,
    input logic       od_rs_ready,
    input logic [1:0] rs_od_kind,
    input logic       od_cnt_released
);

  // Only the register map and the item kinds are needed here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  `include "tn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint IDLE_BUDGET = 64;

  // A change between two full tiles of a reloading render must not exceed
  // the figure that the README gives for it. Full means 1,024 quads or
  // more, every quad position four times over on average.
  localparam longint RELOAD_FULL_LIMIT = 256;
  localparam longint FULL_QUADS = 1024;

  string out_dir;
  initial if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";

  // Tile changes, measured at the ports
  // A span runs from the last quad request of one tile to the last request
  // of the next tile with quads. It is a tile change when the render visits
  // no tile between the two, and otherwise its clocks go to the visited
  // tiles without quads in it. A render without reloads visits every tile,
  // and a reloading one visits exactly the tiles it reloads (AXI ID 3 reads
  // of their save area). Spans are judged when the render closes, after its
  // last reload.
  localparam int KINDS = 3;
  localparam int ONLY = 0;
  localparam int FIRST_PARTIAL = 1;
  localparam int RELOADING = 2;

  // kinds of render for visited tiles without quads
  localparam int WRITEBACK = 0;
  localparam int SAVING = 1;

  function automatic string kind_name(input int kind);
    case (kind)
      ONLY: return "only";
      FIRST_PARTIAL: return "first_partial";
      default: return "reloading";
    endcase
  endfunction

  function automatic string empty_kind_name(input int kind);
    case (kind)
      WRITEBACK: return "writeback";
      SAVING: return "saving";
      default: return "reloading";
    endcase
  endfunction

  typedef struct {
    int from_index;
    int to_index;
    longint from_quads;
    longint idle;
    longint last_cycle;
    longint quads;
    longint clocks;
  } span_t;

  wire apb_done = psel && penable && pready;
  wire start_write = apb_done && pwrite && paddr == TN_REG_CONTROL && pwdata[TN_CTRL_START];
  wire status_read = apb_done && !pwrite && paddr == TN_REG_STATUS;
  wire list_write = m_axi_awvalid && m_axi_awready && m_axi_awid == 4'd0;
  wire walk_read = m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd1;
  wire reload_read = m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd3;
  wire request = sh_req_valid && sh_req_ready;
  wire request_idle = sh_req_ready && !sh_req_valid;

  longint port_cycle;
  logic format_msaa;
  int target_width;
  logic [31:0] save_base;
  logic busy_read;
  logic frame_msaa;
  logic frame_zstore;
  int frame_tiles_x;
  logic [31:0] frame_save_base;
  logic list_written;
  logic render_open;
  int render_number;

  logic tile_seen;
  logic previous_seen;
  int tile_x;
  int tile_y;
  int previous_index;
  longint previous_quads;
  longint idle_since_previous;
  longint idle_since_request;
  longint tile_quads;
  longint tile_first;
  longint tile_last;

  span_t open_spans[$];
  bit render_visits[int];

  longint render_quads;
  longint render_changes;
  longint render_crossing;
  longint render_sum;
  longint render_max;
  longint render_empty;
  longint render_empty_sum;
  longint render_empty_max;

  longint kind_changes[KINDS];
  longint kind_crossing[KINDS];
  longint kind_sum[KINDS];
  longint kind_max[KINDS];
  longint empty_count[KINDS];
  longint empty_sum[KINDS];
  longint empty_max[KINDS];

  function automatic longint mean_of(input longint sum, input longint count);
    return (count != 0) ? (sum + count / 2) / count : 0;
  endfunction

  function automatic void record_span();
    span_t span;
    span.from_index = previous_index;
    span.to_index = tile_y * frame_tiles_x + tile_x;
    span.from_quads = previous_quads;
    span.idle = idle_since_previous - idle_since_request;
    span.last_cycle = tile_last;
    span.quads = tile_quads;
    span.clocks = tile_last - tile_first + 1;
    open_spans.push_back(span);
  endfunction

  function automatic void judge_span(input span_t span);
    longint visited;
    longint each;
    visited = 0;
    for (int index = span.from_index + 1; index < span.to_index; index++)
      if (render_number == 0 || render_visits.exists(index)) visited++;

    if (visited == 0) begin
      render_changes++;
      render_sum += span.idle;
      if (span.idle > render_max) render_max = span.idle;
      if (span.to_index - span.from_index > 1) render_crossing++;
      if (render_number > 0 && !frame_msaa && span.from_quads >= FULL_QUADS &&
          span.quads >= FULL_QUADS && span.idle > RELOAD_FULL_LIMIT)
        $error("perf: render %0d, tile %0d to tile %0d, %0d idle clocks between full tiles %s %0d",
               render_number, span.from_index, span.to_index, span.idle,
               "of a reloading render, over", RELOAD_FULL_LIMIT);
      if (span.idle > IDLE_BUDGET && !frame_msaa)
        $display(
            "perf cycle %0d: render %0d, tile %0d to tile %0d, %0d idle clocks, %0d quads over %0d clocks",
            span.last_cycle,
            render_number,
            span.from_index,
            span.to_index,
            span.idle,
            span.quads,
            span.clocks
        );
    end else begin
      each = mean_of(span.idle, visited);
      render_empty += visited;
      render_empty_sum += span.idle;
      if (each > render_empty_max) render_empty_max = each;
      if (!frame_msaa)
        $display(
            "perf cycle %0d: render %0d, tile %0d to tile %0d past %0d visited empty, %0d idle, %0d a tile",
            span.last_cycle,
            render_number,
            span.from_index,
            span.to_index,
            visited,
            span.idle,
            each
        );
    end
  endfunction

  function automatic void close_render(input bit last);
    int kind;
    int empty_kind;
    if (render_open) begin
      if (tile_seen && previous_seen) record_span();
      foreach (open_spans[k]) judge_span(open_spans[k]);
      kind = (render_number > 0) ? RELOADING : last ? ONLY : FIRST_PARTIAL;
      empty_kind = (render_number > 0) ? RELOADING : (last && !frame_zstore) ? WRITEBACK : SAVING;
      $display("perf render %0d (%s, %0s): %0d quads, %0d tile changes, idle max %0d, mean %0d",
               render_number, kind_name(kind), frame_msaa ? "4x" : "1x", render_quads,
               render_changes, render_max, mean_of(render_sum, render_changes));
      if (render_empty != 0)
        $display("perf render %0d (%s): %0d visited empty tiles, idle max %0d, mean %0d a tile",
                 render_number, empty_kind_name(empty_kind), render_empty, render_empty_max,
                 mean_of(render_empty_sum, render_empty));
      // the target is for 1x
      if (!frame_msaa) begin
        kind_changes[kind] += render_changes;
        kind_crossing[kind] += render_crossing;
        kind_sum[kind] += render_sum;
        if (render_max > kind_max[kind]) kind_max[kind] = render_max;
        empty_count[empty_kind] += render_empty;
        empty_sum[empty_kind] += render_empty_sum;
        if (render_empty_max > empty_max[empty_kind]) empty_max[empty_kind] = render_empty_max;
      end
    end
    render_open = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int x;
    int y;
    if (!rst_n) begin
      port_cycle = 0;
      format_msaa = 1'b0;
      target_width = 1;
      save_base = '0;
      busy_read = 1'b0;
      frame_msaa = 1'b0;
      frame_zstore = 1'b0;
      frame_tiles_x = 1;
      frame_save_base = '0;
      list_written = 1'b0;
      render_open = 1'b0;
      render_number = 0;
      tile_seen = 1'b0;
      previous_seen = 1'b0;
      for (int k = 0; k < KINDS; k++) begin
        kind_changes[k] = 0;
        kind_crossing[k] = 0;
        kind_sum[k] = 0;
        kind_max[k] = 0;
        empty_count[k] = 0;
        empty_sum[k] = 0;
        empty_max[k] = 0;
      end
    end else begin
      port_cycle++;

      // idle clocks and requests of the open render
      if (render_open) begin
        if (request_idle) begin
          idle_since_previous++;
          idle_since_request++;
        end
        if (request) begin
          x = int'(sh_req_x) >> (frame_msaa ? 4 : 5);
          y = int'(sh_req_y) >> (frame_msaa ? 4 : 5);
          if (tile_seen && (x != tile_x || y != tile_y)) begin
            if (previous_seen) record_span();
            previous_seen = 1'b1;
            previous_index = tile_y * frame_tiles_x + tile_x;
            previous_quads = tile_quads;
            idle_since_previous = idle_since_request;
            tile_quads = 0;
            tile_first = port_cycle;
          end
          if (!tile_seen) tile_first = port_cycle;
          tile_seen = 1'b1;
          tile_x = x;
          tile_y = y;
          tile_quads++;
          tile_last = port_cycle;
          render_quads++;
          idle_since_request = 0;
        end
        if (reload_read && render_number > 0)
          render_visits[int'((m_axi_araddr - frame_save_base) >> 13)] = 1'b1;
      end

      // Frames and their settings. BUSY reads clear for a few clocks after
      // START, so until the block has shown it set, a START opens a new frame.
      if (status_read) begin
        if (busy_read && !prdata[TN_STAT_BUSY]) close_render(1'b1);
        busy_read = prdata[TN_STAT_BUSY];
      end
      if (apb_done && pwrite && !busy_read) begin
        if (paddr == TN_REG_FORMAT) format_msaa = pwdata[TN_FMT_MSAA];
        if (paddr == TN_REG_TARGET) target_width = int'(pwdata[11:0]) + 1;
        if (paddr == TN_REG_SAVE_BASE) save_base = pwdata;
      end
      if (start_write && !busy_read) begin
        close_render(1'b1);
        frame_msaa = format_msaa;
        frame_zstore = pwdata[TN_CTRL_ZSTORE];
        frame_save_base = save_base;
        frame_tiles_x = (target_width + (frame_msaa ? 15 : 31)) >> (frame_msaa ? 4 : 5);
        render_number = -1;
        list_written = 1'b0;
      end

      // A render starts with the walker's first read after list-unit writes.
      if (list_write) list_written = 1'b1;
      if (walk_read && list_written) begin
        close_render(1'b0);
        render_open = 1'b1;
        render_number++;
        list_written = 1'b0;
        tile_seen = 1'b0;
        previous_seen = 1'b0;
        tile_quads = 0;
        idle_since_previous = 0;
        idle_since_request = 0;
        render_quads = 0;
        render_changes = 0;
        render_crossing = 0;
        render_sum = 0;
        render_max = 0;
        open_spans.delete();
        render_visits.delete();
        render_empty = 0;
        render_empty_sum = 0;
        render_empty_max = 0;
      end
    end
  end

  // Quad rate and render spans
  wire quad_offered = rs_od_valid && rs_od_kind == TN_RO_QUAD;
  wire quad_sent = quad_offered && od_rs_ready;

  logic rendering;
  logic seen_quad;
  longint cycle;
  longint render_clocks;
  longint released;
  longint quads;
  longint first_quad;
  longint last_quad;
  longint raster_clocks;
  longint render_started;
  longint render_spans[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rendering = 1'b0;
      seen_quad = 1'b0;
      cycle = 0;
      render_clocks = 0;
      released = 0;
      quads = 0;
      first_quad = 0;
      last_quad = 0;
      raster_clocks = 0;
      render_started = 0;
      render_spans.delete();
    end else begin
      cycle++;

      if (ax_render_start) begin
        rendering = 1'b1;
        render_started = cycle;
        seen_quad = 1'b0;
      end

      if (rendering) begin
        render_clocks++;
        if (od_cnt_released) released++;
      end

      if (quad_sent) begin
        if (!seen_quad) first_quad = cycle;
        seen_quad = 1'b1;
        last_quad = cycle;
        quads++;
      end

      // Each render adds its own span from first to last quad.
      if (rendering && tl_render_done) begin
        rendering = 1'b0;
        render_spans.push_back(cycle - render_started + 1);
        if (seen_quad) raster_clocks += last_quad - first_quad + 1;
      end
    end
  end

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
  // A maximum and a mean are written only where there was a change.
  final begin
    int fd;
    longint changes;
    longint crossing;
    longint sum;
    longint most;
    changes = 0;
    crossing = 0;
    sum = 0;
    most = 0;
    for (int k = 0; k < KINDS; k++) begin
      changes += kind_changes[k];
      crossing += kind_crossing[k];
      sum += kind_sum[k];
      if (kind_max[k] > most) most = kind_max[k];
      $display("perf tile_changes %s %0d, idle max %0d, mean %0d", kind_name(k), kind_changes[k],
               kind_max[k], mean_of(kind_sum[k], kind_changes[k]));
    end
    $display("perf tile_changes %0d at 1x, %0d past skipped tiles, idle max %0d, mean %0d",
             changes, crossing, most, mean_of(sum, changes));
    for (int k = 0; k < KINDS; k++)
      $display("perf empty_tiles %s %0d, idle max %0d, mean %0d a tile", empty_kind_name(k),
               empty_count[k], empty_max[k], mean_of(empty_sum[k], empty_count[k]));
    $display("perf quads_issued %0d over %0d raster clocks, %.3f per clock", quads, raster_clocks,
             ratio(quads, raster_clocks));
    $display("perf quads_released %0d over %0d render clocks, %.3f per clock", released,
             render_clocks, ratio(released, render_clocks));
    fd = $fopen({out_dir, "/result.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      fd = $fopen({out_dir, "/result.txt"}, "a");
      $fdisplay(fd, "tile_change_count %0d", changes);
      $fdisplay(fd, "tile_change_crossing_count %0d", crossing);
      if (changes != 0) begin
        $fdisplay(fd, "tile_change_idle_max %0d", most);
        $fdisplay(fd, "tile_change_idle_mean %0d", mean_of(sum, changes));
      end
      for (int k = 0; k < KINDS; k++) begin
        $fdisplay(fd, "tile_change_%s_count %0d", kind_name(k), kind_changes[k]);
        if (kind_changes[k] != 0) begin
          $fdisplay(fd, "tile_change_%s_idle_max %0d", kind_name(k), kind_max[k]);
          $fdisplay(fd, "tile_change_%s_idle_mean %0d", kind_name(k), mean_of(kind_sum[k],
                                                                              kind_changes[k]));
        end
      end
      for (int k = 0; k < KINDS; k++) begin
        $fdisplay(fd, "empty_tile_%s_count %0d", empty_kind_name(k), empty_count[k]);
        if (empty_count[k] != 0) begin
          $fdisplay(fd, "empty_tile_%s_idle_max %0d", empty_kind_name(k), empty_max[k]);
          $fdisplay(fd, "empty_tile_%s_idle_mean %0d", empty_kind_name(k), mean_of(
                    empty_sum[k], empty_count[k]));
        end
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
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .sh_req_valid(sh_req_valid),
    .sh_req_ready(sh_req_ready),
    .sh_req_x(sh_req_x),
    .sh_req_y(sh_req_y),
    .m_axi_awid(m_axi_awid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_type(s_axis_tdata[3:0]),
    .ax_render_start(ax_render_start),
    .tl_render_done(tl_render_done),
    .rs_od_valid(rs_od_valid),
    .od_rs_ready(od_rs_ready),
    .rs_od_kind(rs_od_kind),
    .od_cnt_released(od_cnt_released)
);
