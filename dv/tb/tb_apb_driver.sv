// APB register driver: frame setup from regs.hex, frame-done wait, register dump

// The model updates its own bookkeeping with blocking assignments, so that
// later steps in the same clock see earlier ones.
/* verilator lint_off BLKSEQ */

module tb_apb_driver (
    input logic clk,
    input logic rst_n,

    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [ 7:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr,

    input logic irq_frame_done,
    input int unsigned stray_count,
    input int unsigned request_count,
    input int unsigned error_responses,

    output logic frame_done,
    output logic finished
);

  // The driver needs only the offsets and a few fields of the register map.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [2:0] {
    LOAD,
    POLL_STATUS,
    POLL_INT,
    DUMP,
    FINISHED
  } phase_t;

  localparam int NREG = 22;
  localparam logic [7:0] REG_OFFSET[NREG] = '{
      TN_REG_ID,
      TN_REG_CONTROL,
      TN_REG_STATUS,
      TN_REG_INT_STATUS,
      TN_REG_INT_ENABLE,
      TN_REG_ERROR,
      TN_REG_TARGET,
      TN_REG_FORMAT,
      TN_REG_PB_BASE,
      TN_REG_PB_SIZE,
      TN_REG_FB_BASE,
      TN_REG_FB_PITCH,
      TN_REG_SAVE_BASE,
      TN_REG_CLEAR_COLOR,
      TN_REG_CLEAR_DEPTH,
      TN_REG_CNT_TRI_IN,
      TN_REG_CNT_CULLED,
      TN_REG_CNT_BINNED,
      TN_REG_CNT_PARTIAL,
      TN_REG_CNT_ISSUED,
      TN_REG_CNT_RELEASED,
      TN_REG_CNT_STRAY
  };
  localparam string REG_NAME[NREG] = '{
      "ID",
      "CONTROL",
      "STATUS",
      "INT_STATUS",
      "INT_ENABLE",
      "ERROR",
      "TARGET",
      "FORMAT",
      "PB_BASE",
      "PB_SIZE",
      "FB_BASE",
      "FB_PITCH",
      "SAVE_BASE",
      "CLEAR_COLOR",
      "CLEAR_DEPTH",
      "CNT_TRI_IN",
      "CNT_CULLED",
      "CNT_BINNED",
      "CNT_PARTIAL",
      "CNT_ISSUED",
      "CNT_RELEASED",
      "CNT_STRAY"
  };

  string case_dir;
  string out_dir;
  logic [7:0] load_addr[$];
  logic [31:0] load_data[$];

  initial begin
    int fd;
    string line;
    logic [31:0] addr;
    logic [31:0] data;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
    fd = $fopen({case_dir, "/regs.hex"}, "r");
    if (fd == 0) $fatal(1, "APB driver: cannot open %s/regs.hex", case_dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h %h", addr, data) == 2) begin
        if (addr > 32'hFF) $fatal(1, "APB driver: address %08x in regs.hex is off the map", addr);
        load_addr.push_back(addr[7:0]);
        load_data.push_back(data);
      end
    end
    $fclose(fd);
    if (load_addr.size() == 0) $fatal(1, "APB driver: %s/regs.hex holds no writes", case_dir);
  end

  phase_t phase;
  int index;
  longint cycle;
  longint start_cycle;
  longint last_sample;
  longint binning_cycles;
  longint rendering_cycles;
  longint frame_cycles;
  logic [31:0] reg_value[NREG];

  task automatic write_result();
    int fd;
    fd = $fopen({out_dir, "/result.txt"}, "w");
    if (fd == 0) begin
      $error("APB driver: cannot write %s/result.txt", out_dir);
      return;
    end
    for (int r = 0; r < NREG; r++) $fdisplay(fd, "%s 0x%08x", REG_NAME[r], reg_value[r]);
    $fdisplay(fd, "cycles_binning %0d", binning_cycles);
    $fdisplay(fd, "cycles_rendering %0d", rendering_cycles);
    $fdisplay(fd, "cycles_frame %0d", frame_cycles);
    $fdisplay(fd, "quads_requested %0d", request_count);
    $fdisplay(fd, "stray_returns %0d", stray_count);
    $fdisplay(fd, "error_responses %0d", error_responses);
    $fclose(fd);
  endtask

  // Set up the transfer for the current phase and index
  task automatic start_transfer();
    psel <= 1'b1;
    penable <= 1'b0;
    case (phase)
      LOAD: begin
        pwrite <= 1'b1;
        paddr  <= load_addr[index];
        pwdata <= load_data[index];
      end
      POLL_STATUS: begin
        pwrite <= 1'b0;
        paddr  <= TN_REG_STATUS;
      end
      POLL_INT: begin
        pwrite <= 1'b0;
        paddr  <= TN_REG_INT_STATUS;
      end
      DUMP: begin
        pwrite <= 1'b0;
        paddr  <= REG_OFFSET[index];
      end
      default: psel <= 1'b0;
    endcase
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      frame_done <= 1'b0;
      finished <= 1'b0;
      phase = LOAD;
      index = 0;
      cycle = 0;
      start_cycle = 0;
      last_sample = 0;
      binning_cycles = 0;
      rendering_cycles = 0;
      frame_cycles = 0;
    end else begin
      cycle++;

      if (irq_frame_done && !frame_done && phase != LOAD) begin
        frame_done <= 1'b1;
        frame_cycles = cycle - start_cycle;
      end

      if (!psel) begin
        if (phase != FINISHED) start_transfer();
      end else if (!penable) begin
        penable <= 1'b1;
      end else if (pready) begin
        case (phase)
          LOAD: begin
            if (pslverr) $display("APB driver: write of %02x answered with pslverr", paddr);
            index++;
            if (index == load_addr.size()) begin
              start_cycle = cycle;
              last_sample = cycle;
              phase = POLL_STATUS;
            end
          end
          POLL_STATUS: begin
            if (prdata[TN_STAT_BINNING]) binning_cycles += cycle - last_sample;
            if (prdata[TN_STAT_RENDERING]) rendering_cycles += cycle - last_sample;
            last_sample = cycle;
            if (irq_frame_done || frame_done) begin
              phase = DUMP;
              index = 0;
            end else if (!prdata[TN_STAT_BUSY]) begin
              phase = POLL_INT;
            end
          end
          POLL_INT: begin
            if (prdata[TN_INT_FRAME_DONE]) begin
              if (!frame_done) begin
                frame_done <= 1'b1;
                frame_cycles = cycle - start_cycle;
              end
              phase = DUMP;
              index = 0;
            end else begin
              phase = POLL_STATUS;
            end
          end
          DUMP: begin
            reg_value[index] = prdata;
            index++;
            if (index == NREG) begin
              write_result();
              finished <= 1'b1;
              phase = FINISHED;
            end
          end
          default: ;
        endcase
        if (phase == FINISHED) begin
          psel <= 1'b0;
          penable <= 1'b0;
        end else begin
          start_transfer();
        end
      end
    end
  end

endmodule
