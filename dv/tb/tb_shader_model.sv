// Behavioral shader cluster

// The model updates its own bookkeeping with blocking assignments, so that
// later steps in the same clock see earlier ones.
/* verilator lint_off BLKSEQ */

module tb_shader_model
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        sh_req_valid,
    output logic        sh_req_ready,
    input  logic [ 5:0] sh_req_tag,
    input  logic [11:0] sh_req_x,
    input  logic [11:0] sh_req_y,
    // Colors depend only on position and handle, never on coverage or facing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] sh_req_mask,
    input  logic        sh_req_facing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] sh_req_handle,
    input  logic        sh_req_late,

    output logic         sh_ret_valid,
    input  logic         sh_ret_ready,
    output logic [  5:0] sh_ret_tag,
    output logic [159:0] sh_ret_color,
    output logic [  3:0] sh_ret_discard,
    output logic         sh_ret_late,

    output logic        idle,
    output int unsigned stray_count,
    output int unsigned request_count,
    output int unsigned quads_out,
    output int unsigned late_discards,
    output int unsigned late_whole_discards
);

  localparam int NTAG = 64;
  localparam int REVERSE_IDLE = 64;
  localparam int STRAY_AFTER = 8;

  int unsigned seed;
  int unsigned mean_latency;
  bit backpressure;
  bit fixed_latency;
  bit reverse_mode;
  bit stray_mode;
  int unsigned late_flip;
  tb_random rng;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sh_lat=%d", mean_latency)) mean_latency = 20;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("sh_fixed=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("sh_reverse=%d", reverse_mode)) reverse_mode = 0;
    if (!$value$plusargs("stray=%d", stray_mode)) stray_mode = 0;
    if (!$value$plusargs("late_flip=%d", late_flip)) late_flip = 0;
    rng = new({32'h5AD3_0000, seed});
  end

  // Quads at the shaders, by tag
  bit             pending         [NTAG];
  longint         due             [NTAG];
  logic   [159:0] pending_color   [NTAG];
  logic   [  3:0] pending_discard [NTAG];
  bit             pending_late    [NTAG];
  int             arrival_order   [   $];
  int             drain_batch     [   $];

  longint         cycle;
  int             in_flight;
  int             reverse_idle;
  bit             stray_reset_due;
  bit             stray_mid_sent;
  int unsigned    return_count;

  assign idle = (in_flight == 0) && !sh_ret_valid;
  assign quads_out = int'(in_flight);

  function automatic int pick_due_tag();
    int start;
    int tag;
    start = int'(rng.below(NTAG));
    for (int i = 0; i < NTAG; i++) begin
      tag = (start + i) % NTAG;
      if (pending[tag] && due[tag] <= cycle) return tag;
    end
    return -1;
  endfunction

  function automatic int pick_free_tag();
    int start;
    int tag;
    start = int'(rng.below(NTAG));
    for (int i = 0; i < NTAG; i++) begin
      tag = (start + i) % NTAG;
      if (!pending[tag]) return tag;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int tag;
    bit stray_now;
    if (!rst_n) begin
      sh_req_ready <= 1'b0;
      sh_ret_valid <= 1'b0;
      sh_ret_tag <= '0;
      sh_ret_color <= '0;
      sh_ret_discard <= '0;
      sh_ret_late <= 1'b0;
      for (int t = 0; t < NTAG; t++) pending[t] = 1'b0;
      arrival_order.delete();
      drain_batch.delete();
      cycle = 0;
      in_flight = 0;
      reverse_idle = 0;
      stray_reset_due = stray_mode;
      stray_mid_sent = 1'b0;
      stray_count = 0;
      return_count = 0;
      request_count = 0;
      late_discards = 0;
      late_whole_discards = 0;
      if (rng != null) rng.reseed({32'h5AD3_0000, seed});
    end else begin
      cycle++;
      stray_now = 1'b0;

      // return accepted
      if (sh_ret_valid && sh_ret_ready) begin
        if (pending[sh_ret_tag]) begin
          pending[sh_ret_tag] = 1'b0;
          in_flight--;
        end
        sh_ret_valid <= 1'b0;
      end

      // request accepted
      if (sh_req_valid && sh_req_ready) begin
        if (pending[sh_req_tag])
          $error("shader model: tag %0d requested while in flight", sh_req_tag);
        pending[sh_req_tag] = 1'b1;
        // A fixed latency of L lets the block take the return L clocks after its request
        if (fixed_latency) due[sh_req_tag] = cycle + longint'(mean_latency) - 1;
        else due[sh_req_tag] = cycle + longint'(spread_latency(rng, mean_latency));
        pending_color[sh_req_tag] = shade_colors(sh_req_handle, sh_req_x, sh_req_y);
        pending_discard[sh_req_tag] = shade_discards(sh_req_handle, sh_req_x, sh_req_y);
        pending_late[sh_req_tag] = sh_req_late;
        // Late quads that the shader discards, so a scene can show that they happened
        if (sh_req_late && pending_discard[sh_req_tag] != 4'b0000) late_discards++;
        if (sh_req_late && pending_discard[sh_req_tag] == 4'b1111) late_whole_discards++;
        if (reverse_mode) arrival_order.push_back(int'(sh_req_tag));
        in_flight++;
        request_count++;
        reverse_idle = 0;
      end else begin
        reverse_idle++;
      end

      // Reverse mode holds every return until the pool is full or the
      // requests stop, then answers that batch newest first.
      if (reverse_mode && drain_batch.size() == 0 && arrival_order.size() > 0 &&
          (in_flight == NTAG || reverse_idle >= REVERSE_IDLE)) begin
        drain_batch = arrival_order;
        arrival_order.delete();
      end

      // next return
      if (!sh_ret_valid || sh_ret_ready) begin
        tag = -1;
        if (stray_reset_due) begin
          // First cycle after reset, before the block has issued a tag
          stray_reset_due = 1'b0;
          sh_ret_valid <= 1'b1;
          sh_ret_tag <= 6'(rng.below(NTAG));
          sh_ret_color <= {5{rng.next()}};
          sh_ret_discard <= 4'(rng.below(16));
          sh_ret_late <= 1'b0;
        end else if (stray_mode && !stray_mid_sent && request_count >= STRAY_AFTER) begin
          tag = pick_free_tag();
          if (tag >= 0) begin
            // Requests are held off for the stray's cycle, so its tag cannot be issued under it
            stray_mid_sent = 1'b1;
            stray_now = 1'b1;
            stray_count++;
            sh_ret_valid <= 1'b1;
            sh_ret_tag <= 6'(tag);
            sh_ret_color <= {5{rng.next()}};
            sh_ret_discard <= 4'b0000;
            sh_ret_late <= 1'b0;
          end
        end else begin
          if (reverse_mode) begin
            if (drain_batch.size() > 0) tag = drain_batch.pop_back();
          end else begin
            tag = pick_due_tag();
          end
          if (tag >= 0) begin
            sh_ret_valid <= 1'b1;
            sh_ret_tag <= 6'(tag);
            sh_ret_color <= pending_color[tag];
            sh_ret_discard <= pending_discard[tag];
            sh_ret_late <= pending_late[tag];
            // With +late_flip=N every Nth return carries the wrong late flag
            return_count++;
            if (late_flip != 0 && return_count % late_flip == 0) sh_ret_late <= !pending_late[tag];
            // keep it from being picked again while presented
            due[tag] = 64'h7FFF_FFFF_FFFF_FFFF;
          end
        end
      end

      // request backpressure
      if (stray_now) sh_req_ready <= 1'b0;
      else if (backpressure) sh_req_ready <= rng.chance(3, 4);
      else sh_req_ready <= 1'b1;
    end
  end

endmodule
