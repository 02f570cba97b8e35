// Top-level testbench of ajk_osd_top.

`timescale 1ns / 1ps

module tb_osd;
  import ajk_osd_tb_pkg::*;

  parameter integer MAX_ROWS = 144;
  parameter integer MAX_COLS = 288;
  parameter integer MAX_SINGLES = 128;
  parameter integer MAX_LAMBDA = 16;

  logic clk = 0;

  always #0.87 clk = !clk;

  ajk_clk_if clk_if (.clk(clk));
  ajk_axil_if axil_if (
      .clk  (clk),
      .rst_n(clk_if.rst_n)
  );
  ajk_axis_if synd_if (
      .clk  (clk),
      .rst_n(clk_if.rst_n)
  );
  ajk_axis_if soft_if (
      .clk  (clk),
      .rst_n(clk_if.rst_n)
  );
  ajk_axis_if res_if (
      .clk  (clk),
      .rst_n(clk_if.rst_n)
  );

  // DUT
  ajk_osd_top #(
      .MAX_ROWS   (MAX_ROWS),
      .MAX_COLS   (MAX_COLS),
      .MAX_SINGLES(MAX_SINGLES),
      .MAX_LAMBDA (MAX_LAMBDA)
  ) dut (
      .clk               (clk),
      .rst_n             (clk_if.rst_n),
      .s_axil_awvalid    (axil_if.awvalid),
      .s_axil_awready    (axil_if.awready),
      .s_axil_awaddr     (axil_if.awaddr),
      .s_axil_awprot     (axil_if.awprot),
      .s_axil_wvalid     (axil_if.wvalid),
      .s_axil_wready     (axil_if.wready),
      .s_axil_wdata      (axil_if.wdata),
      .s_axil_wstrb      (axil_if.wstrb),
      .s_axil_bvalid     (axil_if.bvalid),
      .s_axil_bready     (axil_if.bready),
      .s_axil_bresp      (axil_if.bresp),
      .s_axil_arvalid    (axil_if.arvalid),
      .s_axil_arready    (axil_if.arready),
      .s_axil_araddr     (axil_if.araddr),
      .s_axil_arprot     (axil_if.arprot),
      .s_axil_rvalid     (axil_if.rvalid),
      .s_axil_rready     (axil_if.rready),
      .s_axil_rdata      (axil_if.rdata),
      .s_axil_rresp      (axil_if.rresp),
      .s_axis_synd_tvalid(synd_if.tvalid),
      .s_axis_synd_tready(synd_if.tready),
      .s_axis_synd_tdata (synd_if.tdata),
      .s_axis_synd_tuser (synd_if.tuser),
      .s_axis_synd_tlast (synd_if.tlast),
      .s_axis_soft_tvalid(soft_if.tvalid),
      .s_axis_soft_tready(soft_if.tready),
      .s_axis_soft_tdata (soft_if.tdata),
      .s_axis_soft_tuser (soft_if.tuser),
      .s_axis_soft_tlast (soft_if.tlast),
      .m_axis_res_tvalid (res_if.tvalid),
      .m_axis_res_tready (res_if.tready),
      .m_axis_res_tdata  (res_if.tdata),
      .m_axis_res_tuser  (res_if.tuser),
      .m_axis_res_tlast  (res_if.tlast)
  );

  // PORT RULES
  ajk_osd_tb_port_checker port_checker (
      .clk        (clk),
      .rst_n      (clk_if.rst_n),
      .awvalid    (axil_if.awvalid),
      .awready    (axil_if.awready),
      .wvalid     (axil_if.wvalid),
      .wready     (axil_if.wready),
      .bvalid     (axil_if.bvalid),
      .bready     (axil_if.bready),
      .bresp      (axil_if.bresp),
      .arvalid    (axil_if.arvalid),
      .arready    (axil_if.arready),
      .rvalid     (axil_if.rvalid),
      .rready     (axil_if.rready),
      .rdata      (axil_if.rdata),
      .rresp      (axil_if.rresp),
      .synd_tvalid(synd_if.tvalid),
      .synd_tready(synd_if.tready),
      .soft_tvalid(soft_if.tvalid),
      .soft_tready(soft_if.tready),
      .res_tvalid (res_if.tvalid),
      .res_tready (res_if.tready),
      .res_tdata  (res_if.tdata),
      .res_tuser  (res_if.tuser),
      .res_tlast  (res_if.tlast)
  );

  // TEST
  ajk_osd_env env;
  ajk_osd_test test;
  string test_name;
  longint unsigned watchdog_cycles;

  initial begin
    // rst_n falls before the first clock edge, so that the random start state never reaches
    // the ports.
    clk_if.rst_n = 1;
    #0.1 clk_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_access";
    env =
        new(clk_if, axil_if, synd_if, soft_if, res_if, MAX_ROWS, MAX_COLS, MAX_SINGLES, MAX_LAMBDA);
    test = ajk_osd_make_test(test_name, env);
    if (test == null) begin
      $error("unknown test %s", test_name);
      $finish;
    end
    watchdog_cycles = test.watchdog_cycles;
    $display("TEST %s, MAX_ROWS %0d, MAX_COLS %0d, MAX_SINGLES %0d, MAX_LAMBDA %0d", test_name,
             MAX_ROWS, MAX_COLS, MAX_SINGLES, MAX_LAMBDA);
    env.start();

    env.reset(4);
    test.body();
    env.wait_drained();
    env.wait_cycles(200);
    if (!env.sb.drained() || env.res_mon.hold)
      env.fail("results still outstanding at the end of the test");
    if (env.sb.empty() && !test.skip_final_counters) env.check_counters("at the end of the test");
    $display("%0d results checked: %0d decoded, %0d bypassed, %0d with an error code; %0d cycles",
             env.sb.finished.size(), env.sb.decoded_results,
             env.sb.finished.size() - env.sb.decoded_results - env.sb.error_results,
             env.sb.error_results, env.cycle());
    $display("decoded results: %0d chose a single, %0d a pair, %0d left a residual",
             env.sb.single_choices, env.sb.pair_choices, env.sb.unsolved_results);
    if (env.error_count() == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d errors", test_name, env.error_count());
    $finish;
  end

  // Assertions start after the first clock edge. A flop whose reset input already starts low
  // sees no reset edge in simulation, so it keeps its random start value until that edge, where
  // hardware would hold it in reset from the start.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (watchdog_cycles != 0 && clk_if.cycle > watchdog_cycles) begin
      $error("TEST FAILED %s: cycle watchdog at %0d cycles, %0d results outstanding", test_name,
             watchdog_cycles, env.sb.pending());
      $finish;
    end
  end

  // FUNCTIONAL COVERAGE
  // Built in a thread of its own, so that its objects take nothing from the test's random state.
  ajk_osd_coverage cov;
  initial begin
    wait (env != null);
    cov = new(env);
    cov.run();
  end
endmodule
