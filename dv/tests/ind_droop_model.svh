// Droop response and telemetry counter cycle models

`ifndef IND_DROOP_MODEL_SVH
`define IND_DROOP_MODEL_SVH

// Front end, levels with paced release, action carry and the droop pins
class ind_droop_model extends kpc_ref_model;
  kpc_reg_ref regs;

  // Front end
  logic [NumTapsFixed-1:0] in_reg[MaxCores];
  int unsigned count_reg[MaxCores];
  bit hyst_bit[MaxCores][NumLevels];
  int unsigned enter_thr[MaxDomains][NumLevels];
  int unsigned leave_thr[MaxDomains][NumLevels];
  bit thr_unknown[MaxDomains];

  // Response
  int unsigned level[MaxCores];
  int unsigned hold[MaxCores];
  bit [1:0] carry[MaxCores];  // bit 0 stretch, bit 1 throttle
  int unsigned action = 0;

  // Release slot per domain
  int unsigned slot_count[MaxDomains];
  int unsigned slot_pointer[MaxDomains];
  bit waiting[MaxCores];  // due and not granted in the cycle just processed

  // Values of the cycle just processed
  int unsigned lim_now[MaxCores];
  bit evt_now[MaxCores];
  int unsigned level_now[MaxCores];
  bit reset_now = 1'b1;

  // Reset tracking from the pin, counting the cycle of the rise as 1
  int unsigned rel = 0;
  bit seen_reset = 1'b0;
  longint unsigned release_cycle = 0;
  int unsigned releases = 0;

  // Figures
  longint unsigned cycles = 0, stretch_checks = 0, reset_checks = 0, release_checks = 0;
  longint unsigned events = 0, level_cycles = 0, carry_cycles = 0, propagated = 0;
  int unsigned max_level = 0;
  longint unsigned release_steps = 0, unstaggered_steps = 0, wait_cycles = 0, wait_starts = 0, raised_waiting = 0;
  longint unsigned grants_at[4] = '{0, 0, 0, 0};

  function new(kpc_reg_ref regs);
    super.new("ind_droop_model");
    this.regs = regs;
    reset_state();
  endfunction

  function void reset_state();
    foreach (in_reg[c]) begin
      in_reg[c] = '1;
      count_reg[c] = 63;
      level[c] = 0;
      hold[c] = 0;
      carry[c] = 2'b00;
      lim_now[c] = 15;
      evt_now[c] = 1'b0;
      level_now[c] = 0;
      waiting[c] = 1'b0;
      foreach (hyst_bit[c][l]) hyst_bit[c][l] = 1'b0;
    end
    foreach (slot_count[d]) begin
      slot_count[d] = 65535;
      slot_pointer[d] = 3;
    end
    foreach (enter_thr[d]) begin
      foreach (enter_thr[d][l]) begin
        enter_thr[d][l] = 0;
        leave_thr[d][l] = 0;
      end
      thr_unknown[d] = 1'b0;
    end
    action = 0;
  endfunction

  // Ones count after the three-tap majority, end taps passed through
  static function int unsigned ones_count(logic [NumTapsFixed-1:0] code);
    int unsigned n = 0;
    for (int i = 0; i < int'(NumTapsFixed); i++) begin
      bit tap;
      if (i == 0 || i == int'(NumTapsFixed) - 1) tap = code[i];
      else tap = (int'(code[i-1]) + int'(code[i]) + int'(code[i+1])) >= 2;
      n += tap;
    end
    return n;
  endfunction

  // Release stagger for a randomized round: 0, 1, small, or equal to, below or above a hold time
  static function int unsigned random_stagger(int unsigned hold_time);
    case ($urandom_range(0, 5))
      0: return 0;
      1: return 1;
      2: return $urandom_range(2, 8);
      3: return hold_time;
      4: return (hold_time > 1) ? $urandom_range(1, hold_time - 1) : 0;
      default: return $urandom_range(hold_time + 1, 2 * hold_time + 40);
    endcase
  endfunction

  // Effects of an action: bit 0 stretch, bit 1 throttle
  static function bit [1:0] effects_of(int unsigned a);
    if (a == 0) return 2'b01;
    if (a == 1) return 2'b10;
    return 2'b11;
  endfunction

  // Reset values at the pins
  function void check_reset_pins(const ref kpc_snap_t s, input string when);
    foreach (s.core_out[c]) begin
      checks++;
      reset_checks++;
      if (s.core_out[c].stretch != 0 || s.core_out[c].dispatch != disp_t'(KpcDefaultCfg.DispatchReset))
        error($sformatf("cycle %0d %s: core %0d stretch %0d dispatch %0d, expected 0 and %0d", s.cycle, when, c,
                        s.core_out[c].stretch, s.core_out[c].dispatch, KpcDefaultCfg.DispatchReset));
    end
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    logic [31:0] ctrl, mode, disp;
    bit en;
    int unsigned req[MaxCores];
    bit active[MaxCores][NumLevels];
    int unsigned prop[MaxDomains];
    int unsigned target[MaxCores];
    bit due[MaxCores];
    bit granted[MaxCores];
    int unsigned stagger;
    int unsigned next_action;

    if (!s.rst_n || s.rst_pulse) seen_reset = 1'b1;
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    if (!seen_reset) return;

    // Block in reset: pins at their reset values, state restarts
    if (rel <= regs.rst_sync_stages) begin
      if (s.cycle >= 2) check_reset_pins(s, s.rst_n ? "in the synchronizer cycles" : "with the reset pin low");
      reset_state();
      reset_now = 1'b1;
      return;
    end
    reset_now = 1'b0;
    if (rel == regs.rst_sync_stages + 1) begin
      release_cycle = s.cycle;
      releases++;
      release_checks++;
      check_reset_pins(s, "in the first cycle after release");
    end
    cycles++;

    ctrl = regs.get(RegCtrl);
    mode = regs.get(RegMode);
    disp = regs.get(RegDroopDisp);
    en = ctrl[CtrlDroopEn];

    // Pins of this cycle from the level, action and carry registers
    foreach (s.core_out[c]) begin
      bit [1:0] m = effects_of(action) | carry[c];
      int unsigned want = m[0] ? level[c] : 0;
      checks++;
      stretch_checks++;
      if (s.core_out[c].stretch != level_t'(want))
        error($sformatf("cycle %0d: core %0d stretch %0d, model %0d (level %0d, action %0d, carry %b)", s.cycle, c,
                        s.core_out[c].stretch, want, level[c], action, carry[c]));
      lim_now[c] = m[1] ? int'((disp >> (4 * level[c])) & 4'hF) : 15;
      evt_now[c] = (level[c] > 0) && (level_now[c] == 0);
      if (evt_now[c]) events++;
      level_now[c] = level[c];
      if (level[c] > 0) level_cycles++;
      if (carry[c] != 0) carry_cycles++;
      if (level[c] > max_level) max_level = level[c];
    end

    // Requested levels from the count register and the thresholds of this cycle
    foreach (req[c]) begin
      int unsigned d = c / 4;
      req[c] = 0;
      active[c][0] = 1'b0;
      for (int l = 1; l < int'(NumLevels); l++) begin
        active[c][l] = en && ((count_reg[c] < enter_thr[d][l]) || (hyst_bit[c][l] && count_reg[c] < leave_thr[d][l]));
        if (active[c][l]) req[c] = l;
      end
      if (en && thr_unknown[d]) error($sformatf("cycle %0d: domain %0d baseline table not uniform with droop enabled",
                                                s.cycle, d));
    end

    // Propagation ceiling per domain
    foreach (prop[d]) begin
      int unsigned ceil = regs.get(dom_addr(d, DomPropCeil)) & 3;
      int unsigned top = 0;
      for (int c = 4 * d; c < 4 * d + 4; c++) if (req[c] > top) top = req[c];
      prop[d] = (ceil == 0) ? 0 : ((top < ceil) ? top : ceil);
    end

    // Targets and due cores
    stagger = regs.get(RegReleaseStagger) & 16'hFFFF;
    foreach (level[c]) begin
      int unsigned d = c / 4;
      int unsigned hold_time = regs.get(dom_addr(d, DomHoldTime)) & 16'hFFFF;
      target[c] = (req[c] > prop[d]) ? req[c] : prop[d];
      due[c] = target[c] < level[c] && hold[c] + 1 >= hold_time;
      if (prop[d] > req[c] && target[c] > level[c]) propagated++;
      if (waiting[c] && target[c] >= level[c]) raised_waiting++;
    end

    // Release slot: every due core with the stagger off, else the first due core after the pointer
    foreach (slot_count[d]) begin
      int first = -1;
      bit slot_free = stagger == 0 || slot_count[d] + 1 >= stagger;
      for (int k = 1; k <= 4; k++) begin
        int unsigned pos = (slot_pointer[d] + k) % 4;
        if (due[4*d+pos]) begin
          first = pos;
          break;
        end
      end
      for (int pos = 0; pos < 4; pos++)
        granted[4*d+pos] = (stagger == 0) ? due[4*d+pos] : (slot_free && pos == first);
      if (first >= 0 && slot_free) begin
        slot_pointer[d] = first;
        slot_count[d] = 0;
        if (stagger != 0) grants_at[first]++;
      end else if (slot_count[d] < 65535) begin
        slot_count[d]++;
      end
    end

    // Level, hold count and carry at the edge
    next_action = (mode >> 4) & 3;
    foreach (level[c]) begin
      int unsigned next_level;
      bit was_waiting = waiting[c];
      waiting[c] = 1'b0;
      if (target[c] > level[c]) begin
        next_level = target[c];
        hold[c] = 0;
      end else if (target[c] == level[c]) begin
        next_level = level[c];
        hold[c] = 0;
      end else if (due[c] && granted[c]) begin
        next_level = level[c] - 1;
        hold[c] = 0;
        release_steps++;
        if (stagger == 0) unstaggered_steps++;
      end else if (due[c]) begin
        next_level = level[c];
        waiting[c] = 1'b1;
        wait_cycles++;
        if (!was_waiting) wait_starts++;
      end else begin
        next_level = level[c];
        hold[c]++;
      end
      if (next_level == 0) carry[c] = 2'b00;
      else if (next_action != action && level[c] > 0) carry[c] |= effects_of(action);
      level[c] = next_level;
      for (int l = 1; l < int'(NumLevels); l++) hyst_bit[c][l] = active[c][l];
    end
    action = next_action;

    // Thresholds registered from this cycle's registers and a uniform baseline table
    foreach (enter_thr[d]) begin
      logic [31:0] thr = regs.get(dom_addr(d, DomDroopThr));
      int unsigned base = regs.get(baseline_addr(d, 0)) & 6'h3F;
      int unsigned hy = (thr >> 24) & 6'h3F;
      thr_unknown[d] = 1'b0;
      for (int i = 1; i < int'(BaselineEntries); i++)
        if ((regs.get(baseline_addr(d, i)) & 6'h3F) != base) thr_unknown[d] = 1'b1;
      for (int l = 1; l < int'(NumLevels); l++) begin
        int unsigned e = base + ((thr >> (8 * (l - 1))) & 6'h3F);
        enter_thr[d][l] = e;
        leave_thr[d][l] = (e + hy > 127) ? 127 : e + hy;
      end
    end

    // Input and count registers
    foreach (in_reg[c]) begin
      count_reg[c] = ones_count(in_reg[c]);
      in_reg[c] = s.code[c];
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles, %0d stretch checks, %0d reset-pin checks in %0d releases",
             name, checks, errors, cycles, stretch_checks, reset_checks, releases);
    $display("%s: %0d droop events, %0d core-cycles above level 0, %0d with a carry, %0d propagated rises, max level %0d",
             name, events, level_cycles, carry_cycles, propagated, max_level);
    $display("%s: %0d release steps (%0d with the stagger off), %0d waits for the slot (%0d core-cycles, %0d ended by a rise), slot grants at positions 0 to 3: %0d %0d %0d %0d",
             name, release_steps, unstaggered_steps, wait_starts, wait_cycles, raised_waiting, grants_at[0],
             grants_at[1], grants_at[2], grants_at[3]);
  endfunction
endclass

// Release rules at the stretch pins, independent of the level model
class ind_release_check extends kpc_ref_model;
  localparam int unsigned CoresPerDomain = 4;
  localparam int unsigned QuietDelay = 4;  // cycles from a quiet code to a zero request, with margin
  localparam longint unsigned OpenSpan = 64'hFFFF_FFFF_FFFF_FFFF;

  kpc_reg_ref regs;

  // Pins and registers of the cycle before
  int unsigned stretch_prev[MaxCores];
  int unsigned hold_prev[MaxDomains];
  int unsigned stagger_prev = 0;
  int unsigned action_history[$];
  bit active = 1'b0;

  // Last change and last release step per core, last release step per domain
  longint unsigned last_change[MaxCores];
  bit change_known[MaxCores];
  longint unsigned last_step[MaxCores];
  bit step_seen[MaxCores];
  bit bound_failed[MaxCores];
  int unsigned bound_hold[MaxCores];
  int unsigned bound_stagger[MaxCores];
  longint unsigned domain_step[MaxDomains];
  bit domain_step_seen[MaxDomains];

  // Spans in which the test holds every request of a domain at 0
  typedef struct {
    longint unsigned from_cycle;
    longint unsigned to_cycle;
  } span_t;
  span_t quiet[MaxDomains][$];

  // Stretch changes, kept while record is set
  typedef struct {
    longint unsigned cycle;
    int unsigned core;
    int unsigned from;
    int unsigned to;
  } change_t;
  change_t changes[$];
  bit record = 1'b0;

  // Figures
  longint unsigned steps = 0, staggered_steps = 0, hold_checks = 0, spacing_checks = 0, bound_checks = 0;
  longint unsigned steps_at[CoresPerDomain] = '{0, 0, 0, 0};
  longint unsigned min_spacing = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned max_gap = 0, max_gap_bound = 0;

  function new(kpc_reg_ref regs);
    super.new("ind_release_check");
    this.regs = regs;
    restart();
  endfunction

  function void restart();
    active = 1'b0;
    foreach (stretch_prev[c]) begin
      stretch_prev[c] = 0;
      change_known[c] = 1'b0;
      step_seen[c] = 1'b0;
      bound_failed[c] = 1'b0;
    end
    foreach (domain_step_seen[d]) domain_step_seen[d] = 1'b0;
    action_history.delete();
  endfunction

  // Mark the requests of a domain as held at 0 from a cycle on, or end the span
  function void set_quiet(int unsigned d, bit on, longint unsigned cycle);
    span_t q;
    int unsigned n = quiet[d].size();
    if (on) begin
      if (quiet_open(d)) return;
      q.from_cycle = cycle + QuietDelay;
      q.to_cycle = OpenSpan;
      quiet[d].push_back(q);
    end else if (quiet_open(d)) begin
      quiet[d][n-1].to_cycle = cycle;
    end
  endfunction

  function bit quiet_open(int unsigned d);
    return quiet[d].size() > 0 && quiet[d][quiet[d].size()-1].to_cycle == OpenSpan;
  endfunction

  function bit quiet_over(int unsigned d, longint unsigned first, longint unsigned last);
    foreach (quiet[d][i]) if (quiet[d][i].from_cycle <= first && last <= quiet[d][i].to_cycle) return 1'b1;
    return 1'b0;
  endfunction

  // Longest gap between release steps of one core with four cores per domain
  static function longint unsigned gap_bound(int unsigned hold_time, int unsigned stagger);
    longint unsigned h = (hold_time == 0) ? 1 : hold_time;
    longint unsigned a = h + (CoresPerDomain - 1) * longint'(stagger);
    longint unsigned b = CoresPerDomain * longint'(stagger);
    return (a > b) ? a : b;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    int unsigned stagger, action;
    int unsigned domain_steps[MaxDomains];
    bit action_recent = 1'b0;

    // Reset restarts every history; the reset pins are checked by the level model
    if (regs.in_reset) begin
      restart();
      return;
    end
    stagger = regs.get(RegReleaseStagger) & 16'hFFFF;
    action = (regs.get(RegMode) >> 4) & 3;
    foreach (action_history[i]) if (action_history[i] != action) action_recent = 1'b1;
    action_history.push_back(action);
    if (action_history.size() > 4) void'(action_history.pop_front());

    if (active) begin
      foreach (domain_steps[d]) domain_steps[d] = 0;
      foreach (s.core_out[c]) begin
        int unsigned d = c / CoresPerDomain;
        int unsigned st = s.core_out[c].stretch;
        int unsigned hold_time = (hold_prev[d] == 0) ? 1 : hold_prev[d];

        // Release step: one level, at least H after the last change
        if (st < stretch_prev[c]) begin
          steps++;
          domain_steps[d]++;
          checks++;
          if (stretch_prev[c] - st != 1)
            error($sformatf("cycle %0d: core %0d stretch fell from %0d to %0d", s.cycle, c, stretch_prev[c], st));
          if (change_known[c]) begin
            hold_checks++;
            checks++;
            if (s.cycle - last_change[c] < hold_time)
              error($sformatf("cycle %0d: core %0d stepped from %0d %0d cycles after its last change, hold time %0d",
                              s.cycle, c, stretch_prev[c], s.cycle - last_change[c], hold_time));
          end
          if (stagger_prev != 0) begin
            staggered_steps++;
            steps_at[c%CoresPerDomain]++;
          end

          // Gap since the core's last step, both inside one quiet span
          if (step_seen[c] && quiet_over(d, last_step[c], s.cycle)) begin
            longint unsigned gap = s.cycle - last_step[c];
            longint unsigned bound = gap_bound(bound_hold[c], bound_stagger[c]);
            bound_checks++;
            if (gap > max_gap) begin
              max_gap = gap;
              max_gap_bound = bound;
            end
          end
          last_step[c] = s.cycle;
          step_seen[c] = 1'b1;
          bound_failed[c] = 1'b0;
          bound_hold[c] = hold_prev[d];
          bound_stagger[c] = stagger_prev;
        end

        // Change of the stretch pin, unknown when a new action may have made it visible
        if (st != stretch_prev[c]) begin
          change_t ch;
          last_change[c] = s.cycle;
          change_known[c] = !(stretch_prev[c] == 0 && action_recent);
          if (record) begin
            ch.cycle = s.cycle;
            ch.core = c;
            ch.from = stretch_prev[c];
            ch.to = st;
            changes.push_back(ch);
          end
        end

        // Next step of a core still above 0 in a quiet span is due within the bound
        if (st > 0 && step_seen[c] && !bound_failed[c] && quiet_over(d, last_step[c], s.cycle)) begin
          longint unsigned bound;
          if (hold_prev[d] > bound_hold[c]) bound_hold[c] = hold_prev[d];
          if (stagger_prev > bound_stagger[c]) bound_stagger[c] = stagger_prev;
          bound = gap_bound(bound_hold[c], bound_stagger[c]);
          checks++;
          if (s.cycle - last_step[c] > bound) begin
            bound_failed[c] = 1'b1;
            error($sformatf("cycle %0d: core %0d at level %0d has not stepped for %0d cycles since cycle %0d, bound %0d (H %0d, S %0d)",
                            s.cycle, c, st, s.cycle - last_step[c], last_step[c], bound, bound_hold[c],
                            bound_stagger[c]));
          end
        end
      end

      // Release steps of one domain at least S apart
      foreach (domain_steps[d]) begin
        if (domain_steps[d] == 0) continue;
        if (stagger_prev != 0) begin
          checks++;
          spacing_checks++;
          if (domain_steps[d] > 1)
            error($sformatf("cycle %0d: %0d release steps in domain %0d in one cycle, stagger %0d", s.cycle,
                            domain_steps[d], d, stagger_prev));
          if (domain_step_seen[d]) begin
            if (s.cycle - domain_step[d] < min_spacing) min_spacing = s.cycle - domain_step[d];
            if (s.cycle - domain_step[d] < stagger_prev)
              error($sformatf("cycle %0d: release step in domain %0d %0d cycles after the one in cycle %0d, stagger %0d",
                              s.cycle, d, s.cycle - domain_step[d], domain_step[d], stagger_prev));
          end
        end
        domain_step[d] = s.cycle;
        domain_step_seen[d] = 1'b1;
      end
    end

    // Pins and registers of this cycle for the next
    active = 1'b1;
    foreach (s.core_out[c]) stretch_prev[c] = s.core_out[c].stretch;
    foreach (hold_prev[d]) hold_prev[d] = regs.get(dom_addr(d, DomHoldTime)) & 16'hFFFF;
    stagger_prev = stagger;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d release steps at the pins (%0d with the stagger on, positions 0 to 3: %0d %0d %0d %0d)",
             name, checks, errors, steps, staggered_steps, steps_at[0], steps_at[1], steps_at[2], steps_at[3]);
    $display("%s: %0d hold checks, %0d domain spacing checks (closest %0d cycles), %0d gaps in quiet spans (longest %0d, bound %0d)",
             name, hold_checks, spacing_checks, (min_spacing == 64'hFFFF_FFFF_FFFF_FFFF) ? 0 : min_spacing,
             bound_checks, max_gap, max_gap_bound);
  endfunction
endclass

// Residency and droop-event counters as a counter read returns them
class ind_count_model extends kpc_ref_model;
  localparam int unsigned Counters = 96;
  localparam int unsigned WindowReset = 400;

  ind_droop_model droop;

  // Input cycles counted since release, and the counter value after each window update
  typedef struct {
    longint unsigned strobe;
    longint unsigned value;
  } update_t;
  longint unsigned running[Counters];
  update_t updates[Counters][$];
  longint unsigned strobes[$];  // window strobes of the last 128 cycles

  // Reads waiting for their request cycle
  typedef struct {
    longint unsigned request;
    int unsigned index;
    logic [31:0] data;
    string what;
  } read_t;
  read_t reads[$];

  bit active = 1'b0;
  longint unsigned since_release = 0;
  longint unsigned last_cycle = 0;

  // Figures
  longint unsigned reads_checked = 0, event_reads = 0, nonzero_event_reads = 0, clear_reads = 0;
  longint unsigned old_edge_reads = 0, new_edge_reads = 0, update_reads = 0, unused_reads = 0;
  longint unsigned window_updates = 0;

  function new(ind_droop_model droop);
    super.new("ind_count_model");
    this.droop = droop;
    clear();
  endfunction

  function void clear();
    foreach (running[i]) begin
      running[i] = 0;
      updates[i].delete();
    end
    strobes.delete();
  endfunction

  // Queue a completed counter read, AR handshake in cycle ar
  function void add_read(longint unsigned ar, int unsigned index, logic [31:0] data, string what);
    read_t r;
    r.request = ar + 2;
    r.index = index;
    r.data = data;
    r.what = what;
    if (r.request <= last_cycle && last_cycle != 0)
      error($sformatf("counter read with request cycle %0d queued after the model passed cycle %0d", r.request,
                      last_cycle));
    reads.push_back(r);
  endfunction

  // Value a request in cycle r reads: the update of the latest strobe w with r >= w + 5 + 4k
  function longint unsigned expected(int unsigned index, longint unsigned r, output int edge_kind);
    int unsigned k = index / 4;
    edge_kind = 0;
    for (int n = updates[index].size() - 1; n >= 0; n--) begin
      longint unsigned w = updates[index][n].strobe;
      if (r >= w + 5 + 4 * k) begin
        if (r == w + 5 + 4 * k) edge_kind = 2;
        return updates[index][n].value;
      end
      if (r == w + 4 + 4 * k) edge_kind = 1;
    end
    return 0;
  endfunction

  function void check_read(read_t r);
    longint unsigned want = 0;
    int edge_kind = 0;
    if (r.index < Counters) want = expected(r.index, r.request, edge_kind);
    else unused_reads++;
    reads_checked++;
    if (r.index >= CntDroopEvt && r.index < CntDroopEvt + MaxCores) begin
      event_reads++;
      if (want != 0) nonzero_event_reads++;
    end
    if (edge_kind == 1) old_edge_reads++;
    if (edge_kind == 2) new_edge_reads++;
    if (since_release < 32) clear_reads++;
    foreach (strobes[i]) if (r.request >= strobes[i] + 2 && r.request <= strobes[i] + 114) update_reads++;
    checks++;
    if (r.data !== 32'(want))
      error($sformatf("%s: counter %0d requested in cycle %0d (%0d cycles after release) read %0d, expected %0d",
                      r.what, r.index, r.request, since_release, r.data, want));
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    last_cycle = s.cycle;
    if (droop.reset_now) begin
      active = 1'b0;
      clear();
    end else begin
      if (droop.release_cycle == s.cycle) begin
        active = 1'b1;
        clear();
      end
      since_release = s.cycle - droop.release_cycle;
      if (regs_window() != WindowReset)
        error($sformatf("cycle %0d: window of %0d cycles, the counter model needs %0d", s.cycle, regs_window(),
                        WindowReset));

      // Inputs of this cycle
      foreach (s.core_out[c]) begin
        if (s.core_out[c].stretch != 0) running[CntStretch+c]++;
        if (s.core_out[c].dispatch < 15) running[CntDispLow+c]++;
        if (droop.evt_now[c]) running[CntDroopEvt+c]++;
      end

      // Window strobe, and counter i updated with the inputs up to w + i
      if (since_release % WindowReset == WindowReset - 1) begin
        strobes.push_back(s.cycle);
        window_updates++;
      end
      while (strobes.size() > 0 && strobes[0] + 127 < s.cycle) void'(strobes.pop_front());
      foreach (strobes[n]) begin
        longint unsigned i = s.cycle - strobes[n];
        if (i < Counters) begin
          update_t u;
          u.strobe = strobes[n];
          u.value = running[i] & 32'hFFFF_FFFF;
          updates[i].push_back(u);
          if (updates[i].size() > 4) void'(updates[i].pop_front());
        end
      end
    end

    // Reads requested in this cycle
    while (reads.size() > 0 && reads[0].request <= s.cycle) begin
      read_t r = reads.pop_front();
      if (r.request == s.cycle) check_read(r);
      else error($sformatf("counter read requested in cycle %0d was not checked in order", r.request));
    end
  endfunction

  function int unsigned regs_window();
    return droop.regs.get(RegWindowCycles) & 16'hFFFF;
  endfunction

  virtual function void report();
    $display("%s: %0d reads checked, %0d of droop-event counters (%0d non-zero), %0d during the array clear, %0d during an update",
             name, reads_checked, event_reads, nonzero_event_reads, clear_reads, update_reads);
    $display("%s: %0d reads in the last old-value cycle, %0d in the first new-value cycle, %0d of unused indices, %0d window updates",
             name, old_edge_reads, new_edge_reads, unused_reads, window_updates);
  endfunction
endclass

`endif
