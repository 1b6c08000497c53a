// Geometry packet stream from packets.hex

module tb_packet_driver
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic         s_axis_tvalid,
    input  logic         s_axis_tready,
    output logic [255:0] s_axis_tdata,

    output logic all_sent,
    output int   accepted
);

  int unsigned seed;
  bit backpressure;
  string case_dir;
  logic [255:0] packets[$];
  tb_random rng;

  initial begin
    int fd;
    string line;
    logic [255:0] packet;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    rng = new({32'h9AC4_0000, seed});

    fd  = $fopen({case_dir, "/packets.hex"}, "r");
    if (fd == 0) $fatal(1, "packet driver: cannot open %s/packets.hex", case_dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h", packet) == 1) packets.push_back(packet);
    end
    $fclose(fd);
    $display("packet driver: %0d packets from %s", packets.size(), case_dir);
  end

  int next_index;
  int gap;

  assign all_sent = (next_index >= packets.size()) && !s_axis_tvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata <= '0;
      next_index <= 0;
      gap <= 0;
      accepted <= 0;
      if (rng != null) rng.reseed({32'h9AC4_0000, seed});
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        s_axis_tvalid <= 1'b0;
        accepted <= accepted + 1;
      end

      if (!s_axis_tvalid || s_axis_tready) begin
        if (gap > 0) begin
          gap <= gap - 1;
        end else if (next_index < packets.size()) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata <= packets[next_index];
          next_index <= next_index + 1;
          if (backpressure && rng.chance(1, 4)) gap <= int'(rng.below(8));
        end
      end
    end
  end

endmodule
