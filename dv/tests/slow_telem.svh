// Energy accumulators, residency counters and interrupts

class slow_telem extends slow_test_base;
  slow_est_model est;
  int unsigned window = 400;
  longint unsigned w0;
  int unsigned part_of[MaxCores];

  // Model energy per window, with the window strobe cycle
  typedef struct {
    longint unsigned strobe;
    longint unsigned pwr[MaxParts];
  } win_rec_t;
  win_rec_t wins[$];

  // Condition intervals per counter index, from the pins
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } interval_t;
  interval_t on[128][$];
  longint unsigned cnt_exact = 0, cnt_shifted = 0, energy_checks = 0;

  function new(kpc_env env);
    super.new(env, "slow_telem");
    est = new(env);
  endfunction

  // Partition power of every window at its strobe
  task automatic watch_windows();
    longint unsigned k = 0;
    forever begin
      win_rec_t r;
      longint unsigned ws = w0 + k * window;
      while (env.vif.cycle < ws) @(posedge env.vif.clk);
      r.strobe = ws;
      foreach (r.pwr[p]) r.pwr[p] = 0;
      foreach (part_of[c]) r.pwr[part_of[c]] += est.latest[c];
      wins.push_back(r);
      k++;
    end
  endtask

  // Residency conditions at the pins, one record per cycle
  function void mark(int unsigned i, bit cond);
    longint unsigned t = env.vif.cycle;
    if (!cond) return;
    if (on[i].size() > 0 && on[i][$].last + 1 == t) on[i][$].last = t;
    else begin
      interval_t iv;
      iv.first = t;
      iv.last  = t;
      on[i].push_back(iv);
    end
  endfunction

  task automatic watch_pins();
    virtual kpc_tb_if vif = env.vif;
    forever begin
      @(negedge env.vif.clk);
      // The counter array restarts from zero at every block reset
      if (!vif.rst_n) foreach (on[i]) on[i].delete();
      if (env.in_reset()) continue;
      foreach (vif.core_out[c]) begin
        mark(c, vif.core_out[c].stretch != 0);
        mark(32 + c, vif.core_out[c].dispatch < 15);
      end
    end
  endtask

  function longint unsigned count_upto(int unsigned i, longint unsigned b);
    longint unsigned n = 0;
    foreach (on[i][j]) begin
      if (on[i][j].first > b) break;
      n += ((on[i][j].last < b) ? on[i][j].last : b) - on[i][j].first + 1;
    end
    return n;
  endfunction

  // Read counter i in the middle of a window and compare with the pin count
  task automatic check_counter(int unsigned i, string what,
                               longint unsigned expect_fixed = 64'hFFFF_FFFF_FFFF_FFFF);
    logic [31:0] v;
    longint unsigned ws, b;
    bit ok = 1'b0;
    while (((env.vif.cycle - w0) % window) < 200 || ((env.vif.cycle - w0) % window) > 300)
      @(posedge env.vif.clk);
    ws = w0 + ((env.vif.cycle - w0) / window) * window;
    rd(counter_addr(i), v);
    if (expect_fixed != 64'hFFFF_FFFF_FFFF_FFFF) begin
      check(v == expect_fixed[31:0], $sformatf(
            "%s: counter %0d = %0d, expected %0d", what, i, v, expect_fixed));
      return;
    end
    // Counter i holds the input cycles up to w + i; allow the pin sampling a few cycles of skew
    b = ws + i;
    if (longint'(v) == count_upto(i, b)) begin
      ok = 1'b1;
      cnt_exact++;
    end else begin
      for (int sh = -3; sh <= 3; sh++) if (longint'(v) == count_upto(i, b + sh)) ok = 1'b1;
      if (ok) cnt_shifted++;
    end
    check(ok, $sformatf(
          "%s: counter %0d = %0d after the window ending at %0d, pin count %0d",
          what,
          i,
          v,
          ws,
          count_upto(
              i, b
          )
          ));
  endtask

  // Read counter i while the window update runs and accept the whole old or new value
  task automatic check_counter_in_update(int unsigned i, int unsigned offset);
    logic [31:0] v;
    longint unsigned ws;
    bit ok = 1'b0;
    while (((env.vif.cycle - w0) % window) != offset) @(posedge env.vif.clk);
    ws = w0 + ((env.vif.cycle - w0) / window) * window;
    rd(counter_addr(i), v);
    for (int sh = -3; sh <= 3; sh++)
      if (longint'(v) == count_upto(i, ws - window + i + sh) || longint'(v) == count_upto(i, ws + i + sh)) ok = 1'b1;
    check(ok, $sformatf("counter %0d read %0d cycles after the strobe at %0d = %0d, old %0d, new %0d", i, offset,
                        ws, v, count_upto(i, ws - window + i), count_upto(i, ws + i)));
  endtask

  // Read one partition energy in the middle of a window and compare with the model sum
  task automatic check_energy(int unsigned p, longint unsigned e_base[MaxParts],
                              longint unsigned t_base, bit first, output longint unsigned e_now,
                              output longint unsigned t_now);
    logic [31:0] lo, hi;
    longint unsigned model = 0;
    rd(part_addr(p, PartEnergyLo), lo);
    t_now = env.axi.last_read.hs_cycle + 1;
    rd(part_addr(p, PartEnergyHi), hi);
    e_now = {hi[15:0], lo};
    if (first) return;
    foreach (wins[j])
      if (wins[j].strobe + 35 > t_base && wins[j].strobe + 35 <= t_now) model += wins[j].pwr[p];
    energy_checks++;
    check(e_now - e_base[p] == model, $sformatf(
          "partition %0d energy grew by %0d, model sum of window power %0d",
          p,
          e_now - e_base[p],
          model
          ));
  endtask

  task automatic check_irq_pin(string what);
    logic [31:0] st, en;
    rd(RegIrqStatus, st);
    rd(RegIrqEn, en);
    env.wait_cycles(3);
    check(
        env.vif.irq == |(st[9:0] & en[9:0]), $sformatf(
        "%s: irq pin %0b with status 0x%03h and enable 0x%03h", what, env.vif.irq, st[9:0], en[9:0]
        ));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    longint unsigned e0[MaxParts], e1[MaxParts], t0[MaxParts], t1[MaxParts];
    logic [31:0] v;

    progress("reset, weights, core map c to c mod 8, eight partitions");
    start();
    fork
      est.run();
      watch_pins();
    join_none
    set_weights(est, 1024, 10);
    wr(RegDispatchLevels, (3 << 8) | 15);
    wr(RegMode, 32'h800);
    foreach (part_of[c]) begin
      part_of[c] = c % 8;
      wr(core_map_addr(c), c % 8);
    end
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    w0 = env.release_cycle + window - 1;
    env.evt_window = window;
    foreach (env.evt_offset[d]) env.evt_offset[d] = int'((w0 + 20 + 3 * d) % window);
    fork
      watch_windows();
    join_none
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 500;
      env.core[c].step_max = 4000;
    end

    // Constant conditions: peak throttle on domain 6, thermal warn on domain 5
    progress("domain 6 held throttled by a peak limit of 1, domain 5 held at warn");
    wr(dom_addr(6, DomPeakLimit), 1);
    for (int s = 20; s < 24; s++) env.therm[s].force_code = 3200;
    wait_periods(1);
    env.wait_cycles(2 * window);

    // Energy over 20 windows
    progress("energy per partition against the model sum of window power");
    while (((env.vif.cycle - w0) % window) != 220) @(posedge env.vif.clk);
    for (int p = 0; p < MaxParts; p++) check_energy(p, e0, 0, 1'b1, e0[p], t0[p]);
    env.wait_cycles(20 * window - 160);
    for (int p = 0; p < MaxParts; p++) check_energy(p, e0, t0[p], 1'b0, e1[p], t1[p]);
    progress($sformatf("energy of partition 0 grew by %0d over 20 windows", e1[0] - e0[0]));

    // Toggle the peak limit of domain 7 for toggling residency
    progress("residency counters against the pin counts");
    fork
      begin
        for (int n = 0; n < 6; n++) begin
          env.wait_cycles($urandom_range(300, 1500));
          wr(dom_addr(7, DomPeakLimit), (n % 2 == 0) ? 1 : 16'hFFFF);
        end
      end
      begin
        for (int n = 0; n < 12; n++) begin
          int unsigned c = $urandom_range(0, 31);
          check_counter(32 + c, "dispatch-limited cycles");
          check_counter(c, "stretched cycles", 0);
          check_counter(64 + c, "droop events", 0);
        end
      end
    join
    for (int c = 24; c < 32; c++) check_counter(32 + c, "dispatch-limited cycles, domains 6 and 7");
    for (int i = 112; i < 128; i += 5) check_counter(i, "unused index", 0);

    // Read counters while the window update holds the array port
    progress("counter reads during the window update");
    for (int n = 0; n < 12; n++) check_counter_in_update(32 + $urandom_range(0, 31), $urandom_range(3, 110));

    // Held conditions count every cycle of a window
    begin
      logic [31:0] a0, a1, b0, b1;
      while (((env.vif.cycle - w0) % window) != 220) @(posedge env.vif.clk);
      rd(counter_addr(CntThermDom + 5), a0);
      rd(counter_addr(CntPeakDom + 6), b0);
      env.wait_cycles(10 * window);
      rd(counter_addr(CntThermDom + 5), a1);
      rd(counter_addr(CntPeakDom + 6), b1);
      check(a1 - a0 == 10 * window, $sformatf(
            "domain 5 thermal-limit cycles grew by %0d over 10 windows, expected %0d",
            a1 - a0,
            10 * window
            ));
      check(b1 - b0 == 10 * window, $sformatf(
            "domain 6 peak-throttle cycles grew by %0d over 10 windows, expected %0d",
            b1 - b0,
            10 * window
            ));
      rd(counter_addr(CntThermDom + 1), a0);
      check(a0 == 0, $sformatf("domain 1 thermal-limit cycles %0d, expected 0", a0));
    end

    // Interrupt status, W1C with the cause present, and the level output
    progress("interrupts: warn held, clear while present, clear after release");
    wr(RegIrqEn, 1 << IrqWarn);
    check_irq_pin("warn enabled");
    rd(RegIrqStatus, v);
    check(v[IrqWarn] && v[IrqPeak], $sformatf("IRQ_STATUS 0x%03h without warn and peak", v));
    check(env.vif.irq, "irq low with warn status enabled");
    wr(RegIrqStatus, 1 << IrqWarn);
    rd(RegIrqStatus, v);
    check(v[IrqWarn], "warn status cleared while its cause is present");
    for (int s = 20; s < 24; s++) env.therm[s].force_code = -1;
    env.wait_cycles(200);
    rd(RegIrqStatus, v);
    check(v[IrqWarn], "warn status not sticky after the cause went away");
    check_irq_pin("warn gone, status sticky");
    wr(RegIrqEn, 0);
    check_irq_pin("enable cleared");
    check(!env.vif.irq, "irq high with every enable clear");
    wr(RegIrqEn, 1 << IrqWarn);
    check_irq_pin("enable set again");
    check(env.vif.irq, "irq low after the enable was set again");
    wr(RegIrqStatus, 1 << IrqWarn);
    rd(RegIrqStatus, v);
    check(!v[IrqWarn], "warn status not cleared by W1C");
    check_irq_pin("warn cleared");
    check(!env.vif.irq, "irq high after the warn status was cleared");
    wr(RegIrqStatus, 0);

    // Pulse cause: estimate overrun
    progress("interrupts: overrun pulses are kept until cleared");
    wr(RegIrqEn, (1 << IrqOverrun) | (1 << IrqWarn));
    env.evt_window = 60;
    env.wait_cycles(600);
    env.evt_window = window;
    env.wait_cycles(window);
    rd(RegIrqStatus, v);
    check(v[IrqOverrun], "IRQ_STATUS.OVERRUN not set by overrunning strobes");
    check_irq_pin("overrun held");
    wr(RegIrqStatus, 1 << IrqOverrun);
    rd(RegIrqStatus, v);
    check(!v[IrqOverrun], "overrun status not cleared by W1C");
    check_irq_pin("overrun cleared");
    progress($sformatf(
             "%0d energy checks, %0d counter reads exact, %0d within the sampling skew",
             energy_checks,
             cnt_exact,
             cnt_shifted
             ));
  endtask
endclass
