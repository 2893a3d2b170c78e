// Droop response testbench classes

package droop_resp_tb_pkg;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int NC = KpcDefaultCfg.NumCores;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;
  localparam int StaggerReset = 64;
  localparam int CountMax = 65535;
  localparam int StaggerKinds = 7;

  // Stagger of one kind, relative to a hold time: off, 1, below, equal, above, reset value, random
  function automatic int stagger_value(int kind, int hold);
    case (kind)
      0: return 0;
      1: return 1;
      2: return (hold > 2) ? $urandom_range(hold - 1, 2) : 1;
      3: return (hold == 0) ? 1 : hold;
      4: return hold + $urandom_range(200, 1);
      5: return StaggerReset;
      default: return $urandom_range(300, 2);
    endcase
  endfunction

  // Inputs of one cycle, as the unit sees them before a clock edge
  class resp_inputs;
    int action;
    int droop_disp[4];
    int hold_time[ND];
    int stagger;
    int prop_ceil[ND];
    int droop_thr[ND][3];
    int droop_hyst[ND];
    int baseline[ND][16];
    int ratio[ND];
    int ratio_next[ND];
    bit f_busy[ND];
    int req[NC];
  endclass

  // Reference model written from the droop response specification
  class resp_model;
    int level[NC];
    int hold[NC];
    int release_count[ND];
    bit pointer_set[ND][CPD];
    int force_grant[ND];
    bit waiting[NC];
    bit carry_stretch[NC];
    bit carry_throttle[NC];
    int action;
    int stretch[NC];
    bit event_pulse[NC];
    int enter[ND][3];
    int leave[ND][3];

    // Coverage of the rules, counted as the model steps
    longint unsigned n_rise;
    longint unsigned n_jump;
    longint unsigned n_step;
    longint unsigned n_step_hold0;
    longint unsigned n_rise_at_expiry;
    longint unsigned n_equal_at_expiry;
    longint unsigned n_deep_at_expiry;
    longint unsigned n_prop_wins;
    longint unsigned n_carry_load;
    longint unsigned n_change_at_rise;
    longint unsigned n_change_at_zero;
    longint unsigned n_busy_larger;
    longint unsigned n_leave_sat;
    longint unsigned n_slot_step;
    longint unsigned n_wait;
    longint unsigned n_grant_pos[CPD];
    longint unsigned n_wait_rise;
    longint unsigned n_wait_deeper;
    longint unsigned n_wait_hold_raised;
    longint unsigned n_wait_stagger_change;
    longint unsigned n_wait_action;
    longint unsigned n_wait_reset;
    longint unsigned n_rise_at_grant;
    longint unsigned n_off_together;
    longint unsigned n_pointer_open;
    int              prev_stagger;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (waiting[c]) if (waiting[c]) begin
        n_wait_reset++;
        break;
      end
      foreach (release_count[d]) begin
        release_count[d] = CountMax;
        foreach (pointer_set[d][k]) pointer_set[d][k] = (k == CPD - 1);
        force_grant[d] = -1;
      end
      prev_stagger = -1;
      foreach (level[c]) begin
        waiting[c] = 0;
        level[c] = 0;
        hold[c] = 0;
        carry_stretch[c] = 0;
        carry_throttle[c] = 0;
        stretch[c] = 0;
        event_pulse[c] = 0;
      end
      action = 0;
      foreach (enter[d, l]) begin
        enter[d][l] = 0;
        leave[d][l] = 0;
      end
    endfunction

    static function bit has_stretch(int a);
      return a != 1;
    endfunction

    static function bit has_throttle(int a);
      return a != 0;
    endfunction

    // Target of a core from the requests of its domain
    function int target(resp_inputs in, int c);
      int d;
      int m;
      int prop;
      d = c / CPD;
      m = 0;
      for (int k = 0; k < CPD; k++) if (in.req[d*CPD+k] > m) m = in.req[d*CPD+k];
      prop = (m < in.prop_ceil[d]) ? m : in.prop_ceil[d];
      return (prop > in.req[c]) ? prop : in.req[c];
    endfunction

    function bit due(resp_inputs in, int c);
      return target(in, c) < level[c] && hold[c] + 1 >= in.hold_time[c/CPD];
    endfunction

    function bit slot_free(resp_inputs in, int d);
      return in.stagger == 0 || release_count[d] + 1 >= in.stagger;
    endfunction

    // Positions that may take the slot, one for each pointer value still possible
    function bit [CPD-1:0] slot_winners(resp_inputs in, int d);
      bit [CPD-1:0] winners;
      winners = '0;
      if (in.stagger == 0 || !slot_free(in, d)) return winners;
      for (int p = 0; p < CPD; p++) begin
        if (!pointer_set[d][p]) continue;
        for (int k = 1; k <= CPD; k++) begin
          int pos;
          pos = (p + k) % CPD;
          if (due(in, d * CPD + pos)) begin
            winners[pos] = 1'b1;
            break;
          end
        end
      end
      return winners;
    endfunction

    // Copy for a second guess at the release pointer
    function resp_model copy();
      resp_model m;
      m = new this;
      return m;
    endfunction

    function bit same_domain(resp_model o, int d);
      if (release_count[d] != o.release_count[d]) return 0;
      for (int k = 0; k < CPD; k++) if (pointer_set[d][k] != o.pointer_set[d][k]) return 0;
      for (int c = d * CPD; c < (d + 1) * CPD; c++) begin
        if (level[c] != o.level[c] || hold[c] != o.hold[c] || waiting[c] != o.waiting[c]) return 0;
        if (carry_stretch[c] != o.carry_stretch[c] || carry_throttle[c] != o.carry_throttle[c])
          return 0;
        if (stretch[c] != o.stretch[c] || event_pulse[c] != o.event_pulse[c]) return 0;
      end
      return 1;
    endfunction

    // Advance one clock edge
    function void step(resp_inputs in);
      int next_level[NC];
      int next_hold[NC];
      int tgt[NC];
      bit is_due[NC];
      bit grant[NC];

      // Thresholds from the baseline of the current or larger pending ratio
      for (int d = 0; d < ND; d++) begin
        int b;
        int b_next;
        b = in.baseline[d][in.ratio[d]/4];
        b_next = in.baseline[d][in.ratio_next[d]/4];
        if (in.f_busy[d] && b_next > b) begin
          b = b_next;
          n_busy_larger++;
        end
        for (int l = 0; l < 3; l++) begin
          enter[d][l] = b + in.droop_thr[d][l];
          leave[d][l] = enter[d][l] + in.droop_hyst[d];
          if (leave[d][l] > 127) begin
            leave[d][l] = 127;
            n_leave_sat++;
          end
        end
      end

      // Targets and due cores
      for (int c = 0; c < NC; c++) begin
        tgt[c] = target(in, c);
        if (tgt[c] > in.req[c]) n_prop_wins++;
        is_due[c] = due(in, c);
        grant[c] = 0;
      end

      // Release slot of each domain
      for (int d = 0; d < ND; d++) begin
        bit [CPD-1:0] winners;
        int granted;
        bit any_wait;
        bit any_rise;
        winners = slot_winners(in, d);
        granted = 0;
        any_wait = 0;
        any_rise = 0;
        if (in.stagger == 0) begin
          for (int k = 0; k < CPD; k++) begin
            if (is_due[d*CPD+k]) begin
              grant[d*CPD+k] = 1;
              granted++;
            end
          end
        end else if (winners != '0) begin
          int pick;
          pick = -1;
          if ($countones(winners) > 1) n_pointer_open++;
          if (force_grant[d] >= 0 && winners[force_grant[d]]) pick = force_grant[d];
          for (int k = 0; k < CPD && pick < 0; k++) if (winners[k]) pick = k;
          grant[d*CPD+pick] = 1;
          granted = 1;
          n_slot_step++;
          n_grant_pos[pick]++;
        end
        force_grant[d] = -1;
        if (in.stagger == 0 && granted > 1) n_off_together++;

        // Count the cases of cores waiting for the slot
        for (int k = 0; k < CPD; k++) begin
          int c;
          c = d * CPD + k;
          if (tgt[c] > level[c]) any_rise = 1;
          if (!waiting[c]) continue;
          any_wait = 1;
          if (tgt[c] >= level[c]) n_wait_rise++;
          else if (!is_due[c]) n_wait_hold_raised++;
          else if (tgt[c] + 1 < level[c]) n_wait_deeper++;
        end
        if (any_wait && prev_stagger >= 0 && in.stagger != prev_stagger) n_wait_stagger_change++;
        if (any_wait && in.action != action) n_wait_action++;
        if (granted != 0 && any_rise) n_rise_at_grant++;

        // Release count and pointer
        if (granted != 0) begin
          release_count[d] = 0;
          for (int k = 0; k < CPD; k++) pointer_set[d][k] = grant[d*CPD+k];
        end else if (release_count[d] < CountMax) begin
          release_count[d]++;
        end
      end
      prev_stagger = in.stagger;

      // Level and hold count
      for (int c = 0; c < NC; c++) begin
        int t;
        int h;
        t = tgt[c];
        h = in.hold_time[c/CPD];
        if (hold[c] > 0 && hold[c] + 1 >= h) begin
          if (t > level[c]) n_rise_at_expiry++;
          if (t == level[c]) n_equal_at_expiry++;
          if (t + 1 < level[c]) n_deep_at_expiry++;
        end
        waiting[c] = 0;
        if (t > level[c]) begin
          next_level[c] = t;
          next_hold[c]  = 0;
          n_rise++;
          if (t > level[c] + 1) n_jump++;
        end else if (t == level[c]) begin
          next_level[c] = level[c];
          next_hold[c]  = 0;
        end else if (is_due[c] && grant[c]) begin
          next_level[c] = level[c] - 1;
          next_hold[c]  = 0;
          n_step++;
          if (h == 0) n_step_hold0++;
        end else if (is_due[c]) begin
          next_level[c] = level[c];
          next_hold[c]  = hold[c];
          waiting[c] = 1;
          n_wait++;
        end else begin
          next_level[c] = level[c];
          next_hold[c]  = hold[c] + 1;
        end
      end

      // Action register, carry, stretch and events
      for (int c = 0; c < NC; c++) begin
        bit changed;
        changed = (in.action != action);
        if (changed && level[c] == 0 && next_level[c] != 0) n_change_at_rise++;
        if (changed && level[c] != 0 && next_level[c] == 0) n_change_at_zero++;
        if (next_level[c] == 0) begin
          carry_stretch[c]  = 0;
          carry_throttle[c] = 0;
        end else if (changed && level[c] != 0) begin
          carry_stretch[c]  = carry_stretch[c] | has_stretch(action);
          carry_throttle[c] = carry_throttle[c] | has_throttle(action);
          n_carry_load++;
        end
        event_pulse[c] = (level[c] == 0) && (next_level[c] != 0);
        stretch[c] = (has_stretch(in.action) || carry_stretch[c]) ? next_level[c] : 0;
        level[c] = next_level[c];
        hold[c] = next_hold[c];
      end
      action = in.action;
    endfunction

    // Droop dispatch limit with the current table
    function int droop_lim(int c, resp_inputs in);
      if (has_throttle(action) || carry_throttle[c]) return in.droop_disp[level[c]];
      return 15;
    endfunction

    function bit dom_stretch(int d);
      for (int k = 0; k < CPD; k++) if (stretch[d*CPD+k] != 0) return 1;
      return 0;
    endfunction

    // Compare the ports of one domain with the model, report each mismatch when asked, and
    // return their number
    function int compare_domain(bench_tally tally, bit report, int d, resp_inputs in,
                                droop_thr_t [ND-1:0] thr_pins, logic [ND-1:0] dom_stretch_pins,
                                level_t [NC-1:0] stretch_pins, disp_t [NC-1:0] droop_lim_pins,
                                logic [NC-1:0] droop_evt_pins);
      string found[$];
      for (int l = 0; l < 3; l++) begin
        if (int'(thr_pins[d].enter[l]) != enter[d][l])
          found.push_back($sformatf("domain %0d enter[%0d] %0d, expected %0d", d, l,
                                    thr_pins[d].enter[l], enter[d][l]));
        if (int'(thr_pins[d].leave[l]) != leave[d][l])
          found.push_back($sformatf("domain %0d leave[%0d] %0d, expected %0d", d, l,
                                    thr_pins[d].leave[l], leave[d][l]));
      end
      if (dom_stretch_pins[d] !== dom_stretch(d))
        found.push_back($sformatf("domain %0d stretch flag %0b, expected %0b", d,
                                  dom_stretch_pins[d], dom_stretch(d)));
      for (int c = d * CPD; c < (d + 1) * CPD; c++) begin
        if (int'(stretch_pins[c]) != stretch[c])
          found.push_back($sformatf("core %0d stretch %0d, expected %0d", c, stretch_pins[c],
                                    stretch[c]));
        if (int'(droop_lim_pins[c]) != droop_lim(c, in))
          found.push_back($sformatf("core %0d droop limit %0d, expected %0d", c,
                                    droop_lim_pins[c], droop_lim(c, in)));
        if (droop_evt_pins[c] !== event_pulse[c])
          found.push_back($sformatf("core %0d droop event %0b, expected %0b", c, droop_evt_pins[c],
                                    event_pulse[c]));
      end
      if (report) begin
        tally.checks += 7 + 3 * CPD;
        foreach (found[i]) tally.fail(found[i]);
      end
      return found.size();
    endfunction

    // Take the state of one domain from another candidate
    function void take_domain(resp_model o, int d);
      release_count[d] = o.release_count[d];
      for (int k = 0; k < CPD; k++) pointer_set[d][k] = o.pointer_set[d][k];
      for (int c = d * CPD; c < (d + 1) * CPD; c++) begin
        level[c] = o.level[c];
        hold[c] = o.hold[c];
        waiting[c] = o.waiting[c];
        carry_stretch[c] = o.carry_stretch[c];
        carry_throttle[c] = o.carry_throttle[c];
        stretch[c] = o.stretch[c];
        event_pulse[c] = o.event_pulse[c];
      end
    endfunction

    function void report();
      $display("coverage: rise %0d (jump %0d), release step %0d (hold 0: %0d)", n_rise, n_jump,
               n_step, n_step_hold0);
      $display("coverage: at expiry rise %0d, equal %0d, deep %0d", n_rise_at_expiry,
               n_equal_at_expiry, n_deep_at_expiry);
      $display("coverage: propagation wins %0d, carry loads %0d", n_prop_wins, n_carry_load);
      $display("coverage: action change at rise from 0 %0d, at drop to 0 %0d", n_change_at_rise,
               n_change_at_zero);
      $display("coverage: f_busy larger entry %0d, leave saturated %0d", n_busy_larger,
               n_leave_sat);
      $display("coverage: slot steps %0d at positions %0d %0d %0d %0d, waiting core cycles %0d",
               n_slot_step, n_grant_pos[0], n_grant_pos[1], n_grant_pos[2], n_grant_pos[3],
               n_wait);
      $display("coverage: waiting core rises %0d, falls deeper %0d, hold raised %0d", n_wait_rise,
               n_wait_deeper, n_wait_hold_raised);
      $display("coverage: while cores wait stagger change %0d, action change %0d, reset %0d",
               n_wait_stagger_change, n_wait_action, n_wait_reset);
      $display("coverage: rise beside a grant %0d, stagger off with several steps %0d",
               n_rise_at_grant, n_off_together);
      $display("coverage: pointer open after stagger 0, %0d slot choices", n_pointer_open);
    endfunction

    // Return the number of rules never exercised
    function int holes();
      longint unsigned counts[$];
      counts = '{
          n_jump,
          n_step_hold0,
          n_rise_at_expiry,
          n_equal_at_expiry,
          n_deep_at_expiry,
          n_prop_wins,
          n_carry_load,
          n_change_at_rise,
          n_change_at_zero,
          n_busy_larger,
          n_leave_sat,
          n_slot_step,
          n_wait,
          n_grant_pos[0],
          n_grant_pos[1],
          n_grant_pos[2],
          n_grant_pos[3],
          n_wait_rise,
          n_wait_deeper,
          n_wait_hold_raised,
          n_wait_stagger_change,
          n_wait_action,
          n_wait_reset,
          n_rise_at_grant,
          n_off_together
      };
      return zero_counts(counts);
    endfunction
  endclass

  // Model of the unit with candidates for domains whose release pointer is open
  //
  // With the stagger off several cores of a domain may be granted in one cycle, and the pointer
  // may then hold any of their positions. When the stagger is on again and the pointer decides
  // which due core takes the slot, the domain gets one candidate model for each choice, and the
  // pins of the domain rule out the wrong ones. The main model holds every other domain.
  class resp_tracker;
    localparam int MaxCandidates = 16;

    resp_model       main_model;
    resp_model       cands[ND][$];
    longint unsigned n_forks;
    int              most;

    function new();
      main_model = new();
      n_forks = 0;
      most = 1;
    endfunction

    function resp_model main();
      return main_model;
    endfunction

    function void reset();
      main_model.reset();
      for (int d = 0; d < ND; d++) cands[d].delete();
    endfunction

    function bit any_waiting(int d);
      for (int k = 0; k < CPD; k++) if (main_model.waiting[d*CPD+k]) return 1;
      return 0;
    endfunction

    // Split the candidates of a domain on each open choice of the slot
    function void split(bench_tally tally, resp_inputs in, int d);
      resp_model grown[$];
      foreach (cands[d][i]) begin
        bit [CPD-1:0] winners;
        winners = cands[d][i].slot_winners(in, d);
        if ($countones(winners) < 2) begin
          grown.push_back(cands[d][i]);
          continue;
        end
        n_forks++;
        for (int k = 0; k < CPD; k++) begin
          resp_model m;
          if (!winners[k]) continue;
          m = cands[d][i].copy();
          m.force_grant[d] = k;
          grown.push_back(m);
        end
      end
      if (grown.size() > MaxCandidates) begin
        tally.fail($sformatf("domain %0d has %0d candidate models, more than %0d", d,
                             grown.size(), MaxCandidates));
        while (grown.size() > MaxCandidates) void'(grown.pop_back());
      end
      if (grown.size() > most) most = grown.size();
      cands[d] = grown;
    endfunction

    // Step the main model and every candidate
    function void step(bench_tally tally, resp_inputs in);
      for (int d = 0; d < ND; d++) begin
        if (cands[d].size() == 0) begin
          if ($countones(main_model.slot_winners(in, d)) < 2) continue;
          cands[d].push_back(main_model.copy());
        end
        split(tally, in, d);
      end
      main_model.step(in);
      for (int d = 0; d < ND; d++) foreach (cands[d][i]) cands[d][i].step(in);
    endfunction

    // Compare each domain, keep the candidates that match its pins, and report the first one
    // when none does
    function void compare(bench_tally tally, resp_inputs in, droop_thr_t [ND-1:0] thr_pins,
                          logic [ND-1:0] dom_stretch_pins, level_t [NC-1:0] stretch_pins,
                          disp_t [NC-1:0] droop_lim_pins, logic [NC-1:0] droop_evt_pins);
      for (int d = 0; d < ND; d++) begin
        resp_model kept[$];
        if (cands[d].size() == 0) begin
          void'(main_model.compare_domain(tally, 1'b1, d, in, thr_pins, dom_stretch_pins,
                                          stretch_pins, droop_lim_pins, droop_evt_pins));
          continue;
        end
        foreach (cands[d][i]) begin
          bit seen;
          if (cands[d][i].compare_domain(tally, 1'b0, d, in, thr_pins, dom_stretch_pins,
                                         stretch_pins, droop_lim_pins, droop_evt_pins) != 0)
            continue;
          seen = 0;
          foreach (kept[j]) if (kept[j].same_domain(cands[d][i], d)) seen = 1;
          if (!seen) kept.push_back(cands[d][i]);
        end
        if (kept.size() == 0) kept.push_back(cands[d][0]);
        void'(kept[0].compare_domain(tally, 1'b1, d, in, thr_pins, dom_stretch_pins,
                                     stretch_pins, droop_lim_pins, droop_evt_pins));
        if (kept.size() == 1) begin
          main_model.take_domain(kept[0], d);
          cands[d].delete();
        end else begin
          cands[d] = kept;
        end
      end
    endfunction
  endclass

  // Register settings of one domain for one episode
  class dom_setting;
    rand int unsigned hold_time;
    rand int unsigned prop_ceil;
    rand int unsigned thr1;
    rand int unsigned thr2;
    rand int unsigned thr3;
    rand int unsigned hyst;

    constraint hold_c {
      hold_time dist {
        0 := 1,
        1 := 2,
        [2 : 8] := 6,
        [9 : 40] := 2,
        [200 : 400] := 1
      };
    }
    constraint prop_c {prop_ceil <= 3;}
    constraint thr_c {
      thr1 <= 63;
      thr2 <= 63;
      thr3 <= 63;
      hyst <= 63;
      hyst dist {
        0 := 1,
        [1 : 8] := 6,
        [40 : 63] := 1
      };
    }
  endclass

  // Traffic and mode settings of one episode
  class episode;
    rand int unsigned cycles;
    rand int unsigned action;
    rand int unsigned core_rate;
    rand int unsigned dom_rate;
    rand int unsigned all_rate;
    rand int unsigned max_dur;
    rand int unsigned action_rate;
    rand int unsigned ratio_rate;
    rand int unsigned write_rate;
    rand int unsigned stagger_kind;
    rand int unsigned stagger_rate;
    rand bit          reset_mid;

    constraint len_c {cycles inside {[300 : 3000]};}
    constraint action_c {
      action dist {
        0 := 4,
        1 := 4,
        2 := 4,
        3 := 1
      };
    }
    constraint rates_c {
      core_rate inside {[0 : 60]};
      dom_rate inside {[0 : 20]};
      all_rate inside {[0 : 3]};
      max_dur inside {[1 : 60]};
      action_rate inside {[0 : 10]};
      ratio_rate inside {[0 : 20]};
      write_rate inside {[0 : 5]};
    }
    constraint stagger_c {
      stagger_kind inside {[0 : StaggerKinds - 1]};
      stagger_rate dist {
        0 := 2,
        [1 : 20] := 3,
        [100 : 300] := 1
      };
    }
    constraint reset_c {
      reset_mid dist {
        0 := 9,
        1 := 1
      };
    }
  endclass

  // Request generator with droop episodes per core, per domain and socket-wide
  class req_gen;
    int level [NC];
    int remain[NC];

    function new();
      foreach (level[c]) begin
        level[c]  = 0;
        remain[c] = 0;
      end
    endfunction

    function void start(int c, int lvl, int dur);
      level[c]  = lvl;
      remain[c] = dur;
    endfunction

    // Advance by one cycle, rates in events per 1000 cycles
    function void next(episode ep);
      for (int c = 0; c < NC; c++) begin
        if (remain[c] > 0) remain[c]--;
        else if (level[c] != 0) level[c] = ($urandom_range(3) == 0) ? $urandom_range(3) : 0;
        if ($urandom_range(999) < ep.core_rate)
          start(c, $urandom_range(3), $urandom_range(ep.max_dur, 1));
      end
      for (int d = 0; d < ND; d++) begin
        if ($urandom_range(999) < ep.dom_rate) begin
          int lvl;
          int dur;
          lvl = $urandom_range(3, 1);
          dur = $urandom_range(ep.max_dur, 1);
          for (int k = 0; k < CPD; k++) if ($urandom_range(1) == 0) start(d * CPD + k, lvl, dur);
        end
      end
      if ($urandom_range(999) < ep.all_rate) begin
        int lvl;
        int dur;
        lvl = $urandom_range(3, 1);
        dur = $urandom_range(ep.max_dur, 1);
        for (int c = 0; c < NC; c++) start(c, lvl, dur);
      end
    endfunction
  endclass

endpackage
