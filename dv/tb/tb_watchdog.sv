// Cycle limit on the frame

module tb_watchdog (
    input logic clk,
    input logic rst_n,
    input logic frame_done
);

  longint max_cycles;
  longint cycle;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
  end

  // cycles since the last reset or frame-done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (frame_done) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (!frame_done && cycle >= max_cycles)
        $fatal(1, "watchdog: no frame-done %0d cycles after reset or the last frame", max_cycles);
    end
  end

endmodule
