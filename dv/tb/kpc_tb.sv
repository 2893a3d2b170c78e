// Top-level testbench


module kpc_tb;
  import kpc_pkg::*;
  import kpc_env_pkg::*;

  localparam int unsigned HalfPeriodPs = 1250;

  logic clk = 1'b0;

  // Clock at 400 MHz
  always #(HalfPeriodPs) clk = ~clk;

  kpc_tb_if tif (.clk(clk));

  initial tif.cycle = 0;
  always @(posedge clk) tif.cycle <= tif.cycle + 1;

  kpc_top #(
      .Cfg(KpcDefaultCfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (tif.rst_n),
      .core_i          (tif.core_in),
      .core_o          (tif.core_out),
      .vr_req_o        (tif.vr_req),
      .vr_rsp_i        (tif.vr_rsp),
      .cg_req_o        (tif.cg_req),
      .cg_rsp_i        (tif.cg_rsp),
      .sensor_i        (tif.sensor),
      .prochot_ni      (tif.prochot_n),
      .plat_pwr_limit_i(tif.plat_pwr_limit),
      .plat_cur_limit_i(tif.plat_cur_limit),
      .axi_req_i       (tif.axi_req),
      .axi_rsp_o       (tif.axi_rsp),
      .irq_o           (tif.irq),
      .d2d_tx_req_o    (tif.d2d_tx_req),
      .d2d_tx_rsp_i    (tif.d2d_tx_rsp),
      .d2d_rx_i        (tif.d2d_rx)
  );

  // Standalone die: the sideband takes every message and the link stays down
  assign tif.d2d_tx_rsp = '{ready: 1'b1};
  assign tif.d2d_rx     = '{link_up: 1'b0, valid: 1'b0, msg: '0};

  kpc_env env;
  kpc_test_base test;
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;

  // Report the verdict and end the simulation
  function automatic void finish_test(bit timed_out);
    int unsigned errors;
    env.flush();
    env.report();
    errors = env.errors();
    if (timed_out) $display("watchdog: %0d cycles reached", max_cycles);
    $display("%s seed %0d: %0d errors at cycle %0d", test_name, seed, errors, tif.cycle);
    if (errors == 0 && !timed_out) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "kpc_smoke_test";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    $display("test %s seed %0d, watchdog %0d cycles", test_name, seed, max_cycles);

    env = new(tif);
    env.init_inputs();
    test = kpc_create_test(test_name, env);
    if (test == null) begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end

    fork
      env.run();
    join_none
    test.run();
    finish_test(1'b0);
  end

  // Watchdog
  always @(posedge clk) begin
    if (tif.cycle >= max_cycles) finish_test(1'b1);
  end
endmodule
