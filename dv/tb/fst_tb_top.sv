// Forestay-FRC top-level testbench
`ifndef FST_CADENCE_EN
`define FST_CADENCE_EN 1
`endif
`ifndef FST_BIDIR_EN
`define FST_BIDIR_EN 1
`endif
`ifndef FST_CMF_EN
`define FST_CMF_EN 1
`endif

module fst_tb_top
  import fst_pkg::*;
  import fst_tb_log_pkg::*;
  import fst_tb_pkg::*;
#(
    parameter bit CADENCE_EN = `FST_CADENCE_EN,
    parameter bit BIDIR_EN = `FST_BIDIR_EN,
    parameter bit CMF_EN = `FST_CMF_EN
);
  timeunit 1ns; timeprecision 1ps;

  // 400 MHz
  logic clk = 1'b0;
  always #1.25ns clk = !clk;

  fst_ctl_if ctl (.clk(clk));
  fst_axil_if csr (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fst_axi_if mem (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fst_axis_if vid (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  fst_frc_top #(
      .CADENCE_EN(CADENCE_EN),
      .BIDIR_EN  (BIDIR_EN),
      .CMF_EN    (CMF_EN)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (ctl.rst_n),
      .i_test_mode  (ctl.test_mode),
      .i_csr_awvalid(csr.awvalid),
      .o_csr_awready(csr.awready),
      .i_csr_awaddr (csr.awaddr),
      .i_csr_awprot (csr.awprot),
      .i_csr_wvalid (csr.wvalid),
      .o_csr_wready (csr.wready),
      .i_csr_wdata  (csr.wdata),
      .i_csr_wstrb  (csr.wstrb),
      .o_csr_bvalid (csr.bvalid),
      .i_csr_bready (csr.bready),
      .o_csr_bresp  (csr.bresp),
      .i_csr_arvalid(csr.arvalid),
      .o_csr_arready(csr.arready),
      .i_csr_araddr (csr.araddr),
      .i_csr_arprot (csr.arprot),
      .o_csr_rvalid (csr.rvalid),
      .i_csr_rready (csr.rready),
      .o_csr_rdata  (csr.rdata),
      .o_csr_rresp  (csr.rresp),
      .o_irq        (csr.irq),
      .o_mem_arvalid(mem.arvalid),
      .i_mem_arready(mem.arready),
      .o_mem_arid   (mem.arid),
      .o_mem_araddr (mem.araddr),
      .o_mem_arlen  (mem.arlen),
      .o_mem_arsize (mem.arsize),
      .o_mem_arburst(mem.arburst),
      .i_mem_rvalid (mem.rvalid),
      .o_mem_rready (mem.rready),
      .i_mem_rid    (mem.rid),
      .i_mem_rdata  (mem.rdata),
      .i_mem_rresp  (mem.rresp),
      .i_mem_rlast  (mem.rlast),
      .o_mem_awvalid(mem.awvalid),
      .i_mem_awready(mem.awready),
      .o_mem_awid   (mem.awid),
      .o_mem_awaddr (mem.awaddr),
      .o_mem_awlen  (mem.awlen),
      .o_mem_awsize (mem.awsize),
      .o_mem_awburst(mem.awburst),
      .o_mem_wvalid (mem.wvalid),
      .i_mem_wready (mem.wready),
      .o_mem_wdata  (mem.wdata),
      .o_mem_wstrb  (mem.wstrb),
      .o_mem_wlast  (mem.wlast),
      .i_mem_bvalid (mem.bvalid),
      .o_mem_bready (mem.bready),
      .i_mem_bid    (mem.bid),
      .i_mem_bresp  (mem.bresp),
      .o_vid_tvalid (vid.tvalid),
      .i_vid_tready (vid.tready),
      .o_vid_tdata  (vid.tdata),
      .o_vid_tuser  (vid.tuser),
      .o_vid_tlast  (vid.tlast)
  );

  // Reset is held from time zero until the test takes over
  initial begin
    ctl.rst_n = 1'b0;
    ctl.test_mode = 1'b0;
  end

  // Watchdog
  longint unsigned max_cycles = 5_000_000;
  string test_name = "";

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    wait (ctl.cycle >= max_cycles);
    tb_error($sformatf("watchdog: %0d cycles", max_cycles));
    $display("TEST %s FAILED (%0d errors)", test_name, error_count);
    $fatal(1, "watchdog expired");
  end

  initial begin
    fst_env env;
    fst_test test;
    int unsigned seed = 1;

    $timeformat(-9, 1, " ns", 12);
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));

    env = new(ctl, csr, mem, vid);
    env.cadence_en = CADENCE_EN;
    env.bidir_en = BIDIR_EN;
    env.cmf_en = CMF_EN;
    fst_model_init(int'(CADENCE_EN), int'(BIDIR_EN), int'(CMF_EN), 3840, 2160);

    test = create_test(test_name, env);
    if (test == null) begin
      tb_error($sformatf("unknown test '%s'", test_name));
    end else begin
      tb_info($sformatf(
              "test %s, seed %0d, build %0d%0d%0d", test_name, seed, CADENCE_EN, BIDIR_EN, CMF_EN));
      test.run();
    end

    if (env.scoreboard.records == 0 && env.sink.unexpected_beat())
      tb_error("output beat waiting that no started frame accounts for");
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, error_count);
      $fatal(1, "test failed");
    end
  end
endmodule
