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

class kpc_budget_monitor extends kpc_scoreboard;
  kpc_die_env    dies[2];
  kpc_die_limits limits[2];

  kpc_link_model link;
  longint unsigned period_cycles = 40_000;
  longint unsigned alloc_cycles = 2_000;   // the allocation bound of the specification
  longint socket = 'hFF_FFFF;
  longint unsigned socket_fall_cycle = 0;
  bit socket_fell = 1'b0;
  longint unsigned cap_off_cycle = 0;
  bit cap_off_seen = 1'b0;
  bit last_secondary_cap = 1'b0;
  bit enabled = 1'b1;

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

  // Size the safety windows, two control periods after a fall of S and one
  // after the secondary's capping is disabled, each with the allocation time
  // and the link latency of the messages on the way
  function longint unsigned fall_window();
    return 2 * period_cycles + alloc_cycles + 2 * longint'(link.latency);
  endfunction

  function longint unsigned cap_off_window();
    return period_cycles + alloc_cycles + longint'(link.latency);
  endfunction

  function new(kpc_die_env die0, kpc_die_env die1, kpc_link_model link);
    super.new("budget_monitor");
    dies[0] = die0;
    dies[1] = die1;
    this.link = link;
    foreach (limits[i]) limits[i] = new(i);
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
    end
    socket = s_now;

    secondary_cap = !dies[1].in_reset() && dies[1].probe.cap_en === 1'b1;
    if (last_secondary_cap && !secondary_cap && !dies[1].in_reset()) begin
      cap_off_seen = 1'b1;
      cap_off_cycle = cycle;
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
    excepted = (socket_fell && cycle < socket_fall_cycle + fall_window()) ||
               (cap_off_seen && cycle < cap_off_cycle + cap_off_window());
    if (excepted) begin
      cycles_excepted++;
      if (lim_sum - socket > worst_excepted) worst_excepted = lim_sum - socket;
      if (bud_sum - socket > worst_excepted) worst_excepted = bud_sum - socket;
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

  // Print the figures of the sum target
  function void figures(string tag);
    $display("FIGURE %s: sum of limits in force at most %0.3f W and of published budgets at most %0.3f W against S (target at most 0) over %0d checked cycles, worst at cycles %0d and %0d; %0d cycles in the exception windows, worst excess there %0.3f W; %0d violations",
             tag, watts(worst_limits), watts(worst_budgets), cycles_checked, worst_limits_cycle,
             worst_budgets_cycle, cycles_excepted, (cycles_excepted > 0) ? watts(worst_excepted) : 0.0,
             violations);
  endfunction
endclass
