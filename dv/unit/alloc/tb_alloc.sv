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
  pwr_t                die_limit;
  logic                cut;
  logic                busy;
  logic                done;
  logic                cut_done;
  pwr_t       [NP-1:0] part_budget;
  pwr_core_t  [NC-1:0] core_budget;
  logic                socket_oversub;
  logic       [ND-1:0] dom_oversub;
  logic                map_error;
  pwr_t                claim_guar;
  pwr_t                claim_total;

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
      .die_limit_i     (die_limit),
      .cut_i           (cut),
      .busy_o          (busy),
      .done_o          (done),
      .cut_done_o      (cut_done),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error),
      .claim_guar_o    (claim_guar),
      .claim_total_o   (claim_total)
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
    die_limit  = pwr_t'(cs.die_limit);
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
    r.claim_guar = int'(claim_guar);
    r.claim_total = int'(claim_total);
    return r;
  endfunction

  // Run one allocation from its strobe to its done pulse and check the handshake
  task automatic run_case(alloc_case cs, output alloc_result r, input bit at_once = 1'b0,
                          input bit cut_at_strobe = 1'b0);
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
    cut = cut_at_strobe;
    if (cs.avg_delay == 0) begin
      avg_valid = 1'b1;
      load_averages(cs);
    end
    @(negedge clk);
    tick.period = 1'b0;
    cut = 1'b0;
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
      sb.check(!cut_done, $sformatf("%s: cut_done_o in a boundary allocation", cs.name));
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
        int'(part_budget[0]) == r.part_budget[0] && int'(core_budget[NC-1]) == r.core_budget[NC-1] &&
            int'(claim_guar) == r.claim_guar && int'(claim_total) == r.claim_total,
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
             !map_error && claim_guar == '0 && claim_total == '0 && !cut_done,
        $sformatf("%s: outputs not cleared by reset", cs.name));
    cs.name = $sformatf("after_reset_%0d", n);
    cs.avg_delay = 0;
    cs.stale_avg = 1'b0;
    rst_ni = 1'b1;
    run_case(cs, r, 1'b1);
    sb.compare(cs, r, 1'b0);
  endtask

  // Change the inputs that a cut must not read: caps, leakage, headroom and the averages
  function automatic void disturb_unread();
    for (int d = 0; d < ND; d++) begin
      dom_cap[d]  = pwr_t'($urandom_range(0, 100));
      dom_sust[d] = pwr_t'($urandom_range(0, 100));
    end
    for (int c = 0; c < NC; c++) core_leak[c] = pwr_core_t'($urandom);
    glob.headroom = 8'($urandom);
    scramble_averages();
  endfunction

  // Wait for the publish of a cut started in the cycle before, and check the handshake
  task automatic wait_cut(string name, output alloc_result r, input int drop_cycle = 0);
    int cycle;
    bit seen;
    cycle = 1;
    seen = 1'b0;
    r = null;
    while (!seen && cycle <= TimeoutCycles) begin
      // Offer averages that the cut must ignore
      avg_valid = (cycle == 5);
      if (drop_cycle > 0 && cycle == drop_cycle) glob.cap_en = 1'b0;
      sb.check(!done, $sformatf("%s: done_o in a cut", name));
      if (cut_done) begin
        seen = 1'b1;
        sb.check(!busy, $sformatf("%s: busy_o high together with cut_done_o", name));
        r = capture();
        r.cycles = cycle;
      end else begin
        sb.check(busy, $sformatf("%s: busy_o low %0d cycles after the cut", name, cycle));
      end
      @(negedge clk);
      cycle++;
    end
    avg_valid = 1'b0;
    sb.check(seen, $sformatf("%s: no cut_done_o within %0d cycles", name, TimeoutCycles));
    if (r == null) begin
      r = capture();
      r.cycles = TimeoutCycles + 1;
    end
    repeat (20) begin
      sb.check(!done && !cut_done && !busy, $sformatf(
               "%s: extra publish or busy_o after the cut", name));
      @(negedge clk);
    end
    sb.check(int'(part_budget[0]) == r.part_budget[0] && int'(claim_total) == r.claim_total,
             $sformatf("%s: outputs changed after cut_done_o", name));
    glob.cap_en = 1'b1;
  endtask

  // Cut on the claims of the last boundary allocation of cs with new platform and die limits,
  // and check it against the model of cs with only the limit changed
  task automatic run_cut(alloc_case cs, int plat, int die, string name, output alloc_result r,
                         input int drop_cycle = 0);
    alloc_case cut_cs;
    cut_cs = new cs;
    cut_cs.name = name;
    cut_cs.plat_limit = plat;
    cut_cs.die_limit = die;
    cut_cs.avg_delay = 10;
    @(negedge clk);
    disturb_unread();
    plat_limit = pwr_t'(plat);
    die_limit = pwr_t'(die);
    cut = 1'b1;
    @(negedge clk);
    cut = 1'b0;
    disturb_unread();
    wait_cut(name, r, drop_cycle);
    sb.compare(cut_cs, r, 1'b0);
    sb.cut_cases++;
  endtask

  // Draw a lower limit now and then a higher one
  function automatic int cut_limit(int limit);
    case (alloc_case::range(
        0, 4
    ))
      0: return PwrMax;
      1: return alloc_case::range(0, PwrMax);
      2: return alloc_case::range(0, 1024);
      default: return alloc_case::range(limit / 4, limit);
    endcase
  endfunction

  // A cut before the first boundary allocation, and one with capping disabled, start nothing
  task automatic test_cut_ignored_unpublished();
    @(negedge clk);
    cut = 1'b1;
    @(negedge clk);
    cut = 1'b0;
    repeat (1200) begin
      sb.check(!busy && !done && !cut_done, "cut_unpublished: a cut ran before any allocation");
      @(negedge clk);
    end
    sb.check(part_budget == '0 && claim_guar == '0 && claim_total == '0,
             "cut_unpublished: outputs changed");
  endtask

  task automatic test_cut_ignored();
    alloc_case   cs;
    alloc_result prior;
    cs = new("cut_ignored");
    cs.randomize_all();
    cs.drop_cap_en = 1'b0;
    run_and_compare(cs);
    prior = capture();

    // Capping disabled in the cut cycle
    @(negedge clk);
    glob.cap_en = 1'b0;
    plat_limit = '0;
    cut = 1'b1;
    @(negedge clk);
    cut = 1'b0;
    repeat (1200) begin
      sb.check(!busy && !done && !cut_done, "cut_ignored: a cut ran with capping disabled");
      @(negedge clk);
    end

    // A strobe that starts nothing leaves no claims for a cut
    tick.period = 1'b1;
    @(negedge clk);
    tick.period = 1'b0;
    glob.cap_en = 1'b1;
    @(negedge clk);
    cut = 1'b1;
    @(negedge clk);
    cut = 1'b0;
    repeat (1200) begin
      sb.check(!busy && !done && !cut_done,
               "cut_ignored: a cut ran after a strobe with capping off");
      @(negedge clk);
    end
    sb.check(int'(part_budget[0]) == prior.part_budget[0] && int'(claim_guar) == prior.claim_guar,
             "cut_ignored: outputs changed");
  endtask

  // A cut in the cycle of a period strobe gives way to the boundary allocation, which takes
  // the die limit of that cycle
  task automatic test_cut_at_strobe();
    alloc_case   cs;
    alloc_result r;
    cs = new("cut_at_strobe_first");
    cs.randomize_all();
    cs.drop_cap_en = 1'b0;
    run_and_compare(cs);
    cs.name = "cut_at_strobe";
    cs.die_limit = cut_limit(cs.socket_limit);
    cs.stale_avg = 1'b0;
    run_case(cs, r, 1'b0, 1'b1);
    sb.compare(cs, r, 1'b0);
  endtask

  // Cuts after boundary allocations with their own die limits, one of them in the cycle of
  // done_o and some with capping disabled while they run
  task automatic test_cut_random(int count);
    for (int n = 0; n < count; n++) begin
      alloc_case cs;
      alloc_result r;
      int cuts;
      cs = new($sformatf("cut_boundary_%0d", n));
      cs.randomize_all();
      cs.die_limit = (alloc_case::range(0, 2) == 0) ? PwrMax : cut_limit(cs.socket_limit);
      run_and_compare(cs);
      cuts = alloc_case::range(1, 3);
      for (int k = 0; k < cuts; k++) begin
        int drop;
        drop = (alloc_case::range(0, 5) == 0) ? alloc_case::range(1, 900) : 0;
        run_cut(cs, cut_limit(cs.plat_limit), cut_limit(cs.socket_limit), $sformatf(
                "cut_%0d_%0d", n, k), r, drop);
      end
      if ((n + 1) % 20 == 0) begin
        $display("alloc: %0d cut cases, %0d checks, %0d errors", n + 1, sb.checks, sb.errors);
      end
    end
  endtask

  // A cut in the cycle of done_o
  task automatic test_cut_at_done();
    alloc_case cs;
    alloc_case cut_cs;
    alloc_result r;
    int cycle;
    cs = new("cut_at_done");
    cs.randomize_all();
    cs.avg_delay = 0;
    cs.stale_avg = 1'b0;
    cs.drop_cap_en = 1'b0;
    cs.disturb = 1'b0;
    @(negedge clk);
    apply(cs);
    load_averages(cs);
    tick.period = 1'b1;
    avg_valid   = 1'b1;
    @(negedge clk);
    tick.period = 1'b0;
    avg_valid = 1'b0;
    cycle = 1;
    while (!done && cycle <= TimeoutCycles) begin
      @(negedge clk);
      cycle++;
    end
    r = capture();
    r.cycles = cycle;
    sb.compare(cs, r, 1'b0);
    cut_cs = new cs;
    cut_cs.name = "cut_in_done_cycle";
    cut_cs.plat_limit = cut_limit(cs.socket_limit);
    plat_limit = pwr_t'(cut_cs.plat_limit);
    cut = 1'b1;
    @(negedge clk);
    cut = 1'b0;
    disturb_unread();
    wait_cut(cut_cs.name, r);
    sb.compare(cut_cs, r, 1'b0);
    sb.cut_cases++;
  endtask

  // A cut takes as long as a boundary allocation whose averages come early
  task automatic test_cut_schedule();
    int expected[2];
    expected = '{WorstCycles, WorstCycles - 330};
    for (int n = 0; n < 2; n++) begin
      alloc_case   cs;
      alloc_result r;
      cs = new($sformatf("cut_schedule_%0d", n));
      cs.socket_limit = 100 * 1024;
      cs.headroom = 32;
      for (int c = 0; c < NC; c++) cs.core_avg[c] = 3 * 1024 + c;
      for (int p = 0; p < NP; p++) begin
        cs.demand[p] = 50 * 1024;
        cs.guarantee[p] = 20 * 1024;
        cs.weight[p] = p + 1;
      end
      cs.policy = n;
      run_and_compare(cs);
      run_cut(cs, 90 * 1024, 80 * 1024, $sformatf("cut_schedule_run_%0d", n), r);
      sb.check(r.cycles == expected[n], $sformatf(
               "%s: cut_done_o %0d cycles after the cut, schedule gives %0d",
               cs.name,
               r.cycles,
               expected[n]
               ));
    end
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
    die_limit = '1;
    cut = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    $display("alloc: cut before the first allocation");
    test_cut_ignored_unpublished();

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

    $display("alloc: cuts");
`ifndef ALLOC_REDUCED
    test_cut_schedule();
`endif
    test_cut_ignored();
    test_cut_at_strobe();
    test_cut_at_done();
    test_cut_random(60);
    $display("alloc: cuts done, %0d cut cases, %0d checks, %0d errors", sb.cut_cases, sb.checks,
             sb.errors);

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
