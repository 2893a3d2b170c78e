// Timebase writes placed against the period strobe

class ind_tb_double_write extends kpc_test_base;
  localparam int unsigned LoadLead = 28;
  localparam int unsigned WriteGap = 5;
  localparam int unsigned MaxTickErrors = 10;
  localparam logic [31:0] StatusIdle = 32'h20;
  localparam logic [31:0] StatusPending = 32'h40;
  localparam logic [31:0] StatusPiBusy = 32'h02;

  virtual kpc_pwr_probe_if p;

  // Strobes seen at the probe, by cycle
  bit window_at[longint unsigned];
  bit period_at[longint unsigned];

  // Expected timebase, strobes counted from the anchor cycle
  longint unsigned anchor = 0;
  int unsigned act_window = 400, act_period = 100;
  int unsigned pend_window = 400, pend_period = 100;
  longint unsigned ticks_checked_to = 0;
  int unsigned tick_errors = 0;
  longint unsigned windows_checked = 0, periods_checked = 0;
  int unsigned restarts = 0;
  string results[$];

  function new(kpc_env env);
    super.new(env, "ind_tb_double_write");
  endfunction

  // Reciprocal as PERIOD_RECIP defines it
  static function int unsigned recip(int unsigned windows);
    return (1 << 24) / windows;
  endfunction

  function longint unsigned period_len();
    return longint'(act_window) * longint'(act_period);
  endfunction

  // Cycle number counted from the first cycle after reset
  function longint unsigned rel(longint unsigned cycle);
    return cycle - env.release_cycle;
  endfunction

  task automatic record_ticks();
    forever begin
      @(posedge env.vif.clk);
      if (p.tick.window === 1'b1) window_at[env.vif.cycle] = 1'b1;
      if (p.tick.period === 1'b1) period_at[env.vif.cycle] = 1'b1;
    end
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (env.vif.cycle < cycle) @(negedge env.vif.clk);
  endtask

  // Compare the probe's strobes with the expected timebase up to a cycle
  function void check_ticks(longint unsigned upto);
    longint unsigned len = period_len();
    for (longint unsigned c = ticks_checked_to + 1; c <= upto; c++) begin
      bit win = ((c - anchor) % act_window) == 0;
      bit per = ((c - anchor) % len) == 0;
      bit got_win = window_at.exists(c);
      bit got_per = period_at.exists(c);
      if (win) windows_checked++;
      if (per) periods_checked++;
      checks++;
      if (got_win != win || got_per != per) begin
        tick_errors++;
        if (tick_errors <= MaxTickErrors)
          error($sformatf(
                "cycle %0d (%0d after reset): window strobe %0b period strobe %0b, expected %0b %0b (window %0d, period %0d windows, counted from cycle %0d)",
                c, rel(c), got_win, got_per, win, per, act_window, act_period, rel(anchor)));
        else errors++;
      end
    end
    if (upto > ticks_checked_to) ticks_checked_to = upto;
  endfunction

  // First expected period strobe after a cycle
  function longint unsigned next_strobe(longint unsigned after);
    longint unsigned len = period_len();
    return anchor + ((after - anchor) / len + 1) * len;
  endfunction

  // The group loads at the end of the strobe cycle
  function void load_at(longint unsigned strobe);
    check_ticks(strobe);
    anchor = strobe;
    act_window = pend_window;
    act_period = pend_period;
    env.evt_window = act_window;
  endfunction

  // Reset and count from the reset timebase again
  task automatic restart();
    start();
    anchor = env.release_cycle - 1;
    ticks_checked_to = anchor;
    act_window = 400;
    act_period = 100;
    pend_window = 400;
    pend_period = 100;
    env.evt_window = 400;
  endtask

  task automatic read_placed(longint unsigned cycle0, logic [15:0] addr, output logic [31:0] data);
    axi_access_t acc;
    env.axi.read_at(cycle0, addr, acc);
    check(acc.status == AxiOkay && acc.hs_cycle == cycle0, $sformatf(
          "read 0x%04h planned for cycle %0d: %s with AR in cycle %0d", addr, cycle0,
          env.axi.status_name(acc.status), acc.hs_cycle));
    data = acc.data;
  endtask

  // Register reads around one strobe, each placed by cycle. STATUS is sampled
  // two cycles before and two cycles after the strobe, and the second read
  // falls in the ceiling publish, so PI_BUSY is 1 there with capping off.
  task automatic reads_around(longint unsigned strobe, int unsigned recip_before, int unsigned recip_after,
                              bit pending_after, output string figures);
    logic [31:0] recip0, status0, status1, recip1;
    logic [31:0] expect1;
    expect1 = StatusIdle | StatusPiBusy | (pending_after ? StatusPending : 32'h0);
    read_placed(strobe - 8, RegPeriodRecip, recip0);
    read_placed(strobe - 3, RegStatus, status0);
    read_placed(strobe + 1, RegStatus, status1);
    read_placed(strobe + 5, RegPeriodRecip, recip1);
    check(recip0 == recip_before, $sformatf(
          "PERIOD_RECIP %0d before the strobe in cycle %0d, expected %0d", recip0, rel(strobe), recip_before));
    check(status0 == (StatusIdle | StatusPending), $sformatf(
          "STATUS 0x%02h two cycles before the strobe in cycle %0d, expected 0x%02h", status0, rel(strobe),
          StatusIdle | StatusPending));
    check(status1 == expect1, $sformatf(
          "STATUS 0x%02h two cycles after the strobe in cycle %0d, expected 0x%02h (TB_PENDING %0b)", status1,
          rel(strobe), expect1, pending_after));
    check(recip1 == recip_after, $sformatf(
          "PERIOD_RECIP %0d after the strobe in cycle %0d, expected %0d", recip1, rel(strobe), recip_after));
    figures = $sformatf("PERIOD_RECIP %0d, STATUS 0x%02h, strobe, STATUS 0x%02h, PERIOD_RECIP %0d", recip0,
                        status0, status1, recip1);
  endtask

  // One case: n timebase writes WriteGap cycles apart, the last one's cycle 2
  // lead cycles before a period strobe
  task automatic run_case(string what, int unsigned n, logic [15:0] addr[2], int unsigned value[2],
                          int unsigned lead);
    int unsigned errors0 = errors;
    bit loads = lead >= LoadLead;
    longint unsigned strobe, load_strobe;
    int unsigned recip_old = recip(act_period);
    int unsigned recip_new;
    string figures, later, verdict;

    // Pick the strobe and the pending values
    tick_errors = 0;
    strobe = next_strobe(env.vif.cycle + lead + WriteGap * n + 40);
    for (int i = 0; i < int'(n); i++) begin
      if (addr[i] == RegWindowCycles) pend_window = value[i];
      else pend_period = value[i];
    end
    recip_new = recip(pend_period);
    progress($sformatf(
             "%s: window %0d, period %0d windows, the last write's cycle 2 %0d cycles before the strobe in cycle %0d after reset",
             what, pend_window, pend_period, lead, rel(strobe)));

    // Place the writes and the reads
    fork
      begin
        for (int i = 0; i < int'(n); i++) begin
          axi_access_t acc;
          longint unsigned cycle2 = strobe - lead - WriteGap * (n - 1 - i);
          env.axi.write_at(cycle2 - 2, addr[i], value[i], acc);
          check(acc.status == AxiOkay && acc.hs_cycle == cycle2 - 2, $sformatf(
                "write 0x%04h = %0d planned with cycle 2 in cycle %0d: %s with cycle 0 in cycle %0d", addr[i],
                value[i], rel(cycle2), env.axi.status_name(acc.status), rel(acc.hs_cycle)));
          progress($sformatf("write 0x%04h = %0d, cycle 2 in cycle %0d after reset, B in cycle %0d", addr[i],
                             value[i], rel(acc.hs_cycle + 2), rel(acc.done_cycle)));
        end
      end
      reads_around(strobe, recip_old, loads ? recip_new : recip_old, !loads, figures);
    join
    progress($sformatf("around the strobe in cycle %0d: %s", rel(strobe), figures));

    // A pending group loads at the next strobe of the old timebase
    if (loads) begin
      load_strobe = strobe;
    end else begin
      wait_until(strobe + 2);
      check_ticks(strobe);
      load_strobe = next_strobe(strobe);
      progress($sformatf("group pending through the strobe, expected to load at the strobe in cycle %0d",
                         rel(load_strobe)));
      reads_around(load_strobe, recip_old, recip_new, 1'b0, later);
      progress($sformatf("around the strobe in cycle %0d: %s", rel(load_strobe), later));
      figures = {figures, "; then ", later};
    end
    wait_until(load_strobe + 2);
    load_at(load_strobe);

    // The first windows run on the new timebase from the cycle after the strobe
    wait_until(load_strobe + 2 * act_window + 2);
    check_ticks(load_strobe + 2 * act_window);
    progress($sformatf("probe strobes checked for timebase %0d x %0d from cycle %0d, windows due in cycles %0d and %0d",
                       act_window, act_period, rel(load_strobe + 1), rel(load_strobe + act_window),
                       rel(load_strobe + 2 * act_window)));
    if (errors == errors0) verdict = "as expected";
    else verdict = "MISMATCH";
    results.push_back($sformatf("%s, lead %0d: strobe %0d, load expected at %0d, %s: %s", what, lead, rel(strobe),
                                rel(load_strobe), verdict, figures));

    // Count the next case from a fresh reset if this one went wrong
    if (errors != errors0) begin
      progress("mismatch in this case, so the block is reset and the next case starts from the reset timebase");
      restarts++;
      restart();
    end
  endtask

  virtual task run();
    longint unsigned first;
    p = kpc_ref_pkg::probe;
    if (p == null) begin
      error("power-path probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    fork
      record_ticks();
    join_none
    progress("reset, capping and DVFS off");
    restart();

    // First period at the reset timebase
    first = next_strobe(env.vif.cycle);
    progress($sformatf("first period strobe expected in cycle %0d after reset", rel(first)));
    wait_until(first + 2);
    check_ticks(first);

    run_case("two writes at the reset timebase", 2, '{RegWindowCycles, RegPeriodWindows}, '{250, 24}, LoadLead);
    run_case("two writes, one cycle late", 2, '{RegWindowCycles, RegPeriodWindows}, '{200, 30}, LoadLead - 1);
    run_case("single write", 1, '{RegPeriodWindows, 16'h0}, '{25, 0}, LoadLead);
    run_case("single write, one cycle late", 1, '{RegPeriodWindows, 16'h0}, '{32, 0}, LoadLead - 1);

    // One full period of the last timebase
    begin
      longint unsigned last = anchor + period_len();
      wait_until(last + 2);
      check_ticks(last);
    end

    foreach (results[i]) progress(results[i]);
    progress($sformatf("%0d window and %0d period strobes checked against the probe, %0d restarts", windows_checked,
                       periods_checked, restarts));
  endtask
endclass
