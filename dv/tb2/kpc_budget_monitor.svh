// Socket budget monitor over both dies

// Limits of one die's allocator
class kpc_die_limits;
  int unsigned die;
  bit     capped = 1'b0;        // an allocation has published since the die's reset
  bit     running = 1'b0;
  bit     boundary = 1'b0;      // the strobe was in the last cycle, the limit is formed now
  longint limit_published = 0;  // limit behind the published budgets
  longint limit_running = 0;    // limit read by the allocation in progress
  longint plat_at_strobe = 0;
  longint die_limit_at_strobe = 0;
  int unsigned publishes = 0;
  int unsigned cuts = 0;
  bit     bounded = 1'b0;       // capping on, and an allocation has published since capping was last off
  bit     cap_dropped = 1'b0;   // capping went off while the allocation ran
  bit     current = 1'b0;       // a boundary allocation has published and no strobe came since it started
  int unsigned unexpected = 0;  // publishes with no allocation running

  function new(int unsigned die);
    this.die = die;
  endfunction

  function void block_reset();
    capped = 1'b0;
    running = 1'b0;
    boundary = 1'b0;
    bounded = 1'b0;
    cap_dropped = 1'b0;
    current = 1'b0;
    limit_published = 0;
    limit_running = 0;
  endfunction

  static function longint min3(longint a, longint b, longint c);
    longint m = (a < b) ? a : b;
    return (m < c) ? m : c;
  endfunction

  // Follow the allocator through one sampled cycle. The boundary reads the
  // platform and die limits in the strobe cycle and the socket limit after it.
  // Take a publish before a start, since a cut may start in the cycle of done.
  function void sample(virtual kpc_die_probe_if p, bit in_reset);
    if (in_reset) begin
      block_reset();
      return;
    end
    if (boundary) begin
      limit_running = min3(longint'(p.socket_limit), plat_at_strobe, die_limit_at_strobe);
      boundary = 1'b0;
    end
    if (p.cap_en !== 1'b1) begin
      bounded = 1'b0;
      cap_dropped = 1'b1;
    end

    // Publish
    if (p.done === 1'b1 || p.cut_done === 1'b1) begin
      if (!running) unexpected++;
      limit_published = limit_running;
      running = 1'b0;
      capped = 1'b1;
      if (!cap_dropped && p.cap_en === 1'b1) bounded = 1'b1;
      publishes++;
      if (p.done === 1'b1) current = 1'b1;
    end

    // Start a boundary allocation or a cut
    if (p.period === 1'b1) begin
      current = 1'b0;
      if (p.cap_en === 1'b1) begin
        running = 1'b1;
        cap_dropped = 1'b0;
        boundary = 1'b1;
        plat_at_strobe = p.plat_pwr_limit;
        die_limit_at_strobe = p.die_limit;
        limit_running = limit_published;
      end
    end else if (p.cut === 1'b1 && p.cap_en === 1'b1 && p.busy !== 1'b1 && current) begin
      running = 1'b1;
      cap_dropped = 1'b0;
      cuts++;
      limit_running = min3(longint'(p.socket_limit), longint'(p.plat_pwr_limit), longint'(p.die_limit));
    end
  endfunction

  // Most the allocator may be using: the published limit, and the limit of a
  // running allocation until it publishes
  function longint in_force();
    if (running && limit_running > limit_published) return limit_running;
    return limit_published;
  endfunction
endclass

// Active timebase of one die from its accepted timebase writes
class kpc_timebase_watch extends kpc_axi_observer;
  kpc_die_env die;
  longint unsigned window_cycles;
  longint unsigned period_windows;
  longint unsigned pending_window;
  longint unsigned pending_period;
  bit              dirty = 1'b0;
  longint unsigned write_cycle = 0;     // cycle 2 of the last timebase write
  longint unsigned last_strobe = 0;
  bit              strobe_seen = 1'b0;
  longint unsigned period_in_force = 0; // length of the period that started at the last strobe

  // The group loads at the first strobe 28 or more cycles after cycle 2 of the last write
  localparam int unsigned LoadDelay = 28;

  function new(kpc_die_env die);
    super.new($sformatf("die%0d.timebase", die.die));
    this.die = die;
    die.axi.observers.push_back(this);
    block_reset();
  endfunction

  function void block_reset();
    window_cycles = DieCfg.WindowCycles;
    period_windows = DieCfg.PeriodWindows;
    pending_window = window_cycles;
    pending_period = period_windows;
    dirty = 1'b0;
    strobe_seen = 1'b0;
    period_in_force = period();
  endfunction

  function longint unsigned period();
    return window_cycles * period_windows;
  endfunction

  function void load();
    window_cycles = pending_window;
    period_windows = pending_period;
    dirty = 1'b0;
  endfunction

  // Period strobe of the die, with the spacing from the last one, 0 for the first since reset
  function longint unsigned strobe(longint unsigned cycle);
    longint unsigned spacing = strobe_seen ? cycle - last_strobe : 0;
    if (dirty && cycle >= write_cycle + LoadDelay) load();
    last_strobe = cycle;
    strobe_seen = 1'b1;
    period_in_force = period();
    return spacing;
  endfunction

  virtual function void access_done(axi_access_t acc);
    if (!acc.write || acc.status != AxiOkay || die.in_reset()) return;
    if (acc.addr != RegWindowCycles && acc.addr != RegPeriodWindows && acc.addr != RegBucketWindows) return;
    if (acc.addr == RegWindowCycles) pending_window = acc.data[15:0];
    if (acc.addr == RegPeriodWindows) pending_period = acc.data[15:0];
    dirty = 1'b1;
    write_cycle = acc.hs_cycle + 2;
    // A strobe between the write and its response has already loaded the group
    if (strobe_seen && last_strobe >= write_cycle + LoadDelay) begin
      load();
      period_in_force = period();
    end
  endfunction
endclass

// One exception window of the sum target and what the sum did in it
class kpc_safety_window;
  string           cause;
  longint unsigned opened;
  longint unsigned closes;       // first cycle after the window
  longint unsigned periods;      // control periods it lasts
  longint unsigned cycles_above = 0;
  longint unsigned last_above = 0;
  bit              above = 1'b0;
  longint          worst = 0;
  bit              printed = 1'b0;

  function new(string cause, longint unsigned opened, longint unsigned periods, longint unsigned period_cycles);
    this.cause = cause;
    this.opened = opened;
    this.periods = periods;
    this.closes = opened + periods * period_cycles;
  endfunction

  // Cycles from the opening to the last cycle with a sum above S, 0 when none
  function longint unsigned above_for();
    return above ? last_above - opened + 1 : 0;
  endfunction
endclass

class kpc_budget_monitor extends kpc_scoreboard;
  kpc_die_env    dies[2];
  kpc_die_limits limits[2];

  kpc_link_model link;
  kpc_timebase_watch timebase[2];
  longint unsigned period_cycles = 40_000;   // the primary's period in force, from its timebase
  longint unsigned alloc_cycles = 2_000;     // the allocation bound of the specification
  longint socket = 'hFF_FFFF;
  longint unsigned socket_fall_cycle = 0;
  bit socket_fell = 1'b0;
  longint unsigned cap_off_cycle = 0;
  bit cap_off_seen = 1'b0;
  bit last_secondary_cap = 1'b0;
  bit enabled = 1'b1;

  // Exception windows, two control periods after a fall of S and one after
  // the secondary's capping is disabled
  localparam longint unsigned FallPeriods = 2;
  localparam longint unsigned CapOffPeriods = 1;
  kpc_safety_window windows[$];

  // Sums of the last sampled cycle, also inside the exception windows
  bit     last_applies = 1'b0;
  longint last_limit_sum = 0;
  longint last_budget_sum = 0;

  // Figures
  longint unsigned cycles_checked = 0;
  longint unsigned cycles_excepted = 0;
  longint worst_limits = -(64'sd1 << 40);    // largest sum of limits minus S, checked cycles
  longint worst_budgets = -(64'sd1 << 40);   // largest sum of budgets minus S, checked cycles
  longint worst_excepted = -(64'sd1 << 40);  // largest excess inside the exception windows
  longint unsigned worst_limits_cycle = 0;
  longint unsigned worst_budgets_cycle = 0;
  longint unsigned violations = 0;

  function new(kpc_die_env die0, kpc_die_env die1, kpc_link_model link);
    super.new("budget_monitor");
    dies[0] = die0;
    dies[1] = die1;
    this.link = link;
    foreach (limits[i]) limits[i] = new(i);
    foreach (timebase[i]) timebase[i] = new(dies[i]);
  endfunction

  // Open a window, and find the windows still open in a cycle
  function void open_window(string cause, longint unsigned cycle, longint unsigned periods);
    kpc_safety_window win = new(cause, cycle, periods, period_cycles);
    windows.push_back(win);
  endfunction

  function bit in_window(longint unsigned cycle);
    foreach (windows[i]) if (cycle < windows[i].closes) return 1'b1;
    return 1'b0;
  endfunction

  // Print how long the sum stayed above S in a window
  function void print_window(kpc_safety_window win);
    longint unsigned span = win.above_for();
    win.printed = 1'b1;
    $display("WINDOW after %s in cycle %0d: sum above S for %0d cycles (%0.4f control periods, window %0d), %0d cycles above in all, worst excess %0.3f W",
             win.cause, win.opened, span, real'(span) / real'(period_cycles), win.periods, win.cycles_above,
             watts(win.worst));
  endfunction

  static function longint budget_sum(virtual kpc_die_probe_if p);
    longint s = 0;
    for (int unsigned i = 0; i < DieParts; i++) s += longint'(p.part_budget[i]);
    return s;
  endfunction

  // Check the sampled cycle
  function void sample(longint unsigned cycle);
    longint s_now, lim_sum, bud_sum, secondary_limit, secondary_budget;
    bit secondary_cap, applies, excepted;
    string note;
    // Check the period strobes against the active timebase
    foreach (timebase[i]) begin
      if (dies[i].in_reset()) timebase[i].block_reset();
      else if (dies[i].probe.period === 1'b1) begin
        longint unsigned expected = timebase[i].period_in_force;
        longint unsigned spacing = timebase[i].strobe(cycle);
        checks++;
        if (spacing != 0 && spacing != expected)
          error($sformatf("die %0d period strobe in cycle %0d, %0d cycles after the last one, the active timebase gives %0d",
                          i, cycle, spacing, expected));
      end
    end
    period_cycles = timebase[0].period_in_force;
    foreach (windows[i])
      if (!windows[i].printed && cycle >= windows[i].closes) print_window(windows[i]);

    foreach (limits[i]) begin
      int unsigned prior = limits[i].unexpected;
      limits[i].sample(dies[i].probe, dies[i].in_reset());
      if (limits[i].unexpected != prior)
        error($sformatf("die %0d published in cycle %0d with no allocation or cut started, the monitor has lost its limit", i,
                        cycle));
    end

    // Socket limit S of the primary
    s_now = kpc_die_limits::min3(dies[0].regs.act.socket_limit, longint'(dies[0].vif.plat_pwr_limit), 24'hFFFFFF);
    // Open the window only for a fall after the primary has capped
    if (s_now < socket && limits[0].capped) begin
      socket_fell = 1'b1;
      socket_fall_cycle = cycle;
      open_window($sformatf("a fall of S from %0.3f to %0.3f W", watts(socket), watts(s_now)), cycle, FallPeriods);
    end
    socket = s_now;

    secondary_cap = !dies[1].in_reset() && dies[1].probe.cap_en === 1'b1;
    if (last_secondary_cap && !secondary_cap && !dies[1].in_reset()) begin
      cap_off_seen = 1'b1;
      cap_off_cycle = cycle;
      open_window("the secondary's capping disable", cycle, CapOffPeriods);
    end
    last_secondary_cap = secondary_cap;

    // A secondary not bounded by its budgets counts at its uncapped-draw bound
    secondary_cap = limits[1].bounded;

    applies = enabled && dies[0].regs.act.role == D2dRolePrimary && dies[1].regs.act.role == D2dRoleSecondary &&
              !dies[0].in_reset() && !dies[1].in_reset() && limits[0].capped && limits[1].capped &&
              dies[0].probe.cap_en === 1'b1;
    last_applies = applies;
    if (!applies) return;

    // An uncapped-draw bound above S leaves the primary 0, which is all the
    // exchange can do, so it counts at S at most
    if (secondary_cap) begin
      secondary_limit = limits[1].in_force();
      secondary_budget = budget_sum(dies[1].probe);
    end else begin
      secondary_limit = (dies[1].regs.act.uncapped_draw < socket) ? dies[1].regs.act.uncapped_draw : socket;
      secondary_budget = secondary_limit;
    end
    lim_sum = limits[0].in_force() + secondary_limit;
    bud_sum = budget_sum(dies[0].probe) + secondary_budget;
    last_limit_sum = lim_sum;
    last_budget_sum = bud_sum;
    excepted = in_window(cycle);
    if (excepted) begin
      cycles_excepted++;
      if (lim_sum - socket > worst_excepted) worst_excepted = lim_sum - socket;
      if (bud_sum - socket > worst_excepted) worst_excepted = bud_sum - socket;
      if (lim_sum > socket || bud_sum > socket)
        foreach (windows[i]) begin
          longint excess = (lim_sum > bud_sum) ? lim_sum - socket : bud_sum - socket;
          if (cycle >= windows[i].closes) continue;
          windows[i].cycles_above++;
          windows[i].last_above = cycle;
          windows[i].above = 1'b1;
          if (excess > windows[i].worst) windows[i].worst = excess;
        end
      return;
    end
    cycles_checked++;
    if (lim_sum - socket > worst_limits) begin
      worst_limits = lim_sum - socket;
      worst_limits_cycle = cycle;
    end
    if (bud_sum - socket > worst_budgets) begin
      worst_budgets = bud_sum - socket;
      worst_budgets_cycle = cycle;
    end
    checks++;
    if (lim_sum > socket || bud_sum > socket) begin
      violations++;
      note = secondary_cap ? "" : " (secondary not bounded)";
      error($sformatf("cycle %0d: limits in force %0.3f + %0.3f W, budgets %0.3f + %0.3f W, above S %0.3f W%s",
                      cycle, watts(limits[0].in_force()), watts(secondary_limit),
                      watts(budget_sum(dies[0].probe)), watts(secondary_budget), watts(socket), note));
    end
  endfunction

  virtual function void report();
    foreach (windows[i]) if (!windows[i].printed) print_window(windows[i]);
    super.report();
  endfunction

  // Print the figures of the sum target
  function void figures(string tag);
    foreach (windows[i]) if (!windows[i].printed) print_window(windows[i]);
    $display("FIGURE %s: sum of limits in force at most %0.3f W and of published budgets at most %0.3f W against S (target at most 0) over %0d checked cycles, worst at cycles %0d and %0d; %0d cycles in the exception windows, worst excess there %0.3f W; %0d violations",
             tag, watts(worst_limits), watts(worst_budgets), cycles_checked, worst_limits_cycle,
             worst_budgets_cycle, cycles_excepted, (cycles_excepted > 0) ? watts(worst_excepted) : 0.0,
             violations);
  endfunction
endclass
