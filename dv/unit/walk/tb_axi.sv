// Register, sequencer and stray-response checks for tn_axi

`timescale 1ns / 1ps

module tb_axi;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  logic psel = 0, penable = 0, pwrite = 0;
  logic [ 7:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [31:0] prdata;
  logic pready, pslverr;

  logic [11:0] cfg_width_m1, cfg_height_m1;
  logic [7:0] cfg_tiles_x_m1, cfg_tiles_y_m1;
  logic [16:0] cfg_tile_count;
  logic cfg_msaa, cfg_depth_fmt, cfg_depth_store;
  logic [1:0] cfg_color_fmt;
  logic [31:0] cfg_pb_base, cfg_pb_size, cfg_fb_base, cfg_fb_pitch, cfg_save_base;
  logic [31:0] cfg_clear_color, cfg_clear_depth;
  logic ax_bin_start, ax_render_start;
  logic [1:0] ax_render_mode;
  logic ls_bin_done = 0, tl_render_done = 0;
  logic su_cnt_tri_in = 0, su_cnt_culled = 0, ls_cnt_binned = 0;
  logic od_cnt_issued = 0, od_cnt_released = 0, od_cnt_stray = 0;
  logic wk_err_pointer = 0;
  logic irq_frame_done, irq_overflow;
  logic [3:0] m_axi_rid = 0;
  logic       m_axi_rvalid = 0;
  logic       m_axi_rlast = 0;
  logic [1:0] m_axi_rresp = 0;
  logic       m_axi_rready;

  int         failures = 0;

  /* verilator lint_off PINCONNECTEMPTY */
  tn_axi u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .cfg_width_m1   (cfg_width_m1),
      .cfg_height_m1  (cfg_height_m1),
      .cfg_tiles_x_m1 (cfg_tiles_x_m1),
      .cfg_tiles_y_m1 (cfg_tiles_y_m1),
      .cfg_tile_count (cfg_tile_count),
      .cfg_msaa       (cfg_msaa),
      .cfg_color_fmt  (cfg_color_fmt),
      .cfg_depth_fmt  (cfg_depth_fmt),
      .cfg_pb_base    (cfg_pb_base),
      .cfg_pb_size    (cfg_pb_size),
      .cfg_fb_base    (cfg_fb_base),
      .cfg_fb_pitch   (cfg_fb_pitch),
      .cfg_save_base  (cfg_save_base),
      .cfg_clear_color(cfg_clear_color),
      .cfg_clear_depth(cfg_clear_depth),
      .cfg_depth_store(cfg_depth_store),
      .ax_bin_start   (ax_bin_start),
      .ax_render_start(ax_render_start),
      .ax_render_mode (ax_render_mode),
      .ls_bin_done    (ls_bin_done),
      .tl_render_done (tl_render_done),
      .su_cnt_tri_in  (su_cnt_tri_in),
      .su_cnt_culled  (su_cnt_culled),
      .su_err_packet  (1'b0),
      .su_err_coord   (1'b0),
      .ls_cnt_binned  (ls_cnt_binned),
      .wk_err_pointer (wk_err_pointer),
      .wk_err_chain   (1'b0),
      .wk_err_entry   (1'b0),
      .od_cnt_issued  (od_cnt_issued),
      .od_cnt_released(od_cnt_released),
      .od_cnt_stray   (od_cnt_stray),
      .od_err_late    (1'b0),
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
      .wk_lst_ar_valid(1'b0),
      .ax_wkl_ar_ready(),
      .wk_lst_ar_addr (32'd0),
      .wk_lst_ar_len  (8'd0),
      .ax_wkl_r_valid (),
      .wk_lst_r_ready (1'b1),
      .ax_wkl_r_data  (),
      .ax_wkl_r_resp  (),
      .ax_wkl_r_last  (),
      .wk_rec_ar_valid(1'b0),
      .ax_wkr_ar_ready(),
      .wk_rec_ar_addr (32'd0),
      .wk_rec_ar_len  (8'd0),
      .ax_wkr_r_valid (),
      .wk_rec_r_ready (1'b1),
      .ax_wkr_r_data  (),
      .ax_wkr_r_resp  (),
      .ax_wkr_r_last  (),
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
      .m_axi_awid     (),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awvalid  (),
      .m_axi_awready  (1'b1),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_wvalid   (),
      .m_axi_wready   (1'b1),
      .m_axi_bid      (4'd0),
      .m_axi_bresp    (2'd0),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arvalid  (),
      .m_axi_arready  (1'b1),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (128'd0),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .irq_frame_done (irq_frame_done),
      .irq_overflow   (irq_overflow)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // APB

  task automatic apb(input bit write, input bit [7:0] addr, input bit [31:0] data,
                     output bit [31:0] rdata, output bit err);
    psel    <= 1;
    penable <= 0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 0;
    penable <= 0;
  endtask

  task automatic wr(bit [7:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit err;
    apb(1, addr, data, unused, err);
    if (err) begin
      $error("write %h answered pslverr", addr);
      failures++;
    end
  endtask

  task automatic expect_read(bit [7:0] addr, bit [31:0] want, bit want_err = 0);
    bit [31:0] got;
    bit err;
    apb(0, addr, 0, got, err);
    if (got !== want || err !== want_err) begin
      $error("read %h: got %h err %0d, want %h err %0d", addr, got, err, want, want_err);
      failures++;
    end
  endtask

  typedef enum {
    P_TRI_IN,
    P_CULLED,
    P_BINNED,
    P_ISSUED,
    P_RELEASED,
    P_STRAY,
    P_POINTER,
    P_BIN_DONE,
    P_RENDER_DONE
  } pulse_t;

  task automatic drive(pulse_t which, bit value);
    case (which)
      P_TRI_IN:      su_cnt_tri_in <= value;
      P_CULLED:      su_cnt_culled <= value;
      P_BINNED:      ls_cnt_binned <= value;
      P_ISSUED:      od_cnt_issued <= value;
      P_RELEASED:    od_cnt_released <= value;
      P_STRAY:       od_cnt_stray <= value;
      P_POINTER:     wk_err_pointer <= value;
      P_BIN_DONE:    ls_bin_done <= value;
      P_RENDER_DONE: tl_render_done <= value;
      default:       ;
    endcase
  endtask

  task automatic pulse(pulse_t which, int n);
    repeat (n) begin
      drive(which, 1);
      @(posedge clk);
      drive(which, 0);
      @(posedge clk);
    end
  endtask

  int bin_starts = 0;
  int render_starts = 0;
  always @(posedge clk) begin
    bin_starts    <= bin_starts + ax_bin_start;
    render_starts <= render_starts + ax_render_start;
  end

  // ---------------------------------------------------------------------------
  // run

  initial begin
    int tiles_x;
    int tiles_y;
    int table_gran;

    // APB access waits out reset and completes in its first cycle after it
    psel  <= 1;
    paddr <= 8'h00;
    repeat (3) @(posedge clk);
    penable <= 1;
    #0.5 rst_n <= 1;
    do @(posedge clk); while (!pready);
    if (prdata !== 32'h544E_0100) begin
      $error("ID read straight after reset: %h", prdata);
      failures++;
    end
    psel    <= 0;
    penable <= 0;
    @(posedge clk);

    // reset values and unmapped addresses
    expect_read(8'h00, 32'h544E_0100);
    expect_read(8'h08, 32'd0);
    expect_read(8'h20, 32'd0);
    expect_read(8'h18, 32'd0, 1);
    expect_read(8'h44, 32'd0, 1);
    expect_read(8'h6C, 32'd0, 1);
    expect_read(8'h22, 32'd0, 1);

    // read-back with read-zero bits
    wr(8'h20, 32'hF3FF_F27F);
    expect_read(8'h20, 32'h03FF_027F);
    wr(8'h24, 32'hFFFF_FFFF);
    expect_read(8'h24, 32'h0000_0131);
    wr(8'h28, 32'h1234_567F);
    expect_read(8'h28, 32'h1234_5640);
    wr(8'h30, 32'hAAAA_AAAF);
    expect_read(8'h30, 32'hAAAA_AAA0);
    wr(8'h3C, 32'hDEAD_BEEF);
    expect_read(8'h3C, 32'hDEAD_BEEF);

    // 1x target of 1000 x 600: 32 x 19 tiles
    wr(8'h20, {4'd0, 12'd599, 4'd0, 12'd999});
    wr(8'h24, 32'd0);
    repeat (3) @(posedge clk);
    tiles_x = (1000 + 31) / 32;
    tiles_y = (600 + 31) / 32;
    if (cfg_tiles_x_m1 != tiles_x - 1 || cfg_tiles_y_m1 != tiles_y - 1 ||
        cfg_tile_count != tiles_x * tiles_y) begin
      $error("1x tile grid %0d %0d %0d", cfg_tiles_x_m1, cfg_tiles_y_m1, cfg_tile_count);
      failures++;
    end
    wr(8'h24, 32'd1);
    repeat (3) @(posedge clk);
    tiles_x = (1000 + 15) / 16;
    tiles_y = (600 + 15) / 16;
    if (cfg_tiles_x_m1 != tiles_x - 1 || cfg_tiles_y_m1 != tiles_y - 1 ||
        cfg_tile_count != tiles_x * tiles_y) begin
      $error("4x tile grid %0d %0d %0d", cfg_tiles_x_m1, cfg_tiles_y_m1, cfg_tile_count);
      failures++;
    end

    // pool one granule short of table, reserve (64) and one triangle (6)
    table_gran = (tiles_x * tiles_y + 7) / 8;
    wr(8'h10, 32'h3);
    wr(8'h2C, 64 * (table_gran + 70 - 1));
    wr(8'h04, 32'h1);
    repeat (12) @(posedge clk);
    expect_read(8'h0C, 32'h1);
    expect_read(8'h14, 32'h200);
    expect_read(8'h08, 32'd0);
    if (!irq_frame_done || irq_overflow || bin_starts != 0) begin
      $error("pool-small frame: irq %0d bin starts %0d", irq_frame_done, bin_starts);
      failures++;
    end
    wr(8'h0C, 32'h1);
    wr(8'h14, 32'h200);
    expect_read(8'h0C, 32'h0);
    expect_read(8'h14, 32'h0);
    @(posedge clk);
    if (irq_frame_done) begin
      $error("irq still high after clear");
      failures++;
    end

    // a full frame with an exactly large enough pool
    wr(8'h2C, 64 * (table_gran + 70));
    pulse(P_TRI_IN, 3);
    wr(8'h04, 32'h3);
    repeat (12) @(posedge clk);
    if (bin_starts != 1 || !cfg_depth_store) begin
      $error("frame start: bin starts %0d zstore %0d", bin_starts, cfg_depth_store);
      failures++;
    end
    expect_read(8'h08, 32'h3);
    expect_read(8'h50, 32'd0);
    pulse(P_TRI_IN, 5);
    pulse(P_CULLED, 2);
    pulse(P_BINNED, 3);
    wr(8'h20, 32'h0);
    wr(8'h04, 32'h1);
    wr(8'h04, 32'h0);
    expect_read(8'h14, 32'h40);
    expect_read(8'h20, {4'd0, 12'd599, 4'd0, 12'd999});
    pulse(P_BIN_DONE, 1);
    @(posedge clk);
    if (render_starts != 1 || ax_render_mode != 2'b00) begin
      $error("render start %0d mode %0d", render_starts, ax_render_mode);
      failures++;
    end
    expect_read(8'h08, 32'h5);
    pulse(P_ISSUED, 4);
    pulse(P_RELEASED, 4);
    pulse(P_STRAY, 1);
    pulse(P_POINTER, 1);
    pulse(P_RENDER_DONE, 1);
    repeat (2) @(posedge clk);
    expect_read(8'h08, 32'h0);
    expect_read(8'h0C, 32'h1);
    expect_read(8'h14, 32'h0D0);
    expect_read(8'h50, 32'd5);
    expect_read(8'h54, 32'd2);
    expect_read(8'h58, 32'd3);
    expect_read(8'h5C, 32'd0);
    expect_read(8'h60, 32'd4);
    expect_read(8'h64, 32'd4);
    expect_read(8'h68, 32'd1);

    // a stray read beat is dropped and flagged
    wr(8'h14, 32'h7FF);
    m_axi_rid    <= 4'd2;
    m_axi_rlast  <= 1;
    m_axi_rvalid <= 1;
    do @(posedge clk); while (!m_axi_rready);
    m_axi_rvalid <= 0;
    repeat (4) @(posedge clk);
    expect_read(8'h14, 32'h1);

    // counters clear at the next start
    wr(8'h04, 32'h1);
    repeat (2) @(posedge clk);
    expect_read(8'h50, 32'd0);
    expect_read(8'h68, 32'd0);

    if (failures == 0) $display("PASS tb_axi");
    else $display("FAIL tb_axi: %0d failures", failures);
    $finish;
  end

endmodule
