// Allocator unit testbench

`timescale 1ns / 1ps

module tb_alloc;
  import kpc_pkg::*;
  import alloc_tb_pkg::*;

  localparam int RandomCases = 300;
  localparam int TimeoutCycles = 3000;

  logic                clk;
  logic                rst_ni;
  tick_t               tick;
  glob_regs_t          glob;
  part_regs_t [NP-1:0] part;
  part_idx_t  [NC-1:0] core_map;
  pwr_t                plat_limit;
  logic                avg_valid;
  pwr_core_t  [NC-1:0] core_avg;
  pwr_t       [ND-1:0] dom_cap;
  pwr_t       [ND-1:0] dom_sust;
  pwr_core_t  [NC-1:0] core_leak;
  logic                busy;
  logic                done;
  pwr_t       [NP-1:0] part_budget;
  pwr_core_t  [NC-1:0] core_budget;
  logic                socket_oversub;
  logic       [ND-1:0] dom_oversub;
  logic                map_error;

  kpc_alloc #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .tick_i          (tick),
      .glob_i          (glob),
      .part_i          (part),
      .core_map_i      (core_map),
      .plat_pwr_limit_i(plat_limit),
      .avg_valid_i     (avg_valid),
      .core_avg_i      (core_avg),
      .dom_cap_i       (dom_cap),
      .dom_sust_pwr_i  (dom_sust),
      .core_leak_i     (core_leak),
      .busy_o          (busy),
      .done_o          (done),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  alloc_scoreboard sb;

  // Drive the active registers of one case
  function automatic void apply(alloc_case cs);
    glob       = cs.glob_pins();
    part       = cs.part_pins();
    core_map   = cs.core_map_pins();
    core_leak  = cs.core_leak_pins();
    dom_cap    = cs.dom_cap_pins();
    dom_sust   = cs.dom_sust_pins();
    plat_limit = pwr_t'(cs.plat_limit);
  endfunction

  // Fill the average inputs with values the allocator must not use
  function automatic void scramble_averages();
    for (int c = 0; c < NC; c++) core_avg[c] = pwr_core_t'($urandom);
  endfunction

  function automatic void load_averages(alloc_case cs);
    core_avg = cs.core_avg_pins();
  endfunction

  function automatic alloc_result capture();
    alloc_result r;
    r = new();
    for (int p = 0; p < NP; p++) r.part_budget[p] = int'(part_budget[p]);
    for (int c = 0; c < NC; c++) r.core_budget[c] = int'(core_budget[c]);
    for (int d = 0; d < ND; d++) r.dom_oversub[d] = dom_oversub[d];
    r.socket_oversub = socket_oversub;
    r.map_error = map_error;
    return r;
  endfunction

  // Run one allocation from its strobe to its done pulse and check the handshake
  task automatic run_case(alloc_case cs, output alloc_result r, input bit at_once = 1'b0);
    int cycle;
    bit seen_done;
    if (!at_once) @(negedge clk);
    apply(cs);
    scramble_averages();
    if (cs.stale_avg) begin
      avg_valid = 1'b1;
      @(negedge clk);
      avg_valid = 1'b0;
      repeat (3) @(negedge clk);
    end

    // Strobe, with the averages in the same cycle when the delay is 0
    tick.period = 1'b1;
    if (cs.avg_delay == 0) begin
      avg_valid = 1'b1;
      load_averages(cs);
    end
    @(negedge clk);
    tick.period = 1'b0;
    avg_valid = 1'b0;

    cycle = 1;
    seen_done = 1'b0;
    r = null;
    while (!seen_done && cycle <= TimeoutCycles) begin
      if (cs.avg_delay > 0 && cycle == cs.avg_delay) begin
        avg_valid = 1'b1;
        load_averages(cs);
      end else begin
        avg_valid = 1'b0;
      end
      // Core c's leakage is read in cycle S+1+c only
      if (cycle == NC + 1) begin
        for (int c = 0; c < NC; c++) core_leak[c] = pwr_core_t'($urandom);
      end
      if (cs.drop_cap_en && cycle == cs.drop_cycle) glob.cap_en = 1'b0;
      if (cs.disturb && cycle == cs.disturb_cycle) begin
        plat_limit = pwr_t'($urandom_range(0, 1000));
        for (int d = 0; d < ND; d++) begin
          dom_cap[d]  = pwr_t'($urandom_range(0, 100));
          dom_sust[d] = pwr_t'($urandom_range(0, 100));
        end
      end
      // Sample after the edge of this cycle
      if (done) begin
        seen_done = 1'b1;
        sb.check(!busy, $sformatf("%s: busy_o high together with done_o", cs.name));
        r = capture();
        r.cycles = cycle;
      end else begin
        sb.check(busy, $sformatf("%s: busy_o low %0d cycles after the strobe", cs.name, cycle));
      end
      @(negedge clk);
      cycle++;
    end
    avg_valid = 1'b0;
    sb.check(seen_done, $sformatf("%s: no done_o within %0d cycles", cs.name, TimeoutCycles));
    if (r == null) begin
      r = capture();
      r.cycles = TimeoutCycles + 1;
    end

    // Exactly one done pulse, outputs held afterwards
    repeat (20) begin
      sb.check(!done && !busy, $sformatf("%s: extra done_o or busy_o after the allocation", cs.name
               ));
      @(negedge clk);
    end
    sb.check(
        int'(part_budget[0]) == r.part_budget[0] && int'(core_budget[NC-1]) == r.core_budget[NC-1],
        $sformatf("%s: outputs changed after done_o", cs.name));
    glob.cap_en = 1'b1;
  endtask

  task automatic run_and_compare(alloc_case cs, bit exact_guar = 1'b0);
    alloc_result r;
    run_case(cs, r);
    sb.compare(cs, r, exact_guar);
  endtask

  // Guarantees that add up to exactly L, every partition demanding at least its guarantee
  task automatic test_exact_guarantees();
    for (int n = 0; n < 12; n++) begin
      alloc_case cs;
      int left;
      cs = new($sformatf("exact_guarantees_%0d", n));
      cs.randomize_all();
      cs.parts_in_use = NP;
      cs.policy = n % 3;
      cs.plat_limit = PwrMax;
      for (int c = 0; c < NC; c++) cs.core_map[c] = c % NP;
      left = cs.socket_limit;
      for (int p = 0; p < NP; p++) begin
        cs.guarantee[p] = (p == NP - 1) ? left : alloc_case::range(0, left / 2);
        left -= cs.guarantee[p];
        cs.demand[p] = (n % 2 == 0) ? cs.guarantee[p] :
            cs.guarantee[p] + alloc_case::range(0, 300000);
        cs.cap[p] = (cs.policy == 2) ? cs.guarantee[p] + alloc_case::range(0, 1000) : PwrMax;
      end
      run_and_compare(cs, 1'b1);
      sb.check(socket_oversub == 1'b0, $sformatf("%s: socket_oversub set", cs.name));
    end
  endtask

  // Hard cap with the guarantee bound below and the cap above
  task automatic test_hard_cap_floor();
    alloc_case cs;
    cs = new("hard_cap_floor");
    cs.policy = 2;
    cs.parts_in_use = 4;
    cs.socket_limit = 200 * 1024;
    for (int c = 0; c < NC; c++) begin
      cs.core_map[c] = c % 4;
      cs.core_avg[c] = 5 * 1024;
    end
    cs.guarantee[0] = 80 * 1024;
    cs.cap[0] = 80 * 1024;
    for (int p = 1; p < 4; p++) begin
      cs.guarantee[p] = 40 * 1024;
      cs.cap[p] = 120 * 1024;
    end
    for (int p = 0; p < 4; p++) cs.demand[p] = 150 * 1024;
    run_and_compare(cs);
    sb.check(int'(part_budget[0]) == 80 * 1024, $sformatf(
             "hard_cap_floor: partition 0 budget %0d, expected %0d", part_budget[0], 80 * 1024));
    for (int p = 1; p < 4; p++) begin
      sb.check(
          int'(part_budget[p]) == 40 * 1024, $sformatf(
          "hard_cap_floor: partition %0d budget %0d, expected %0d", p, part_budget[p], 40 * 1024));
    end
  endtask

  // A domain cap shared by a guaranteed tenant and a greedy one
  task automatic test_domain_guarantee();
    alloc_case cs;
    cs = new("domain_guarantee");
    cs.policy = 0;
    cs.parts_in_use = 3;
    cs.socket_limit = 300 * 1024;
    for (int c = 0; c < NC; c++) begin
      cs.core_map[c] = 2;
      cs.core_avg[c] = 2 * 1024;
    end
    cs.core_map[0] = 0;
    cs.core_map[1] = 0;
    cs.core_map[2] = 1;
    cs.core_map[3] = 1;
    cs.core_avg[0] = 6 * 1024;
    cs.core_avg[1] = 6 * 1024;
    cs.core_avg[2] = 15 * 1024;
    cs.core_avg[3] = 15 * 1024;
    cs.guarantee[0] = 12 * 1024;
    cs.demand[0] = 12 * 1024;
    cs.demand[1] = 30 * 1024;
    cs.demand[2] = 40 * 1024;
    cs.dom_cap[0] = 20 * 1024;
    run_and_compare(cs);
    sb.check(int'(core_budget[0]) + int'(core_budget[1]) == 12 * 1024, $sformatf(
             "domain_guarantee: guaranteed cores get %0d, expected %0d",
             int'(core_budget[0]) + int'(core_budget[1]),
             12 * 1024
             ));
    sb.check(int'(core_budget[2]) + int'(core_budget[3]) == 8 * 1024, $sformatf(
             "domain_guarantee: greedy cores get %0d, expected %0d",
             int'(core_budget[2]) + int'(core_budget[3]),
             8 * 1024
             ));
    sb.check(dom_oversub == '0, "domain_guarantee: dom_oversub set");
  endtask

  // Two tenants of one domain after the sustained allowance has fallen below their guarantees
  task automatic test_domain_sustained();
    for (int n = 0; n < 2; n++) begin
      alloc_case cs;
      int guar_part;
      int tenant_a;
      int tenant_b;
      cs = new($sformatf("domain_sustained_%0d", n));
      cs.policy = 0;
      cs.parts_in_use = 3;
      cs.socket_limit = 300 * 1024;
      for (int c = 0; c < NC; c++) begin
        cs.core_map[c] = 2;
        cs.core_avg[c] = 2 * 1024;
      end
      cs.core_map[0] = 0;
      cs.core_map[1] = 0;
      cs.core_map[2] = 1;
      cs.core_map[3] = 1;
      cs.core_avg[0] = 20 * 1024;
      cs.core_avg[1] = 20 * 1024;
      cs.core_avg[2] = 512;
      cs.core_avg[3] = 512;
      cs.guarantee[0] = 8 * 1024;
      cs.guarantee[1] = 8 * 1024;
      cs.demand[0] = 40 * 1024;
      cs.demand[1] = 8 * 1024;
      cs.demand[2] = 40 * 1024;
      cs.dom_cap[0] = 5 * 1024;
      cs.dom_sust[0] = (n == 0) ? 20 * 1024 : 12 * 1024;
      run_and_compare(cs);
      // Guaranteed parts are 4 W a core, kept whole within 20 W and cut to 3 W a core at 12 W
      guar_part = (n == 0) ? 4 * 1024 : 3 * 1024;
      tenant_a  = int'(core_budget[0]) + int'(core_budget[1]);
      tenant_b  = int'(core_budget[2]) + int'(core_budget[3]);
      sb.check(tenant_a == 2 * guar_part && tenant_b == 2 * guar_part, $sformatf(
               "%s: tenants get %0d and %0d, expected %0d each",
               cs.name,
               tenant_a,
               tenant_b,
               2 * guar_part
               ));
      sb.check(dom_oversub[0] == (n == 1), $sformatf(
               "%s: dom_oversub[0] %0b", cs.name, dom_oversub[0]));
    end
  endtask

  // Two cores of one domain at the top of the core budget range, for each row of the cap rule
  task automatic test_domain_top_range();
    // Expect mu = 8 over the surplus parts with 17 left under C, then Q kept whole between C
    // and S, then mu = 48661 over the guaranteed parts above S
    int cap[3] = '{65448, 65000, 60000};
    int sust[3] = '{65518, 65518, 65000};
    int expect0[3] = '{49100, 49092, 48661};
    int expect1[3] = '{16347, 16339, 16339};
    for (int n = 0; n < 3; n++) begin
      alloc_case cs;
      cs = new($sformatf("domain_top_range_%0d", n));
      cs.policy = 0;
      cs.parts_in_use = NP;
      for (int c = 0; c < NC; c++) cs.core_map[c] = 1;
      cs.core_map[0] = 0;
      cs.core_avg[0] = CoreMax;
      cs.core_avg[1] = CoreMax;
      cs.guarantee[0] = 49092;
      cs.guarantee[1] = 16339;
      cs.demand[0] = CoreMax;
      cs.demand[1] = CoreMax;
      cs.dom_cap[0] = cap[n];
      cs.dom_sust[0] = sust[n];
      run_and_compare(cs);
      // Guaranteed parts 49092 and 16339, totals 65535 each
      sb.check(
          int'(core_budget[0]) == expect0[n] && int'(core_budget[1]) == expect1[n] &&
                   core_budget[2] == '0 && core_budget[3] == '0,
          $sformatf(
          "%s: core budgets %0d %0d %0d %0d, expected %0d %0d 0 0",
          cs.name,
          core_budget[0],
          core_budget[1],
          core_budget[2],
          core_budget[3],
          expect0[n],
          expect1[n]
          ));
      sb.check(dom_oversub[0] == (n == 2), $sformatf(
               "%s: dom_oversub[0] %0b", cs.name, dom_oversub[0]));
    end
  endtask

  // Guarantees alone above a domain cap
  task automatic test_domain_oversub();
    alloc_case cs;
    cs = new("domain_oversub");
    cs.parts_in_use = 2;
    cs.socket_limit = 300 * 1024;
    for (int c = 0; c < NC; c++) begin
      cs.core_map[c] = c % 2;
      cs.core_avg[c] = 4 * 1024;
    end
    cs.guarantee[0] = 100 * 1024;
    cs.guarantee[1] = 100 * 1024;
    cs.demand[0] = 100 * 1024;
    cs.demand[1] = 100 * 1024;
    cs.dom_cap[3] = 10 * 1024;
    cs.dom_sust[3] = 10 * 1024;
    run_and_compare(cs);
    sb.check(dom_oversub == 8'b0000_1000, $sformatf("domain_oversub: dom_oversub %b", dom_oversub));
  endtask

  // Floor claims spread over the whole 24-bit range against a small limit
  task automatic test_floor_extremes();
    for (int n = 0; n < 16; n++) begin
      alloc_case cs;
      cs = new($sformatf("floor_extremes_%0d", n));
      cs.randomize_all();
      cs.socket_limit = alloc_case::range(5 * 1024, 40 * 1024);
      cs.plat_limit   = PwrMax;
      for (int p = 0; p < NP; p++) begin
        case (alloc_case::range(
            0, 3
        ))
          0: cs.guarantee[p] = alloc_case::range(0, 100);
          1: cs.guarantee[p] = alloc_case::range(1000, 100000);
          2: cs.guarantee[p] = alloc_case::range(PwrMax - 1000, PwrMax);
          default: cs.guarantee[p] = alloc_case::range(0, PwrMax);
        endcase
        cs.demand[p] = (alloc_case::range(0, 1) == 0) ? PwrMax : cs.guarantee[p];
      end
      run_and_compare(cs);
    end
  endtask

  // Idle partitions whose cores leak, and cores outside the partitions in use
  task automatic test_idle_leakage();
    for (int n = 0; n < 2; n++) begin
      alloc_case cs;
      int limit;
      int unmapped;
      int total;
      cs = new($sformatf("idle_leakage_%0d", n));
      cs.parts_in_use = (n == 0) ? NP : 4;
      cs.socket_limit = 200 * 1024;
      limit = cs.socket_limit;
      unmapped = 0;
      for (int c = 0; c < NC; c++) begin
        if (c < 8) begin
          cs.core_map[c]  = 0;
          cs.core_avg[c]  = 1024;
          cs.core_leak[c] = 1024;
        end else if (n == 1 && c >= 24) begin
          cs.core_map[c]  = 6;
          cs.core_avg[c]  = 2 * 1024;
          cs.core_leak[c] = 1024;
          unmapped += cs.core_avg[c];
        end else begin
          cs.core_map[c]  = 1 + c % (cs.parts_in_use - 1);
          cs.core_avg[c]  = 10 * 1024;
          cs.core_leak[c] = 512;
        end
      end
      for (int p = 1; p < NP; p++) cs.demand[p] = 300 * 1024;
      run_and_compare(cs);
      // The idle partition keeps its 8 W of leakage and the rest goes to the others
      total = 0;
      for (int p = 0; p < NP; p++) total += int'(part_budget[p]);
      sb.check(int'(part_budget[0]) == 8 * 1024, $sformatf(
               "%s: idle partition budget %0d, expected its leakage %0d",
               cs.name,
               part_budget[0],
               8 * 1024
               ));
      sb.check(total <= limit - unmapped && total >= limit - unmapped - limit / 4096 - 8, $sformatf(
               "%s: partition budgets sum to %0d, expected L less unmapped power, %0d",
               cs.name,
               total,
               limit - unmapped
               ));
    end
  endtask

  // Map entries naming partitions that a reduced build does not have
  task automatic test_missing_partition();
    for (int n = 0; n < 2; n++) begin
      alloc_case cs;
      cs = new($sformatf("missing_partition_%0d", n));
      cs.parts_in_use = (n == 0) ? NP : MaxParts;
      cs.socket_limit = 100 * 1024;
      for (int p = 0; p < NP; p++) begin
        cs.demand[p] = 20 * 1024;
        cs.guarantee[p] = 5 * 1024;
      end
      for (int c = 0; c < NC; c++) begin
        cs.core_map[c] = (c < NC / 2) ? c % NP : NP + c % (MaxParts - NP);
        cs.core_avg[c] = 4 * 1024;
      end
      run_and_compare(cs);
      sb.check(map_error == 1'b1, $sformatf("%s: map_error_o clear", cs.name));
      for (int c = NC / 2; c < NC; c++) begin
        sb.check(core_budget[c] == '0, $sformatf(
                 "%s: core %0d mapped to missing partition %0d has budget %0d",
                 cs.name,
                 c,
                 cs.core_map[c],
                 core_budget[c]
                 ));
      end
    end
  endtask

  // Cycle counts of the stated schedule
  task automatic test_schedule();
    int expected[4];
    string names[4];
    // Strict priority replaces the 340-cycle surplus search by 10 cycles of serial grants.
    // Claims that fit end the floor phase before the averages at cycle 10 are in, and the
    // surplus claims then fit too.
    expected = '{WorstCycles, WorstCycles - 330, 800 + LateAvgCycles, 10 + LateAvgCycles - 312};
    names = '{"schedule_search", "schedule_strict", "schedule_late_avg", "schedule_fit"};
    for (int n = 0; n < 4; n++) begin
      alloc_case   cs;
      alloc_result r;
      cs = new(names[n]);
      cs.socket_limit = 100 * 1024;
      cs.headroom = 32;
      for (int c = 0; c < NC; c++) cs.core_avg[c] = 3 * 1024 + c;
      for (int p = 0; p < NP; p++) begin
        cs.demand[p] = (n == 3) ? 5 * 1024 : 50 * 1024;
        cs.guarantee[p] = (n == 3) ? 1024 : 20 * 1024;
        cs.weight[p] = p + 1;
      end
      cs.policy = (n == 1) ? 1 : 0;
      cs.avg_delay = (n == 2) ? 800 : 10;
      run_case(cs, r);
      sb.compare(cs, r, 1'b0);
      sb.check(
          r.cycles == expected[n], $sformatf(
          "%s: done %0d cycles after the strobe, schedule gives %0d", cs.name, r.cycles, expected[n]
          ));
    end
  endtask

  // A strobe with capping disabled starts nothing
  task automatic test_cap_disabled();
    alloc_result prior;
    prior = capture();
    @(negedge clk);
    glob.cap_en = 1'b0;
    tick.period = 1'b1;
    @(negedge clk);
    tick.period = 1'b0;
    repeat (200) begin
      sb.check(!busy && !done, "cap_disabled: allocation started with cap_en 0");
      @(negedge clk);
    end
    sb.check(int'(part_budget[0]) == prior.part_budget[0] && socket_oversub == prior.socket_oversub,
             "cap_disabled: outputs changed");
    glob.cap_en = 1'b1;
  endtask

  // Reset in the middle of an allocation, then a strobe in the first cycle after it
  task automatic test_reset_mid_run(int n);
    alloc_case cs;
    alloc_result r;
    int stop;
    cs = new($sformatf("reset_mid_run_%0d", n));
    cs.randomize_all();
    cs.stale_avg = 1'b0;
    cs.drop_cap_en = 1'b0;
    cs.disturb = 1'b0;
    stop = alloc_case::range(2, 900);
    @(negedge clk);
    apply(cs);
    load_averages(cs);
    tick.period = 1'b1;
    avg_valid   = 1'b1;
    @(negedge clk);
    tick.period = 1'b0;
    avg_valid   = 1'b0;
    repeat (stop) @(negedge clk);
    rst_ni = 1'b0;
    @(negedge clk);
    sb.check(!busy && !done, $sformatf("%s: busy_o or done_o during reset", cs.name));
    sb.check(
        part_budget == '0 && core_budget == '0 && !socket_oversub && dom_oversub == '0 &&
             !map_error,
        $sformatf("%s: outputs not cleared by reset", cs.name));
    cs.name = $sformatf("after_reset_%0d", n);
    cs.avg_delay = 0;
    cs.stale_avg = 1'b0;
    rst_ni = 1'b1;
    run_case(cs, r, 1'b1);
    sb.compare(cs, r, 1'b0);
  endtask

  initial begin
    int seed;
    sb = new();
    rst_ni = 1'b0;
    tick = '0;
    glob = '0;
    part = '0;
    core_map = '0;
    plat_limit = '0;
    avg_valid = 1'b0;
    core_avg = '0;
    dom_cap = '0;
    dom_sust = '0;
    core_leak = '0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    $display("alloc: directed cases, %0d partitions, %0d cores", NP, NC);
    test_exact_guarantees();
    test_domain_top_range();
`ifndef ALLOC_REDUCED
    test_hard_cap_floor();
    test_domain_guarantee();
    test_domain_oversub();
    test_domain_sustained();
    test_idle_leakage();
    test_schedule();
`else
    test_missing_partition();
`endif
    test_floor_extremes();
    test_cap_disabled();
    for (int n = 0; n < 4; n++) test_reset_mid_run(n);
    $display("alloc: directed done, %0d checks, %0d errors", sb.checks, sb.errors);

    $display("alloc: %0d random cases", RandomCases);
    for (int n = 0; n < RandomCases; n++) begin
      alloc_case cs;
      cs = new($sformatf("random_%0d", n));
      cs.randomize_all();
      run_and_compare(cs);
      if ((n + 1) % 50 == 0) begin
        $display(
            "alloc: %0d random cases, %0d checks, %0d errors, worst error %0.5f of L, worst %0d cycles",
            n + 1, sb.checks, sb.errors, sb.worst_err_frac, sb.worst_cycles);
      end
    end

    sb.check_coverage();
    $display("alloc: %0d cases, %0d checks, %0d errors", sb.cases, sb.checks, sb.errors);
    $display("alloc: worst partition error %0.6f of L, worst %0d cycles from strobe to done",
             sb.worst_err_frac, sb.worst_cycles);
    if (sb.errors == 0 && sb.checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "alloc: %0d errors", sb.errors);
    end
  end

endmodule
