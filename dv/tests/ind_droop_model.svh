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
      foreach (hyst_bit[c][l]) hyst_bit[c][l] = 1'b0;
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

    // Level, hold count and carry at the edge
    next_action = (mode >> 4) & 3;
    foreach (level[c]) begin
      int unsigned d = c / 4;
      int unsigned target = (req[c] > prop[d]) ? req[c] : prop[d];
      int unsigned hold_time = regs.get(dom_addr(d, DomHoldTime)) & 16'hFFFF;
      int unsigned next_level;
      if (prop[d] > req[c] && target > level[c]) propagated++;
      if (target > level[c]) begin
        next_level = target;
        hold[c] = 0;
      end else if (target == level[c]) begin
        next_level = level[c];
        hold[c] = 0;
      end else if (hold[c] + 1 >= hold_time) begin
        next_level = level[c] - 1;
        hold[c] = 0;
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
