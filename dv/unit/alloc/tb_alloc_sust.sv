// Allocator behind the sustained current limit after reset

`timescale 1ns / 1ps

module tb_alloc_sust;
  import kpc_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;
  localparam int NP = Cfg.NumParts;
  localparam int NC = Cfg.NumCores;
  localparam int ND = Cfg.NumDomains;
  localparam int CPD = Cfg.CoresPerDomain;
  localparam int TimeoutCycles = 3000;

  // The tenants share the last domain, the last one converted after reset
  localparam int Dom = ND - 1;
  localparam int CoreA = Dom * CPD;
  localparam int CoreB = Dom * CPD + 2;

  // 20 A at 1.0 V is 20476 power units, 20 A at 0.5 V is 10238
  localparam int Limit20A = 1280;
  localparam int Limit40A = 2560;
  localparam int Code1V = 200;
  localparam int CodeHalfV = 100;
  localparam int Pwr20AAt1V = 20476;
  localparam int Pwr20AAtHalfV = 10238;
  localparam int CapMax = 5 * 1024;
  localparam int GuarPart = 4 * 1024;

  logic                clk;
  logic                rst_n;
  tick_t               tick;
  glob_regs_t          glob;
  part_regs_t [NP-1:0] part;
  part_idx_t  [NC-1:0] core_map;
  pwr_t                plat_limit;
  logic                avg_valid;
  pwr_core_t  [NC-1:0] core_avg;
  pwr_core_t  [NC-1:0] core_leak;
  cur_t       [ND-1:0] cur;
  cur_t       [ND-1:0] sust_limit;
  pwr_t       [ND-1:0] cap_min;
  pwr_t       [ND-1:0] cap_max;
  vcode_t     [ND-1:0] vcode;
  pwr_t       [ND-1:0] dom_cap;
  pwr_t       [ND-1:0] dom_sust_pwr;
  logic       [ND-1:0] sust_active;
  logic                busy;
  logic                done;
  pwr_t       [NP-1:0] part_budget;
  pwr_core_t  [NC-1:0] core_budget;
  logic                socket_oversub;
  logic       [ND-1:0] dom_oversub;
  logic                map_error;

  kpc_cur_lim_sust #(
      .Cfg(Cfg)
  ) u_sust (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .bucket_i        (1'b0),
      .cur_valid_i     (1'b0),
      .cur_i           (cur),
      .sust_window_i   (sust_window_t'(1)),
      .bucket_windows_i(time_t'(1)),
      .sust_limit_i    (sust_limit),
      .cap_min_i       (cap_min),
      .cap_max_i       (cap_max),
      .vcode_i         (vcode),
      .dom_cap_o       (dom_cap),
      .dom_sust_pwr_o  (dom_sust_pwr),
      .sust_active_o   (sust_active)
  );

  kpc_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .part_i          (part),
      .core_map_i      (core_map),
      .plat_pwr_limit_i(plat_limit),
      .avg_valid_i     (avg_valid),
      .core_avg_i      (core_avg),
      .dom_cap_i       (dom_cap),
      .dom_sust_pwr_i  (dom_sust_pwr),
      .core_leak_i     (core_leak),
      .die_limit_i     ('1),
      .cut_i           (1'b0),
      .busy_o          (busy),
      .done_o          (done),
      .cut_done_o      (),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error),
      .claim_guar_o    (),
      .claim_total_o   ()
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  int errors;
  int checks;
  int cycle;
  int sampled;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Inputs change at the falling edge, outputs of the cycle are read there too
  task automatic step();
    @(negedge clk);
    cycle++;
  endtask

  // Tenant A wants 40 W on two cores with 8 W guaranteed, tenant B its 8 W guarantee
  task automatic configure();
    glob = '0;
    glob.cap_en = 1'b1;
    glob.policy = PolicyFair;
    glob.parts_in_use = part_count_t'(3);
    glob.socket_limit = pwr_t'(300 * 1024);
    plat_limit = '1;
    part = '0;
    for (int p = 0; p < NP; p++) begin
      part[p].weight = part_weight_t'(1);
      part[p].cap = '1;
      part[p].rank = part_idx_t'(p);
    end
    part[0].demand = pwr_t'(40 * 1024);
    part[0].guarantee = pwr_t'(8 * 1024);
    part[1].demand = pwr_t'(8 * 1024);
    part[1].guarantee = pwr_t'(8 * 1024);
    part[2].demand = pwr_t'(40 * 1024);
    for (int c = 0; c < NC; c++) begin
      core_map[c]  = part_idx_t'(2);
      core_leak[c] = '0;
    end
    core_map[CoreA]   = part_idx_t'(0);
    core_map[CoreA+1] = part_idx_t'(0);
    core_map[CoreB]   = part_idx_t'(1);
    core_map[CoreB+1] = part_idx_t'(1);
    for (int d = 0; d < ND; d++) begin
      cur[d] = '0;
      sust_limit[d] = cur_t'(Limit20A);
      vcode[d] = vcode_t'(Code1V);
      cap_min[d] = '0;
      cap_max[d] = pwr_t'(CapMax);
    end
  endtask

  function automatic void load_averages();
    for (int c = 0; c < NC; c++) core_avg[c] = pwr_core_t'(2 * 1024);
    core_avg[CoreA]   = pwr_core_t'(20 * 1024);
    core_avg[CoreA+1] = pwr_core_t'(20 * 1024);
    core_avg[CoreB]   = pwr_core_t'(512);
    core_avg[CoreB+1] = pwr_core_t'(512);
  endfunction

  // Strobe in this cycle with the averages, then wait for done_o
  task automatic allocate(string name);
    int waited;
    tick.period = 1'b1;
    avg_valid   = 1'b1;
    load_averages();
    $display("progress: %s, strobe in cycle %0d, cap %0d, sustained power %0d", name, cycle,
             dom_cap[Dom], dom_sust_pwr[Dom]);
    step();
    sampled = int'(dom_sust_pwr[Dom]);
    tick.period = 1'b0;
    avg_valid = 1'b0;
    waited = 0;
    while (!done && waited < TimeoutCycles) begin
      step();
      waited++;
    end
    check(done == 1'b1, $sformatf("%s: no done_o within %0d cycles", name, TimeoutCycles));
    step();
  endtask

  // Budgets of the four cores of the tenants' domain
  task automatic expect_tenants(string name, int each, bit oversub);
    for (int k = 0; k < CPD; k++) begin
      check(int'(core_budget[CoreA+k]) == each, $sformatf(
            "%s: core %0d budget %0d, expected %0d", name, CoreA + k, core_budget[CoreA+k], each));
    end
    check(dom_oversub[Dom] == oversub, $sformatf(
          "%s: dom_oversub[%0d] %0b, expected %0b", name, Dom, dom_oversub[Dom], oversub));
  endtask

  // Reset, then the limit power of each domain from cycle d + 2 on
  task automatic first_allocation();
    $display("phase: first allocation after reset");
    @(negedge clk);
    rst_n = 1'b0;
    configure();
    tick = '0;
    avg_valid = 1'b0;
    core_avg = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    forever begin
      for (int d = 0; d < ND; d++) begin
        int want = (cycle >= d + 2) ? Pwr20AAt1V : 0;
        check(int'(dom_sust_pwr[d]) == want, $sformatf(
              "domain %0d sustained power %0d in cycle %0d after reset, expected %0d",
              d,
              dom_sust_pwr[d],
              cycle,
              want
              ));
      end
      if (cycle == ND) break;
      step();
    end

    // The strobe in cycle ND is the first whose sampling cycle sees every domain converted
    check(int'(dom_cap[Dom]) == CapMax, $sformatf(
          "cap %0d before the first bucket, expected %0d", dom_cap[Dom], CapMax));
    allocate("first allocation");
    check(sampled == Pwr20AAt1V, $sformatf(
          "sustained power %0d in cycle %0d, expected %0d", sampled, ND + 1, Pwr20AAt1V));
    expect_tenants("first allocation", GuarPart, 1'b0);
  endtask

  // Changes of the voltage and of the limit between two caps, strobed ND cycles later
  task automatic changes_between_caps();
    $display("phase: voltage and limit changes between caps");
    vcode[Dom] = vcode_t'(CodeHalfV);
    repeat (ND) step();
    allocate("voltage halved");
    check(int'(dom_cap[Dom]) == CapMax, "cap moved without a bucket");
    // 16 W of guarantees over 10238 units: level floor(10238 / 4) on each core
    expect_tenants("voltage halved", Pwr20AAtHalfV / 4, 1'b1);

    sust_limit[Dom] = cur_t'(Limit40A);
    repeat (ND) step();
    allocate("limit doubled");
    check(int'(dom_sust_pwr[Dom]) == Pwr20AAt1V, $sformatf(
          "sustained power %0d for 40 A at 0.5 V, expected %0d", dom_sust_pwr[Dom], Pwr20AAt1V));
    expect_tenants("limit doubled", GuarPart, 1'b0);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    configure();
    tick = '0;
    avg_valid = 1'b0;
    core_avg = '0;

    first_allocation();
    changes_between_caps();

    $display("alloc_sust: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "alloc_sust: %0d errors", errors);
    end
  end

endmodule
