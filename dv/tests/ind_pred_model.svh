// Droop prediction cycle model

`ifndef IND_PRED_MODEL_SVH
`define IND_PRED_MODEL_SVH

// Averages, masks, domain rises, levels and hold counts, from the slot pins,
// the core pins, the clock-generator handshake and the register mirror
class ind_pred_model extends kpc_ref_model;
  localparam int unsigned FastMax = 255;
  localparam int unsigned SlowMax = 4095;
  localparam int unsigned SlotMax = 15;
  localparam int unsigned LatencyBound = 5;

  kpc_reg_ref regs;

  // Per core
  int unsigned in_reg[MaxCores];
  int unsigned fast[MaxCores];
  int unsigned slow[MaxCores];
  int unsigned mask[MaxCores];
  int unsigned disp_reg[MaxCores];
  int unsigned stretch_reg[MaxCores];

  // Per domain
  int rise[MaxDomains];
  int unsigned level[MaxDomains];
  int unsigned hold[MaxDomains];
  int unsigned ratio_reg[MaxDomains];
  int unsigned ratio[MaxDomains];  // locked ratio the unit sees
  bit lock_prev[MaxDomains];

  // Values of the cycle just processed
  int unsigned lim_now[MaxDomains];
  int unsigned level_now[MaxDomains];  // level register, as the telemetry sees it
  bit evt_now[MaxDomains];             // level left 0 in this cycle
  bit over_now[MaxDomains];
  bit reset_now = 1'b1;

  // Reset tracking from the pin, counting the cycle of the rise as 1
  int unsigned rel = 0;
  bit seen_reset = 1'b0;
  longint unsigned release_cycle = 0;
  int unsigned releases = 0;

  // Triggers waiting for the dispatch pins of their domain
  typedef struct {
    int unsigned domain;
    longint unsigned edge0;  // cycle whose end samples the slot count that takes R over
    int unsigned limit;
  } trigger_t;
  trigger_t waiting[$];
  int unsigned latency_hist[int];

  // Figures
  longint unsigned cycles = 0, over_cycles = 0, level_cycles = 0, entries = 0, raises = 0, steps_down = 0;
  longint unsigned mask_starts = 0, masked_updates = 0, disp_starts = 0, stretch_starts = 0, ratio_starts = 0;
  longint unsigned latencies = 0, prelimited = 0, disabled_over = 0, over_below_entry = 0, moved_limits = 0;
  int max_rise = 0;
  int min_rise = 0;
  int unsigned max_latency = 0;
  int unsigned max_level = 0;
  longint unsigned dom_entries[MaxDomains];
  longint unsigned dom_over[MaxDomains];

  // Enable changes seen by the unit, and what each domain was doing then
  bit en_prev = 1'b0;
  int unsigned enables = 0, disables = 0;
  int unsigned enables_over = 0;   // enabled with a domain over its threshold
  int unsigned disables_held = 0;  // disabled with a domain above level 0
  int unsigned disables_over = 0;  // disabled with a held domain still over its threshold

  function new(kpc_reg_ref regs);
    super.new("ind_pred_model");
    this.regs = regs;
    reset_state();
  endfunction

  function void reset_state();
    foreach (in_reg[c]) begin
      in_reg[c] = 0;
      fast[c] = 0;
      slow[c] = 0;
      mask[c] = 0;
      disp_reg[c] = 15;
      stretch_reg[c] = 0;
    end
    en_prev = 1'b0;
    foreach (rise[d]) begin
      rise[d] = 0;
      level[d] = 0;
      hold[d] = 0;
      ratio_reg[d] = 0;
      ratio[d] = KpcDefaultCfg.BootRatio;
      lock_prev[d] = 1'b0;
      lim_now[d] = 15;
      level_now[d] = 0;
      evt_now[d] = 1'b0;
      over_now[d] = 1'b0;
    end
    waiting.delete();
  endfunction

  // Settings of the current cycle
  function bit enabled();
    logic [31:0] mode = regs.get(RegMode);
    return mode[ModePredEn];
  endfunction

  function int unsigned fast_shift();
    return regs.get(RegPredShift) & 32'h7;
  endfunction

  function int unsigned slow_shift();
    return (regs.get(RegPredShift) >> 8) & 32'hF;
  endfunction

  function int unsigned table_limit(int unsigned lvl);
    return (regs.get(RegPredDisp) >> (4 * (lvl - 1))) & 32'hF;
  endfunction

  function int unsigned dom_hold(int unsigned d);
    return regs.get(dom_addr(d, DomPred)) & 32'hFFFF;
  endfunction

  function int unsigned dom_thr(int unsigned d);
    return (regs.get(dom_addr(d, DomPred)) >> 16) & 32'h3FF;
  endfunction

  function int unsigned dom_entry(int unsigned d);
    return (regs.get(dom_addr(d, DomPred)) >> 28) & 32'h3;
  endfunction

  // Whole slots of an accumulator, clipped at 15
  static function int unsigned whole(int unsigned acc, int unsigned shift);
    int unsigned v = acc >> shift;
    return (v > SlotMax) ? SlotMax : v;
  endfunction

  // Domain over its threshold with the registered rise, 1/16 slot against whole slots
  function bit over_thr(int unsigned d);
    return 16 * rise[d] > int'(dom_thr(d));
  endfunction

  // Pins of a domain against the waiting triggers
  // The pins load the limit of the cycle before, so once the level register holds the entry a trigger
  // waits for that limit, and a table write in the wait moves it. A level back at 0 keeps the last one.
  function void check_latency(const ref kpc_snap_t s);
    trigger_t keep[$];
    foreach (waiting[i]) begin
      trigger_t w = waiting[i];
      bit low = 1'b1;
      int unsigned edges = int'(s.cycle - w.edge0) - 1;
      if (s.cycle >= w.edge0 + 5 && level_now[w.domain] > 0 && lim_now[w.domain] != w.limit) begin
        moved_limits++;
        w.limit = lim_now[w.domain];
      end
      for (int c = 4 * w.domain; c < 4 * w.domain + 4; c++) if (s.core_out[c].dispatch > w.limit) low = 1'b0;
      if (low) begin
        latencies++;
        checks++;
        if (latency_hist.exists(edges)) latency_hist[edges]++;
        else latency_hist[edges] = 1;
        if (edges > max_latency) max_latency = edges;
        if (edges > LatencyBound)
          error($sformatf("cycle %0d: domain %0d pins at the prediction limit %0d only %0d edges after the sampling edge of cycle %0d",
                          s.cycle, w.domain, w.limit, edges, w.edge0));
      end else if (edges >= LatencyBound) begin
        checks++;
        error($sformatf("cycle %0d: domain %0d pins %0d %0d %0d %0d above the prediction limit %0d, %0d edges after the sampling edge of cycle %0d",
                        s.cycle, w.domain, s.core_out[4*w.domain].dispatch, s.core_out[4*w.domain+1].dispatch,
                        s.core_out[4*w.domain+2].dispatch, s.core_out[4*w.domain+3].dispatch, w.limit, edges + 1,
                        w.edge0));
      end else keep.push_back(w);
    end
    waiting = keep;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    int unsigned kf, ks, m_load;
    bit en;
    int next_rise[MaxDomains];

    if (!s.rst_n || s.rst_pulse) seen_reset = 1'b1;
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    if (!seen_reset) return;

    // Block in reset: every register at its reset value
    if (rel <= regs.rst_sync_stages) begin
      reset_state();
      reset_now = 1'b1;
      return;
    end
    reset_now = 1'b0;
    if (rel == regs.rst_sync_stages + 1) begin
      release_cycle = s.cycle;
      releases++;
    end
    cycles++;
    check_latency(s);

    en = enabled();
    kf = fast_shift();
    ks = slow_shift();
    m_load = regs.get(RegPredMask) & 32'hFF;
    if (kf > 4 || ks < 1 || ks > 8 || ks <= kf)
      error($sformatf("cycle %0d: shifts FAST %0d SLOW %0d in force, outside the accepted values", s.cycle, kf, ks));

    // Enable and disable in force from this cycle
    if (en != en_prev) begin
      bit any_over = 1'b0, any_held = 1'b0, any_held_over = 1'b0;
      foreach (level[d]) begin
        bit o = dom_entry(d) != 0 && over_thr(d);
        any_over |= o;
        any_held |= level[d] > 0;
        any_held_over |= o && level[d] > 0;
      end
      if (en) begin
        enables++;
        if (any_over) enables_over++;
      end else begin
        disables++;
        if (any_held) disables_held++;
        if (any_held_over) disables_over++;
      end
    end
    en_prev = en;

    // Prediction limit of this cycle from the level register and the table
    foreach (lim_now[d]) begin
      evt_now[d] = level[d] > 0 && level_now[d] == 0;
      level_now[d] = level[d];
      lim_now[d] = (level[d] == 0) ? 15 : table_limit(level[d]);
      if (level[d] > 0) level_cycles++;
      if (level[d] > max_level) max_level = level[d];
    end

    // Level and hold count at the edge, from the registered rise
    foreach (level[d]) begin
      int unsigned entry = dom_entry(d);
      int unsigned h = dom_hold(d);
      bit thr_hit = over_thr(d);
      bit over = en && entry != 0 && thr_hit;
      if (h == 0) h = 1;
      over_now[d] = over;
      if (thr_hit && !over) disabled_over++;
      if (over) begin
        over_cycles++;
        dom_over[d]++;
        if (entry < level[d]) over_below_entry++;
        if (entry > level[d]) begin
          trigger_t w;
          if (level[d] == 0) begin
            entries++;
            dom_entries[d]++;
          end else raises++;
          w.domain = d;
          w.edge0 = s.cycle - 3;
          w.limit = table_limit(entry);
          if (level[d] == 0) begin
            bit low = 1'b1;
            for (int c = 4 * d; c < 4 * d + 4; c++) if (s.core_out[c].dispatch > w.limit) low = 1'b0;
            if (low) prelimited++;
            else waiting.push_back(w);
          end
          level[d] = entry;
        end
        hold[d] = 0;
      end else if (level[d] == 0) hold[d] = 0;
      else if (hold[d] + 1 >= h) begin
        level[d]--;
        hold[d] = 0;
        steps_down++;
      end else hold[d]++;
    end

    // Domain rise from the accumulators of this cycle
    foreach (next_rise[d]) next_rise[d] = 0;
    foreach (fast[c]) next_rise[c/4] += int'(whole(fast[c], kf)) - int'(whole(slow[c], ks));

    // Mask starts and accumulators at the edge
    foreach (fast[c]) begin
      int unsigned d = c / 4;
      int unsigned p = s.core_out[c].dispatch;
      int unsigned l = s.core_out[c].stretch;
      bit by_disp = (p > disp_reg[c]) && (in_reg[c] == disp_reg[c]);
      bit by_stretch = l < stretch_reg[c];
      bit by_ratio = ratio[d] > ratio_reg[d];
      bit start = by_disp || by_stretch || by_ratio;
      int unsigned f_next = fast[c] + in_reg[c] - (fast[c] >> kf);
      if (mask[c] > 0) begin
        longint unsigned v = longint'(f_next) << ((ks > kf) ? ks - kf : 0);
        slow[c] = (v > SlowMax) ? SlowMax : int'(v);
        masked_updates++;
      end else begin
        slow[c] = slow[c] + in_reg[c] - (slow[c] >> ks);
      end
      fast[c] = f_next;
      if (fast[c] > FastMax || slow[c] > SlowMax)
        error($sformatf("cycle %0d: core %0d accumulators F %0d S %0d past their widths", s.cycle, c, fast[c],
                        slow[c]));
      if (start) begin
        mask[c] = m_load;
        mask_starts++;
        if (by_disp) disp_starts++;
        if (by_stretch) stretch_starts++;
        if (by_ratio) ratio_starts++;
      end else if (mask[c] > 0) mask[c]--;
      in_reg[c] = s.slots[c];
      disp_reg[c] = p;
      stretch_reg[c] = l;
    end

    foreach (rise[d]) begin
      rise[d] = next_rise[d];
      if (rise[d] > max_rise) max_rise = rise[d];
      if (rise[d] < min_rise) min_rise = rise[d];
    end

    // Locked ratio: loaded with the requested ratio in the cycle after lock is first seen
    foreach (ratio[d]) begin
      ratio_reg[d] = ratio[d];
      if (s.cg_rsp[d].lock && !lock_prev[d]) ratio[d] = s.cg_req[d].ratio;
      lock_prev[d] = s.cg_rsp[d].lock;
    end
  endfunction

  function string latency_report();
    string str = "";
    foreach (latency_hist[e]) str = {str, $sformatf(" %0d edges: %0d", e, latency_hist[e])};
    if (str == "") str = " none";
    return str;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles in %0d releases, %0d over-threshold domain-cycles, %0d entries from level 0, %0d raises, %0d release steps, max level %0d",
             name, checks, errors, cycles, releases, over_cycles, entries, raises, steps_down, max_level);
    $display("%s: %0d domain-cycles above level 0, rise %0d to %0d slots, %0d over the threshold while disabled or off, %0d over with the entry below the level",
             name, level_cycles, min_rise, max_rise, disabled_over, over_below_entry);
    $display("%s: %0d mask starts (%0d limit rises, %0d stretch falls, %0d ratio rises), %0d masked updates",
             name, mask_starts, disp_starts, stretch_starts, ratio_starts, masked_updates);
    $display("%s: %0d enables (%0d with a domain over its threshold), %0d disables (%0d with a domain above level 0, %0d of them still over)",
             name, enables, enables_over, disables, disables_held, disables_over);
    $display("%s: entries per domain %0d %0d %0d %0d %0d %0d %0d %0d", name, dom_entries[0], dom_entries[1],
             dom_entries[2], dom_entries[3], dom_entries[4], dom_entries[5], dom_entries[6], dom_entries[7]);
    $display("%s: %0d latencies measured, max %0d edges, bound %0d,%s, %0d entries already under the limit, %0d limits moved in the wait",
             name, latencies, max_latency, LatencyBound, latency_report(), prelimited, moved_limits);
  endfunction
endclass


// Prediction event and level counters of the telemetry, read over AXI
class ind_pred_count_model extends kpc_ref_model;
  localparam int unsigned First = CntPredEvt;
  localparam int unsigned Count = 2 * MaxDomains;

  ind_pred_model pred;
  kpc_reg_ref regs;

  // Input cycles counted since release, and the counter value after each window update
  typedef struct {
    longint unsigned strobe;
    longint unsigned value;
  } update_t;
  longint unsigned running[Count];
  update_t updates[Count][$];
  longint unsigned strobes[$];

  // Reads waiting for their request cycle
  typedef struct {
    longint unsigned request;
    int unsigned index;
    logic [31:0] data;
    string what;
  } read_t;
  read_t reads[$];

  longint unsigned last_cycle = 0;
  longint unsigned release_cycle = 0;
  bit active = 1'b0;

  // Figures
  longint unsigned reads_checked = 0, event_reads = 0, level_reads = 0, nonzero_reads = 0, clear_reads = 0;
  longint unsigned old_edge_reads = 0, new_edge_reads = 0, update_reads = 0, window_updates = 0;
  longint unsigned max_events = 0, max_level_cycles = 0;

  function new(ind_pred_model pred, kpc_reg_ref regs);
    super.new("ind_pred_count_model");
    this.pred = pred;
    this.regs = regs;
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
    if (index < First || index >= First + Count) begin
      error($sformatf("%s: counter %0d is not a prediction counter", what, index));
      return;
    end
    if (last_cycle != 0 && r.request <= last_cycle)
      error($sformatf("counter read with request cycle %0d queued after the model passed cycle %0d", r.request,
                      last_cycle));
    reads.push_back(r);
  endfunction

  // Value a request in cycle r reads: the update of the latest strobe w with r >= w + 5 + 4k
  function longint unsigned expected(int unsigned index, longint unsigned r, output int edge_kind);
    int unsigned k = index / 4;
    int unsigned i = index - First;
    edge_kind = 0;
    for (int n = updates[i].size() - 1; n >= 0; n--) begin
      longint unsigned w = updates[i][n].strobe;
      if (r >= w + 5 + 4 * k) begin
        if (r == w + 5 + 4 * k) edge_kind = 2;
        return updates[i][n].value;
      end
      if (r == w + 4 + 4 * k) edge_kind = 1;
    end
    return 0;
  endfunction

  function void check_read(read_t r);
    int edge_kind = 0;
    longint unsigned want = expected(r.index, r.request, edge_kind);
    reads_checked++;
    if (r.index < CntPredDom) begin
      event_reads++;
      if (want > max_events) max_events = want;
    end else begin
      level_reads++;
      if (want > max_level_cycles) max_level_cycles = want;
    end
    if (want != 0) nonzero_reads++;
    if (edge_kind == 1) old_edge_reads++;
    if (edge_kind == 2) new_edge_reads++;
    if (r.request < release_cycle + 32) clear_reads++;
    foreach (strobes[n]) if (r.request >= strobes[n] + 2 && r.request <= strobes[n] + 130) update_reads++;
    checks++;
    if (r.data !== 32'(want))
      error($sformatf("%s: counter %0d requested in cycle %0d read %0d, expected %0d", r.what, r.index, r.request,
                      r.data, want));
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    last_cycle = s.cycle;
    if (pred.reset_now) begin
      active = 1'b0;
      clear();
    end else begin
      if (!active) begin
        active = 1'b1;
        release_cycle = s.cycle;
        clear();
      end

      // Inputs of this cycle
      foreach (pred.level_now[d]) begin
        if (pred.evt_now[d]) running[d]++;
        if (pred.level_now[d] != 0) running[MaxDomains+d]++;
      end

      // Window strobe, and counter i updated with the inputs up to w + i
      if (regs.window_now) begin
        strobes.push_back(s.cycle);
        window_updates++;
      end
      while (strobes.size() > 0 && strobes[0] + First + Count < s.cycle) void'(strobes.pop_front());
      foreach (strobes[n]) begin
        longint unsigned i = s.cycle - strobes[n];
        if (i >= First && i < First + Count) begin
          update_t u;
          u.strobe = strobes[n];
          u.value = running[i-First] & 32'hFFFF_FFFF;
          updates[i-First].push_back(u);
          if (updates[i-First].size() > 4) void'(updates[i-First].pop_front());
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

  // Counts of the model so far, for the progress lines
  function longint unsigned total(int unsigned index);
    return running[index-First];
  endfunction

  virtual function void report();
    $display("%s: %0d reads checked (%0d of event counters, %0d of level counters, %0d non-zero), %0d during the array clear, %0d during an update",
             name, reads_checked, event_reads, level_reads, nonzero_reads, clear_reads, update_reads);
    $display("%s: %0d reads in the last old-value cycle, %0d in the first new-value cycle, %0d window updates, largest values read %0d events and %0d level cycles",
             name, old_edge_reads, new_edge_reads, window_updates, max_events, max_level_cycles);
  endfunction
endclass

`endif
