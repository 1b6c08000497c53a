// Gate-level reset check of the synthesized tn_top, started from X

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam ID_VALUE = 32'h544E0100;
  localparam ADDR_ID = 8'h00;
  localparam ADDR_STATUS = 8'h08;
  localparam RESET_CLOCKS = 8;
  localparam CHECK_CLOCKS = 64;

  reg clk;
  reg rst_n;
  reg s_axis_tvalid;
  reg [255:0] s_axis_tdata;
  reg psel;
  reg penable;
  reg pwrite;
  reg [7:0] paddr;
  reg [31:0] pwdata;
  reg sh_req_ready;
  reg sh_ret_valid;
  reg [5:0] sh_ret_tag;
  reg [159:0] sh_ret_color;
  reg [3:0] sh_ret_discard;
  reg sh_ret_late;
  reg m_axi_awready;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [3:0] m_axi_rid;
  reg [127:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;

  wire s_axis_tready;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire sh_req_valid;
  wire [5:0] sh_req_tag;
  wire [11:0] sh_req_x;
  wire [11:0] sh_req_y;
  wire [15:0] sh_req_mask;
  wire [31:0] sh_req_handle;
  wire sh_req_facing;
  wire sh_req_late;
  wire sh_ret_ready;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq_frame_done;
  wire irq_overflow;

  tn_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .sh_req_valid(sh_req_valid),
      .sh_req_ready(sh_req_ready),
      .sh_req_tag(sh_req_tag),
      .sh_req_x(sh_req_x),
      .sh_req_y(sh_req_y),
      .sh_req_mask(sh_req_mask),
      .sh_req_handle(sh_req_handle),
      .sh_req_facing(sh_req_facing),
      .sh_req_late(sh_req_late),
      .sh_ret_valid(sh_ret_valid),
      .sh_ret_ready(sh_ret_ready),
      .sh_ret_tag(sh_ret_tag),
      .sh_ret_color(sh_ret_color),
      .sh_ret_discard(sh_ret_discard),
      .sh_ret_late(sh_ret_late),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq_frame_done(irq_frame_done),
      .irq_overflow(irq_overflow)
  );

  // Control outputs, the handshakes first
  wire [8:0] handshakes = {
    s_axis_tready,
    pready,
    sh_req_valid,
    sh_ret_ready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };
  wire [11:0] controls = {handshakes, pslverr, irq_frame_done, irq_overflow};

  integer errors;
  integer cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task check_known;
    input [8*24-1:0] when;
    begin
      if (^controls === 1'bx) begin
        $display("FAIL %0s: control outputs %b (handshakes, pslverr, irqs)", when, controls);
        errors = errors + 1;
      end
    end
  endtask

  // One APB read, its setup phase in the current clock
  task apb_read;
    input [7:0] address;
    input [31:0] expected;
    begin
      psel  = 1'b1;
      paddr = address;
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      #1;
      if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== expected) begin
        $display("FAIL read 0x%02h: pready %b pslverr %b prdata %h, expected %h", address, pready,
                 pslverr, prdata, expected);
        errors = errors + 1;
      end else begin
        $display("read 0x%02h: %h", address, prdata);
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // Every flop and every input starts unknown. The environment then comes
  // out of its own reset with every valid and ready low and idle payloads.
  initial begin
    errors = 0;
    rst_n = 1'bx;
    {s_axis_tvalid, psel, penable, pwrite, sh_req_ready, sh_ret_valid, sh_ret_late} = 7'bx;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid, m_axi_rlast} = 6'bx;
    #2;
    rst_n = 1'b0;
    {s_axis_tvalid, psel, penable, pwrite, sh_req_ready, sh_ret_valid, sh_ret_late} = 7'b0;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid, m_axi_rlast} = 6'b0;
    s_axis_tdata = 256'b0;
    paddr = 8'b0;
    pwdata = 32'b0;
    sh_ret_tag = 6'b0;
    sh_ret_color = 160'b0;
    sh_ret_discard = 4'b0;
    m_axi_bid = 4'b0;
    m_axi_bresp = 2'b0;
    m_axi_rid = 4'b0;
    m_axi_rdata = 128'b0;
    m_axi_rresp = 2'b0;

    // In reset every handshake output is low
    repeat (RESET_CLOCKS) @(negedge clk);
    if (handshakes !== 9'b0) begin
      $display("FAIL in reset: handshakes %b", handshakes);
      errors = errors + 1;
    end
    check_known("in reset");

    // The logic leaves reset at the second rising edge after rst_n rises,
    // and the first read starts in the clock after that edge.
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    #1;
    check_known("leaving reset");
    apb_read(ADDR_ID, ID_VALUE);
    apb_read(ADDR_STATUS, 32'h0);

    for (cycle = 0; cycle < CHECK_CLOCKS; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0) begin
      $display("PASS gate reset");
    end else begin
      $display("FAIL gate reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
