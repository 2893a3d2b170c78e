// Allocation results handed to the PI loops and the budget guard while the loops run

`ifndef IND_ALLOC_PI_BUSY_SVH
`define IND_ALLOC_PI_BUSY_SVH
`include "ind_pi_model.svh"

class ind_alloc_pi_busy extends ind_pi_base;
  localparam int unsigned PeriodWindows = 8;
  localparam int unsigned UpdateCyclesTop = MaxCores + 10 * MaxParts + 2;
  longint unsigned latency[$];

  function new(kpc_env env);
    super.new(env, "ind_alloc_pi_busy");
  endfunction

  virtual function void on_alloc(longint unsigned t);
    latency.push_back(t - period_cycle);
  endfunction

  // Large load swings, so that every allocation moves the budgets
  function void draw_loads();
    foreach (env.core[c]) set_direct(c, c, 0.2 + 2.0 * real'($urandom_range(0, 100)) / 100.0);
  endfunction

  // Demands and limit for the next boundary. The surplus claims never fit, so the latency stays.
  task automatic draw_demands();
    pwr_wr(RegSocketLimit, $urandom_range(30 * 1024, 50 * 1024));
    for (int q = 0; q < 4; q++) pwr_wr(part_addr(q, PartDemand), $urandom_range(15 * 1024, 30 * 1024));
  endtask

  // Window length in cycles; the period stays at PeriodWindows windows
  task automatic set_window(int unsigned window);
    pwr_wr(RegWindowCycles, window);
    pwr_wr(RegPeriodWindows, PeriodWindows);
    shadow_write(RegWindowCycles, window);
    shadow_write(RegPeriodWindows, PeriodWindows);
    env.evt_window = window;
    wait_timebase();
    progress($sformatf("windows of %0d cycles active from the strobe in cycle %0d", window, period_cycle));
  endtask

  // Register reads from just before done_o to past the publish
  task automatic reads_around(longint unsigned first, longint unsigned last);
    int unsigned n = 0;
    while (env.vif.cycle < first) @(posedge env.vif.clk);
    while (env.vif.cycle < last) begin
      logic [15:0] addr;
      logic [31:0] data;
      case (n % 4)
        0: addr = 16'(CoreBudgetBase + 4 * $urandom_range(0, MaxCores - 1));
        1: addr = part_addr($urandom_range(0, 3), PartBudget);
        2: addr = dom_addr($urandom_range(0, MaxDomains - 1), DomReqRatio);
        default: addr = part_addr($urandom_range(0, 3), PartRatio);
      endcase
      rd(addr, data);
      model.add_read(addr, data, env.axi.last_read.hs_cycle);
      n++;
    end
  endtask

  // Periods with reads around each done_o
  task automatic periods_with_reads(int unsigned n, longint unsigned x);
    repeat (n) begin
      longint unsigned s = next_strobe();
      while (env.vif.cycle < s + 1) @(posedge env.vif.clk);
      draw_loads();
      fork
        draw_demands();
      join_none
      reads_around(s + x - 8, s + x + UpdateCyclesTop + 8);
      progress($sformatf(
               "period of strobe %0d: guard windows at done_o %0d (%0d decisive), before it %0d (%0d), in the update %0d (%0d); %0d reads checked",
               s,
               model.windows_at_done,
               model.decisive_at_done,
               model.windows_before_done,
               model.decisive_before_done,
               model.windows_in_busy,
               model.decisive_in_busy,
               model.reads_checked
               ));
    end
  endtask

  // Allocation latency, the same over the last two allocations
  function longint unsigned steady_latency();
    int unsigned n = latency.size();
    if (n < 2 || latency[n-1] != latency[n-2]) return 0;
    return latency[n-1];
  endfunction

  virtual task run();
    longint unsigned x;
    progress("reset; four partitions of 8 cores, floors that fit and surplus claims that do not");
    ind_pi_start();
    review_timebase(20);
    direct_weights();
    for (int c = 8; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), c / 8);
    pwr_wr(RegMode, 32'h0000_0400);
    pwr_wr(RegSocketLimit, 48 * 1024);
    for (int q = 0; q < 4; q++) set_part(q, 30.0, 2.0, -1.0, q + 1);
    pwr_wr(RegKp, 1024);
    pwr_wr(RegKi, 512);
    pwr_wr(RegGainShift, 8);
    pwr_wr(RegGuardMargin, 32'h40);
    draw_loads();
    set_ctrl(1'b1, 1'b0, 1'b1);
    wait_timebase();
    wait_alloc();
    wait_alloc();
    x = steady_latency();
    progress($sformatf("allocation latency %0d cycles", x));
    if (x < 4000 / PeriodWindows + 2) begin
      error($sformatf("allocation latency %0d not steady or too short for the window plan", x));
      return;
    end

    progress("window strobes in the done_o cycle");
    set_window(int'(x));
    periods_with_reads(4, x);
    progress("window strobes one cycle before done_o");
    set_window(int'(x) - 1);
    periods_with_reads(4, x);
    progress("window strobes while the PI loops run");
    set_window(int'(x) + $urandom_range(1, UpdateCyclesTop - 1));
    periods_with_reads(4, x);
    env.wait_cycles(400);
    env.flush();

    progress($sformatf(
             "PI model: %0d cycles, %0d updates, %0d of them with other ratios on the budgets before, %0d reads (%0d with old and new values apart)",
             model.cycles,
             model.updates,
             model.decisive_updates,
             model.reads_checked,
             model.reads_decisive
             ));
    check(steady_latency() == x, $sformatf("allocation latency moved from %0d to %0d", x, steady_latency()));
    check(model.windows_at_done >= 3 && model.decisive_at_done >= 1, "no decisive guard window in the done_o cycle");
    check(model.windows_before_done >= 3 && model.decisive_before_done >= 1,
          "no decisive guard window in the cycle before done_o");
    check(model.windows_in_busy >= 3 && model.decisive_in_busy >= 1, "no decisive guard window during the update");
    check(model.decisive_updates >= 6, $sformatf(
          "only %0d updates tell the new budgets from the old", model.decisive_updates));
    check(model.reads_checked >= 200 && model.reads_decisive >= 20, "register reads around done_o too few");
    check(model.stimulus_errors == 0 && model.ambiguous_holds == 0 && model.unstable_updates == 0,
          "stimulus outside the model's cases");
    pwr_summary();
  endtask
endclass

`endif
