// Droop response testbench classes

package droop_resp_tb_pkg;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int NC = KpcDefaultCfg.NumCores;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;

  // Inputs of one cycle, as the unit sees them before a clock edge
  class resp_inputs;
    int action;
    int droop_disp[4];
    int hold_time[ND];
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

    function new();
      reset();
    endfunction

    function void reset();
      foreach (level[c]) begin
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

    // Advance one clock edge
    function void step(resp_inputs in);
      int next_level[NC];
      int next_hold[NC];
      int prop[ND];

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

      // Domain propagation level
      for (int d = 0; d < ND; d++) begin
        int m;
        m = 0;
        for (int k = 0; k < CPD; k++) if (in.req[d*CPD+k] > m) m = in.req[d*CPD+k];
        prop[d] = (m < in.prop_ceil[d]) ? m : in.prop_ceil[d];
      end

      // Level and hold count
      for (int c = 0; c < NC; c++) begin
        int t;
        int h;
        t = in.req[c];
        if (prop[c/CPD] > t) begin
          t = prop[c/CPD];
          n_prop_wins++;
        end
        h = in.hold_time[c/CPD];
        if (hold[c] > 0 && hold[c] + 1 >= h) begin
          if (t > level[c]) n_rise_at_expiry++;
          if (t == level[c]) n_equal_at_expiry++;
          if (t + 1 < level[c]) n_deep_at_expiry++;
        end
        if (t > level[c]) begin
          next_level[c] = t;
          next_hold[c]  = 0;
          n_rise++;
          if (t > level[c] + 1) n_jump++;
        end else if (t == level[c]) begin
          next_level[c] = level[c];
          next_hold[c]  = 0;
        end else if (hold[c] + 1 >= h) begin
          next_level[c] = level[c] - 1;
          next_hold[c]  = 0;
          n_step++;
          if (h == 0) n_step_hold0++;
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

    // Compare the ports with the model
    function void compare(bench_tally tally, resp_inputs in, droop_thr_t [ND-1:0] thr_pins,
                          logic [ND-1:0] dom_stretch_pins, level_t [NC-1:0] stretch_pins,
                          disp_t [NC-1:0] droop_lim_pins, logic [NC-1:0] droop_evt_pins);
      for (int d = 0; d < ND; d++) begin
        for (int l = 0; l < 3; l++) begin
          tally.checks += 2;
          if (int'(thr_pins[d].enter[l]) != enter[d][l])
            tally.fail($sformatf("domain %0d enter[%0d] %0d, expected %0d", d, l,
                                 thr_pins[d].enter[l], enter[d][l]));
          if (int'(thr_pins[d].leave[l]) != leave[d][l])
            tally.fail($sformatf("domain %0d leave[%0d] %0d, expected %0d", d, l,
                                 thr_pins[d].leave[l], leave[d][l]));
        end
        tally.checks++;
        if (dom_stretch_pins[d] !== dom_stretch(d))
          tally.fail($sformatf("domain %0d stretch flag %0b, expected %0b", d, dom_stretch_pins[d],
                               dom_stretch(d)));
      end
      for (int c = 0; c < NC; c++) begin
        tally.checks += 3;
        if (int'(stretch_pins[c]) != stretch[c])
          tally.fail($sformatf("core %0d stretch %0d, expected %0d", c, stretch_pins[c],
                               stretch[c]));
        if (int'(droop_lim_pins[c]) != droop_lim(c, in))
          tally.fail($sformatf("core %0d droop limit %0d, expected %0d", c, droop_lim_pins[c],
                               droop_lim(c, in)));
        if (droop_evt_pins[c] !== event_pulse[c])
          tally.fail($sformatf("core %0d droop event %0b, expected %0b", c, droop_evt_pins[c],
                               event_pulse[c]));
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
          n_leave_sat
      };
      return zero_counts(counts);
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
