// Dispatch ramp cycle model

`ifndef IND_RAMP_MODEL_SVH
`define IND_RAMP_MODEL_SVH
`include "ind_droop_model.svh"
`include "ind_pred_model.svh"

class ind_ramp_model extends kpc_ref_model;
  ind_capture cap;
  kpc_droop_model droop;  // droop limit of each cycle, 15 when absent
  ind_droop_model idroop;  // used instead of droop when set
  ind_pred_model ipred;  // prediction limit of the core's domain, 15 when absent

  // Ramped value, ramp count and the dispatch expected in the next cycle
  int unsigned ramp[MaxCores];
  int unsigned count[MaxCores];
  int unsigned disp_next[MaxCores];
  bit pred_low[MaxCores];  // last drop taken from the prediction limit, release not finished

  // Idle flags from the estimate records
  typedef struct {
    longint unsigned cycle;
    int unsigned lw;
  } strobe_t;
  strobe_t strobes[MaxCores][$];
  int unsigned run_min[MaxCores];
  bit idle[MaxCores];
  bit idle_prev[MaxCores];

  // Wake stagger
  bit wake_pend[MaxCores];
  int unsigned stagger_count[MaxDomains];
  int unsigned rr_ptr[MaxDomains];

  bit seen_reset = 1'b0;
  bit in_reset = 1'b1;

  // Figures
  longint unsigned cycles = 0, steps_up = 0, drops = 0, throttled = 0, droop_limited = 0, dom_checks = 0;
  longint unsigned zero_cap = 0, idle_core_cycles = 0, wake_requests = 0, grants = 0, blocked = 0;
  longint unsigned idle_rises = 0;
  longint unsigned pred_limited = 0, pred_target = 0, pred_ramping = 0, pred_steps_up = 0, both_min = 0;
  longint unsigned pred_with_peak = 0, pred_with_guard = 0, pred_with_both = 0;
  longint unsigned pred_below_others = 0, pred_above_others = 0;

  function new(ind_capture cap, kpc_droop_model droop = null);
    super.new("ind_ramp_model");
    this.cap = cap;
    this.droop = droop;
    reset_state();
  endfunction

  function void reset_state();
    foreach (ramp[c]) begin
      ramp[c] = KpcDefaultCfg.DispatchReset;
      count[c] = 0;
      disp_next[c] = KpcDefaultCfg.DispatchReset;
      pred_low[c] = 1'b0;
      strobes[c].delete();
      run_min[c] = 15;
      idle[c] = 1'b0;
      idle_prev[c] = 1'b0;
      wake_pend[c] = 1'b0;
    end
    foreach (stagger_count[d]) begin
      stagger_count[d] = 65535;
      rr_ptr[d] = 3;
    end
  endfunction

  // Lowest limit of the deltas a grant in cycle g takes: the latest strobe before g
  function int unsigned taken_lw(int unsigned c, longint unsigned g, output bit found);
    found = 1'b0;
    for (int i = strobes[c].size() - 1; i >= 0; i--) begin
      if (strobes[c][i].cycle + 1 <= g) begin
        found = 1'b1;
        return strobes[c][i].lw;
      end
    end
    return 15;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r;
    bit requesting[MaxCores];
    bit unblocked[MaxCores];
    if (cap == null) return;
    r = cap.take(s.cycle);
    if (!r.valid) return;

    // Reset holds the pins at DispatchReset and restarts every ramp there
    if (!r.rst_n) begin
      if (seen_reset && in_reset) begin
        foreach (s.core_out[c]) begin
          checks++;
          if (s.core_out[c].dispatch != disp_t'(KpcDefaultCfg.DispatchReset))
            error($sformatf("cycle %0d in reset: core %0d dispatch %0d", s.cycle, c, s.core_out[c].dispatch));
        end
      end
      seen_reset = 1'b1;
      in_reset = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;
    in_reset = 1'b0;

    // Stretch flags of the domains follow the stretch pins in the same cycle
    for (int d = 0; d < MaxDomains; d++) begin
      bit any = 1'b0;
      for (int c = 4 * d; c < 4 * d + 4; c++) any |= (s.core_out[c].stretch != 0);
      checks++;
      dom_checks++;
      if (r.dom_stretch[d] !== any)
        error($sformatf("cycle %0d: domain %0d stretch flag %0b, stretch pins %0d %0d %0d %0d", s.cycle, d,
                        r.dom_stretch[d], s.core_out[4*d].stretch, s.core_out[4*d+1].stretch,
                        s.core_out[4*d+2].stretch, s.core_out[4*d+3].stretch));
    end

    cycles++;

    // Lowest pin limit over each core's measured window, the strobe cycle in both windows
    foreach (s.core_out[c]) begin
      int unsigned v = s.core_out[c].dispatch;
      if (v < run_min[c]) run_min[c] = v;
      if (s.evt_valid[c]) begin
        strobe_t st;
        st.cycle = s.cycle;
        st.lw = run_min[c];
        strobes[c].push_back(st);
        if (strobes[c].size() > 4) void'(strobes[c].pop_front());
        run_min[c] = v;
      end
    end

    // Idle flag of a record's core changes in the record cycle g + 11
    if (r.est.valid && r.est.core < MaxCores) begin
      int unsigned c = r.est.core;
      longint unsigned g = s.cycle - 11;
      ind_probe_t rt = cap.take(s.cycle - 2);
      bit found;
      int unsigned lw = taken_lw(c, g, found);
      bit now_idle = (longint'(r.est.dyn) * 15 < longint'(rt.glob.idle_thr) * lw);
      if (!found) error($sformatf("cycle %0d: record of core %0d with no strobe before its grant", s.cycle, c));
      if (!rt.valid) error($sformatf("cycle %0d: no probe record for cycle %0d", s.cycle, s.cycle - 2));
      if (now_idle && !idle[c]) idle_rises++;
      idle[c] = now_idle;
    end

    // Wake requests: leaving idle now or still pending, dropped while idle
    foreach (idle[c]) begin
      if (idle[c]) begin
        wake_pend[c] = 1'b0;
        idle_core_cycles++;
      end else if (idle_prev[c]) begin
        wake_pend[c] = 1'b1;
        wake_requests++;
      end
      requesting[c] = wake_pend[c];
      unblocked[c] = !requesting[c];
      idle_prev[c] = idle[c];
    end

    // One grant per domain, round robin after the pointer, spaced by the stagger interval
    for (int d = 0; d < MaxDomains; d++) begin
      int granted = -1;
      if (stagger_count[d] + 1 >= r.glob.stagger_interval) begin
        for (int k = 1; k <= 4; k++) begin
          int unsigned pos = (rr_ptr[d] + k) % 4;
          if (requesting[4*d+pos]) begin
            granted = pos;
            break;
          end
        end
      end
      if (granted >= 0) begin
        rr_ptr[d] = granted;
        stagger_count[d] = 0;
        unblocked[4*d+granted] = 1'b1;
        wake_pend[4*d+granted] = 1'b0;
        grants++;
      end else if (stagger_count[d] < 65535) stagger_count[d]++;
    end

    foreach (s.core_out[c]) begin
      int unsigned d = c / 4;
      int unsigned target = 15;
      int unsigned g = r.guard_cap[c];
      int unsigned ri = r.glob.ramp_interval;
      int unsigned lim = 15;
      bit pred_min = 1'b0;

      // Pins against the value loaded at the last edge
      checks++;
      if (s.core_out[c].dispatch != disp_t'(disp_next[c]))
        error($sformatf("cycle %0d: core %0d dispatch %0d, model %0d (ramp %0d, count %0d, idle %0b, wake pending %0b)",
                        s.cycle, c, s.core_out[c].dispatch, disp_next[c], ramp[c], count[c], idle[c], wake_pend[c]));

      // Slow target, with a guard cap of 0 taken as 1
      if (r.peak_thr[d]) begin
        target = r.glob.throttle_level;
        throttled++;
      end
      if (g == 0) begin
        g = 1;
        zero_cap++;
      end
      if (g < target) target = g;
      if (idle[c] && r.glob.wake_level < target) target = r.glob.wake_level;

      // Prediction limit of the domain joins the slow target
      if (ipred != null) begin
        bit capped = g < 15;
        if (ipred.lim_now[d] < 15 && (r.peak_thr[d] || capped)) begin
          if (r.peak_thr[d] && capped) pred_with_both++;
          else if (r.peak_thr[d]) pred_with_peak++;
          else pred_with_guard++;
          if (ipred.lim_now[d] < target) pred_below_others++;
          else if (ipred.lim_now[d] > target) pred_above_others++;
        end
        pred_min = ipred.lim_now[d] < target;
        if (pred_min) begin
          target = ipred.lim_now[d];
          pred_target++;
        end
        if (pred_min || (ipred.lim_now[d] == target && target < 15)) both_min++;
      end

      // Ramp step at this edge
      if (!unblocked[c]) blocked++;
      if (target < ramp[c]) begin
        ramp[c] = target;
        count[c] = 0;
        drops++;
        pred_low[c] = pred_min;
      end else if (target == ramp[c] || !unblocked[c]) count[c] = 0;
      else if (ri == 0) begin
        ramp[c] = target;
        count[c] = 0;
        steps_up++;
        if (pred_low[c]) pred_steps_up++;
      end else if (count[c] + 1 >= ri) begin
        ramp[c]++;
        count[c] = 0;
        steps_up++;
        if (pred_low[c]) pred_steps_up++;
      end else count[c]++;
      if (ramp[c] >= target && !pred_min) pred_low[c] = 1'b0;

      // Droop limit of this cycle bounds the next pin value
      if (idroop != null) lim = idroop.lim_now[c];
      else if (droop != null) lim = droop.lim_prev[c];
      if (lim < ramp[c]) droop_limited++;
      disp_next[c] = (lim < ramp[c]) ? lim : ramp[c];
      if (ipred != null && ramp[c] < lim) begin
        if (pred_min && ramp[c] == target) pred_limited++;
        else if (pred_low[c] && ramp[c] < target) pred_ramping++;
      end
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles, %0d ramp steps up, %0d drops, %0d throttled and %0d droop-limited core-cycles, %0d domain stretch checks",
             name, checks, errors, cycles, steps_up, drops, throttled, droop_limited, dom_checks);
    $display("%s: %0d idle core-cycles, %0d idle rises, %0d wake requests, %0d grants, %0d blocked core-cycles",
             name, idle_core_cycles, idle_rises, wake_requests, grants, blocked);
    if (ipred != null)
      $display("%s: %0d core-cycles with the prediction limit lowest in the target (%0d lowest or tied), %0d pins held at it, %0d pins in a paced prediction release, %0d release steps",
               name, pred_target, both_min, pred_limited, pred_ramping, pred_steps_up);
    if (ipred != null)
      $display("%s: prediction limit beside a peak throttle only %0d, a guard cap only %0d, both %0d core-cycles, below them %0d, above them %0d",
               name, pred_with_peak, pred_with_guard, pred_with_both, pred_below_others, pred_above_others);
  endfunction
endclass

`endif
