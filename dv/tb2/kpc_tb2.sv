// Two-die testbench

module kpc_tb2;
  import kpc_pkg::*;
  import kpc_tb2_pkg::*;

  localparam int unsigned HalfPeriodPs = 1250;
  localparam int unsigned NumDies = 2;

  logic clk = 1'b0;

  // Clock at 400 MHz
  always #(HalfPeriodPs) clk = ~clk;

  kpc_tb_if tif0 (.clk(clk));
  kpc_tb_if tif1 (.clk(clk));
  kpc_die_probe_if probe0 (.clk(clk));
  kpc_die_probe_if probe1 (.clk(clk));

  initial begin
    tif0.cycle = 0;
    tif1.cycle = 0;
  end

  always @(posedge clk) begin
    tif0.cycle <= tif0.cycle + 1;
    tif1.cycle <= tif1.cycle + 1;
  end

  kpc_top #(
      .Cfg(DieCfg)
  ) u_die0 (
      .clk_i           (clk),
      .rst_ni          (tif0.rst_n),
      .core_i          (tif0.core_in[DieCores-1:0]),
      .core_o          (tif0.core_out[DieCores-1:0]),
      .vr_req_o        (tif0.vr_req[DieDomains-1:0]),
      .vr_rsp_i        (tif0.vr_rsp[DieDomains-1:0]),
      .cg_req_o        (tif0.cg_req[DieDomains-1:0]),
      .cg_rsp_i        (tif0.cg_rsp[DieDomains-1:0]),
      .sensor_i        (tif0.sensor[DieSensors-1:0]),
      .prochot_ni      (tif0.prochot_n),
      .plat_pwr_limit_i(tif0.plat_pwr_limit),
      .plat_cur_limit_i(tif0.plat_cur_limit),
      .axi_req_i       (tif0.axi_req),
      .axi_rsp_o       (tif0.axi_rsp),
      .irq_o           (tif0.irq),
      .d2d_tx_req_o    (tif0.d2d_tx_req),
      .d2d_tx_rsp_i    (tif0.d2d_tx_rsp),
      .d2d_rx_i        (tif0.d2d_rx)
  );

  kpc_top #(
      .Cfg(DieCfg)
  ) u_die1 (
      .clk_i           (clk),
      .rst_ni          (tif1.rst_n),
      .core_i          (tif1.core_in[DieCores-1:0]),
      .core_o          (tif1.core_out[DieCores-1:0]),
      .vr_req_o        (tif1.vr_req[DieDomains-1:0]),
      .vr_rsp_i        (tif1.vr_rsp[DieDomains-1:0]),
      .cg_req_o        (tif1.cg_req[DieDomains-1:0]),
      .cg_rsp_i        (tif1.cg_rsp[DieDomains-1:0]),
      .sensor_i        (tif1.sensor[DieSensors-1:0]),
      .prochot_ni      (tif1.prochot_n),
      .plat_pwr_limit_i(tif1.plat_pwr_limit),
      .plat_cur_limit_i(tif1.plat_cur_limit),
      .axi_req_i       (tif1.axi_req),
      .axi_rsp_o       (tif1.axi_rsp),
      .irq_o           (tif1.irq),
      .d2d_tx_req_o    (tif1.d2d_tx_req),
      .d2d_tx_rsp_i    (tif1.d2d_tx_rsp),
      .d2d_rx_i        (tif1.d2d_rx)
  );

  // Tie the pins of the cores, domains and sensors the reduced dies do not have
  assign tif0.core_out[MaxCores-1:DieCores] = '0;
  assign tif1.core_out[MaxCores-1:DieCores] = '0;
  assign tif0.vr_req[MaxDomains-1:DieDomains] = '0;
  assign tif1.vr_req[MaxDomains-1:DieDomains] = '0;
  assign tif0.cg_req[MaxDomains-1:DieDomains] = '0;
  assign tif1.cg_req[MaxDomains-1:DieDomains] = '0;

  // Probe the allocator ports of each die
  assign probe0.rst_n          = u_die0.u_alloc.rst_ni;
  assign probe0.period         = u_die0.u_alloc.tick_i.period;
  assign probe0.cap_en         = u_die0.u_alloc.glob_i.cap_en;
  assign probe0.socket_limit   = u_die0.u_alloc.glob_i.socket_limit;
  assign probe0.plat_pwr_limit = u_die0.u_alloc.plat_pwr_limit_i;
  assign probe0.die_limit      = u_die0.u_alloc.die_limit_i;
  assign probe0.cut            = u_die0.u_alloc.cut_i;
  assign probe0.busy           = u_die0.u_alloc.busy_o;
  assign probe0.done           = u_die0.u_alloc.done_o;
  assign probe0.cut_done       = u_die0.u_alloc.cut_done_o;
  assign probe0.claim_guar     = u_die0.u_alloc.claim_guar_o;
  assign probe0.claim_total    = u_die0.u_alloc.claim_total_o;
  assign probe0.part_budget[DieParts-1:0] = u_die0.u_alloc.part_budget_o;
  assign probe0.part_budget[MaxParts-1:DieParts] = '0;

  assign probe1.rst_n          = u_die1.u_alloc.rst_ni;
  assign probe1.period         = u_die1.u_alloc.tick_i.period;
  assign probe1.cap_en         = u_die1.u_alloc.glob_i.cap_en;
  assign probe1.socket_limit   = u_die1.u_alloc.glob_i.socket_limit;
  assign probe1.plat_pwr_limit = u_die1.u_alloc.plat_pwr_limit_i;
  assign probe1.die_limit      = u_die1.u_alloc.die_limit_i;
  assign probe1.cut            = u_die1.u_alloc.cut_i;
  assign probe1.busy           = u_die1.u_alloc.busy_o;
  assign probe1.done           = u_die1.u_alloc.done_o;
  assign probe1.cut_done       = u_die1.u_alloc.cut_done_o;
  assign probe1.claim_guar     = u_die1.u_alloc.claim_guar_o;
  assign probe1.claim_total    = u_die1.u_alloc.claim_total_o;
  assign probe1.part_budget[DieParts-1:0] = u_die1.u_alloc.part_budget_o;
  assign probe1.part_budget[MaxParts-1:DieParts] = '0;

  kpc_tb2_env env;
  kpc_tb2_test_base test;
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;

  // Report the verdict and end the simulation
  function automatic void finish_test(bit timed_out);
    int unsigned errors;
    env.report();
    errors = env.errors();
    if (timed_out) $display("watchdog: %0d cycles reached", max_cycles);
    $display("%s seed %0d: %0d errors at cycle %0d", test_name, seed, errors, tif0.cycle);
    if (errors == 0 && !timed_out) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "d2d_standalone_test";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    $display("test %s seed %0d, watchdog %0d cycles", test_name, seed, max_cycles);

    env = new(tif0, tif1, probe0, probe1);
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
    if (tif0.cycle >= max_cycles) finish_test(1'b1);
  end
endmodule
