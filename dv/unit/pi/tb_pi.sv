// PI loop unit testbench

module tb_pi;
  import kpc_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;
  localparam int NC = Cfg.NumCores;
  localparam int ND = Cfg.NumDomains;
  localparam int NP = Cfg.NumParts;
  localparam int CPD = Cfg.CoresPerDomain;
  localparam int Latency = NC + 10 * NP + 2;
  localparam int WindowCycles = 40;
  localparam int PeriodWindows = 10;
  localparam int OutOne = 65536;

  logic clk;
  logic rst_n;
  tick_t tick;
  glob_regs_t glob;
  part_idx_t [NC-1:0] core_map;
  logic alloc_done;
  pwr_core_t [NC-1:0] core_budget;
  pwr_t [NP-1:0] part_avg;
  pwr_core_t [NC-1:0] core_est;
  logic [ND-1:0] dom_held;
  logic [ND-1:0] peak_thr;
  logic busy;
  logic ratio_valid;
  ratio_t [ND-1:0] dom_ratio;
  ratio_t [NP-1:0] part_ratio;
  disp_t [NC-1:0] guard_cap;

  kpc_pi #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .core_map_i   (core_map),
      .alloc_done_i (alloc_done),
      .core_budget_i(core_budget),
      .part_avg_i   (part_avg),
      .core_est_i   (core_est),
      .dom_held_i   (dom_held),
      .peak_thr_i   (peak_thr),
      .busy_o       (busy),
      .ratio_valid_o(ratio_valid),
      .dom_ratio_o  (dom_ratio),
      .part_ratio_o (part_ratio),
      .guard_cap_o  (guard_cap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Spec model of the loops
  class pi_model;
    longint integ[NP];
    int ratio[NP];
    int dom[ND];
    int windups;
    int held_down;
    int active_updates;

    function new();
      foreach (integ[p]) integ[p] = 0;
    endfunction

    static function longint clamp(longint x);
      if (x < 0) return 0;
      if (x > OutOne) return OutOne;
      return x;
    endfunction

    function void update(glob_regs_t g, part_idx_t map[NC], int budget[NC], int avg[NP],
                         bit hold_core[NC]);
      longint grant[NP];
      bit hold[NP];
      int span = (g.ceil_ratio > g.floor_ratio) ? g.ceil_ratio - g.floor_ratio : 0;
      foreach (grant[p]) begin
        grant[p] = 0;
        hold[p]  = 0;
      end
      for (int c = 0; c < NC; c++) begin
        grant[map[c]] += budget[c];
        if (hold_core[c]) hold[map[c]] = 1;
      end
      for (int p = 0; p < NP; p++) begin
        if (p >= g.parts_in_use) begin
          integ[p] = 0;
          ratio[p] = g.floor_ratio;
        end else begin
          longint e = grant[p] - avg[p];
          longint pt = (longint'(g.kp) * e) >>> g.gain_shift;
          longint dt = (longint'(g.ki) * e) >>> g.gain_shift;
          longint ic = clamp(integ[p] + dt);
          longint v = pt + ic;
          bit wound = v > OutOne && e > 0;
          longint u;
          if (wound && !hold[p] && ic != integ[p]) windups++;
          if (hold[p] && e < 0 && ic != integ[p]) held_down++;
          active_updates++;
          // Holds and windup stop only upward steps
          if (!((hold[p] || wound) && e > 0)) integ[p] = ic;
          u = clamp(pt + integ[p]);
          ratio[p] = g.floor_ratio + int'((u * span + 32768) >> 16);
        end
      end
      for (int d = 0; d < ND; d++) begin
        dom[d] = 0;
        for (int k = 0; k < CPD; k++) begin
          int c = d * CPD + k;
          int req = (map[c] < g.parts_in_use) ? ratio[map[c]] : g.floor_ratio;
          if (req > dom[d]) dom[d] = req;
        end
      end
    endfunction
  endclass

  pi_model model;
  int errors;
  int checks;
  int cycle;
  int period_count;
  int updates;
  int holds_seen;
  int guard_steps;
  int exp_cap[NC];
  bit dom_acc[ND];
  bit dom_snap[ND];
  bit guard_acc[NC];
  bit guard_snap[NC];
  int valid_due;
  int exp_dom[ND];
  int exp_part[NP];
  int err_sign[NP];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void expect_eq(int seen, int exp, string what);
    checks++;
    if (seen != exp) fail($sformatf("%s: seen %0d, expected %0d", what, seen, exp));
  endfunction

  // Random operands of one period
  task automatic randomize_period();
    glob.kp = 16'($urandom_range(40, 0));
    glob.ki = 16'($urandom_range(10, 0));
    glob.gain_shift = 5'($urandom_range(3, 0));
    if ($urandom_range(9, 0) == 0) begin
      glob.kp = 16'($urandom);
      glob.ki = 16'($urandom);
      glob.gain_shift = 5'($urandom_range(31, 0));
    end
    glob.floor_ratio = ratio_t'($urandom_range(12, 2));
    glob.ceil_ratio = ratio_t'($urandom_range(63, 8));
    glob.parts_in_use = 4'($urandom_range(NP, 1));
    glob.cap_en = $urandom_range(7, 0) != 0;
    glob.guard_en = $urandom_range(3, 0) != 0;
    glob.guard_margin = pwr_core_t'($urandom_range(2048, 0));
    for (int c = 0; c < NC; c++) begin
      if ($urandom_range(3, 0) == 0) core_map[c] = part_idx_t'($urandom_range(NP - 1, 0));
      core_budget[c] = pwr_core_t'($urandom_range(12000, 0));
    end
    // Keep most errors inside the linear range of the loops
    for (int p = 0; p < NP; p++) begin
      int grant = 0;
      int avg;
      for (int c = 0; c < NC; c++) if (core_map[c] == part_idx_t'(p)) grant += core_budget[c];
      if ($urandom_range(3, 0) == 0) err_sign[p] = -err_sign[p];
      avg = grant - err_sign[p] * $urandom_range(3000, 0);
      if (avg < 0 || $urandom_range(9, 0) == 0) avg = $urandom_range(80000, 0);
      part_avg[p] = pwr_t'(avg);
    end
  endtask


  // Budget drop under the guard: one partition of four cores falls from
  // 6 W to 1.8 W per core while each core leaks 2 W. The expected ratios
  // follow the loop rule with kp 8, ki 4, shift 0 and ratios 8 to 40.
  task automatic run_budget_drop();
    localparam int Periods = 20;
    int budget_w[Periods];
    int avg_w[Periods];
    int est_w[Periods];
    bit guard_on[Periods];
    int exp_ratio[Periods];
    int drop_checks;
    budget_w = '{6144, 6144, 6144, 1843, 1843, 1843, 1843, 1843, 1843, 1843,
                 1843, 1843, 1843, 1843, 1843, 1843, 1843, 1843, 1843, 1843};
    avg_w = '{20480, 20480, 20480, 8192, 8192, 8192, 8192, 8192, 8192, 8192,
              8192, 8192, 8192, 8192, 6000, 6000, 6000, 6000, 6000, 6000};
    est_w = '{5120, 5120, 5120, 2048, 2048, 2048, 2048, 2048, 2048, 2048,
              2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048};
    guard_on = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0};
    // Error -820 steps the integrator down by 3280 from 32768 to 0, held or not
    exp_ratio = '{32, 40, 40, 19, 18, 16, 14, 13, 11, 10, 8, 8, 8, 8, 13, 13, 13, 13, 16, 19};
    drop_checks = 0;
    $display("budget drop: %0d periods", Periods);

    // Restart from reset
    rst_n = 0;
    tick = '0;
    alloc_done = 0;
    dom_held = '0;
    peak_thr = '0;
    glob = '0;
    glob.cap_en = 1;
    glob.guard_en = 1;
    glob.guard_margin = 16'd100;
    glob.kp = 16'd8;
    glob.ki = 16'd4;
    glob.gain_shift = 5'd0;
    glob.floor_ratio = ratio_t'(8);
    glob.ceil_ratio = ratio_t'(40);
    glob.parts_in_use = 4'd1;
    for (int c = 0; c < NC; c++) core_map[c] = part_idx_t'(c / 4);
    core_budget = '0;
    core_est = '0;
    part_avg = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int k = 0; k < Periods; k++) begin
      glob.guard_en = guard_on[k];
      for (int c = 0; c < 4; c++) begin
        core_budget[c] = pwr_core_t'(budget_w[k]);
        core_est[c] = pwr_core_t'(est_w[k]);
      end
      part_avg[0] = pwr_t'(avg_w[k]);
      for (int t = 0; t < WindowCycles * PeriodWindows; t++) begin
        tick = '0;
        alloc_done = (t == 60);
        tick.window = (t % WindowCycles) == WindowCycles - 1;
        tick.period = t == WindowCycles * PeriodWindows - 1;
        @(negedge clk);

        // Check that guard_en low restores every cap without waiting for a window
        if (k == 16 && t == 0) begin
          for (int c = 0; c < NC; c++)
          expect_eq(guard_cap[c], 15, $sformatf("budget drop core %0d guard cap after guard_en low", c));
        end
        if (ratio_valid) begin
          expect_eq(part_ratio[0], exp_ratio[k], $sformatf("budget drop period %0d ratio", k));
          expect_eq(dom_ratio[0], exp_ratio[k], $sformatf("budget drop period %0d domain", k));
          expect_eq(dom_ratio[1], 8, $sformatf("budget drop period %0d idle domain", k));
          drop_checks++;
        end
      end
      // Guard steps down one per window to its minimum of 1
      if (k == 13 || k == 15) begin
        for (int c = 0; c < 4; c++) expect_eq(guard_cap[c], 1, "budget drop guard at minimum");
      end
    end
    alloc_done = 0;
    tick = '0;
    expect_eq(drop_checks, Periods, "budget drop updates");
    $display("budget drop: %0d updates checked", drop_checks);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test pi seed %0d", seed);
    model = new();
    rst_n = 0;
    glob = '0;
    tick = '0;
    alloc_done = 0;
    core_est = '0;
    dom_held = '0;
    peak_thr = '0;
    for (int c = 0; c < NC; c++) begin
      core_map[c] = part_idx_t'(c / 4);
      exp_cap[c] = 15;
      guard_acc[c] = 0;
      guard_snap[c] = 0;
    end
    for (int d = 0; d < ND; d++) begin
      dom_acc[d]  = 0;
      dom_snap[d] = 0;
    end
    valid_due = -1;
    for (int p = 0; p < NP; p++) err_sign[p] = 1;
    randomize_period();
    glob.cap_en = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Check reset values
    for (int c = 0; c < NC; c++) expect_eq(guard_cap[c], 15, "guard cap after reset");
    for (int d = 0; d < ND; d++) expect_eq(dom_ratio[d], Cfg.BootRatio, "domain ratio after reset");

    for (cycle = 0; cycle < 200 * WindowCycles * PeriodWindows; cycle++) begin
      int in_period;
      in_period = cycle % (WindowCycles * PeriodWindows);
      @(negedge clk);

      // Check the outputs of this cycle
      expect_eq(int'(ratio_valid), int'(valid_due == 0), "ratio_valid timing");
      expect_eq(int'(busy), int'(valid_due >= 0), "busy from the start through ratio_valid");
      if (ratio_valid && valid_due == 0) begin
        for (int d = 0; d < ND; d++)
        expect_eq(dom_ratio[d], exp_dom[d], $sformatf("dom %0d ratio", d));
        for (int p = 0; p < NP; p++)
        expect_eq(part_ratio[p], exp_part[p], $sformatf("part %0d ratio", p));
        updates++;
      end
      if (valid_due >= 0) valid_due--;
      for (int c = 0; c < NC; c++)
      expect_eq(guard_cap[c], exp_cap[c], $sformatf("core %0d guard cap", c));

      // Drive the next cycle
      tick = '0;
      alloc_done = 0;
      tick.window = (cycle % WindowCycles) == WindowCycles - 1;
      tick.period = in_period == WindowCycles * PeriodWindows - 1;
      if (dom_held != 0) begin
        if ($urandom_range(99, 0) == 0) dom_held = '0;
      end else if ($urandom_range(3999, 0) == 0) begin
        dom_held[$urandom_range(ND-1, 0)] = 1'b1;
      end
      if (peak_thr != 0) begin
        if ($urandom_range(99, 0) == 0) peak_thr = '0;
      end else if ($urandom_range(3999, 0) == 0) begin
        peak_thr[$urandom_range(ND-1, 0)] = 1'b1;
      end
      if (valid_due < 0 && in_period == 30) begin
        randomize_period();
      end
      if (valid_due < 0 && glob.cap_en && in_period == 60) begin
        part_idx_t map_arr[NC];
        int budget_arr[NC];
        int avg_arr[NP];
        bit hold_core[NC];
        alloc_done = 1;
        for (int c = 0; c < NC; c++) begin
          map_arr[c] = core_map[c];
          budget_arr[c] = core_budget[c];
          hold_core[c] = guard_snap[c] || dom_snap[c/CPD];
          if (hold_core[c]) holds_seen++;
        end
        for (int p = 0; p < NP; p++) avg_arr[p] = part_avg[p];
        model.update(glob, map_arr, budget_arr, avg_arr, hold_core);
        for (int d = 0; d < ND; d++) exp_dom[d] = model.dom[d];
        for (int p = 0; p < NP; p++) exp_part[p] = model.ratio[p];
        valid_due = Latency - 1;
      end
      // Keep most cores inside their budgets so that few loops are held
      for (int c = 0; c < NC; c++) begin
        int est;
        est = int'(core_budget[c]) - $urandom_range(int'(core_budget[c]) / 2, 0);
        if ($urandom_range(999, 0) == 0)
          est = int'(core_budget[c]) + int'(glob.guard_margin) + 1 + $urandom_range(2000, 0);
        if (est > 65535) est = 65535;
        core_est[c] = pwr_core_t'(est);
      end

      // Model the strobes driven for this cycle
      if (tick.period) begin
        for (int d = 0; d < ND; d++) begin
          dom_snap[d] = dom_acc[d] | dom_held[d] | peak_thr[d];
          dom_acc[d]  = 0;
        end
        for (int c = 0; c < NC; c++) begin
          guard_snap[c] = guard_acc[c] || exp_cap[c] != 15;
          guard_acc[c]  = 0;
        end
        if (!glob.cap_en && valid_due < 0) begin
          valid_due = 1;
          for (int d = 0; d < ND; d++) exp_dom[d] = glob.ceil_ratio;
          for (int p = 0; p < NP; p++) exp_part[p] = glob.ceil_ratio;
          foreach (model.integ[p]) model.integ[p] = 0;
        end
        period_count++;
      end else begin
        for (int d = 0; d < ND; d++) dom_acc[d] |= dom_held[d] | peak_thr[d];
        for (int c = 0; c < NC; c++) guard_acc[c] |= exp_cap[c] != 15;
      end
      for (int c = 0; c < NC; c++) begin
        if (!glob.guard_en) begin
          exp_cap[c] = 15;
        end else if (tick.window) begin
          if (int'(core_est[c]) > int'(core_budget[c]) + int'(glob.guard_margin)) begin
            if (exp_cap[c] > 1) exp_cap[c]--;
            guard_steps++;
          end else if (core_est[c] < core_budget[c]) begin
            if (exp_cap[c] < 15) exp_cap[c]++;
          end
        end
      end
      if (cycle % 20000 == 0)
        $display(
            "[%0d] progress: %0d updates, %0d checks, %0d errors", cycle, updates, checks, errors
        );
    end

    $display("summary: %0d periods, %0d updates, %0d core holds, %0d guard steps, %0d checks",
             period_count, updates, holds_seen, guard_steps, checks);
    $display("         %0d partition updates, %0d held by windup, %0d held steps down",
             model.active_updates, model.windups, model.held_down);

    // Run the directed budget drop
    run_budget_drop();

    if (errors == 0 && updates > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
