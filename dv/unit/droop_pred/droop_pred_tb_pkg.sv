// Droop prediction testbench classes

package droop_pred_tb_pkg;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int NC = KpcDefaultCfg.NumCores;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;
  localparam int DispatchReset = KpcDefaultCfg.DispatchReset;

  // Inputs of one cycle, as the unit sees them before a clock edge
  class pred_inputs;
    bit en;
    int fast_shift;
    int slow_shift;
    int mask_len;
    int disp[3];
    int thr[ND];
    int entry[ND];
    int hold[ND];
    int ratio[ND];
    int slots[NC];
    int dispatch[NC];
    int stretch[NC];

    // Reset values of the registers, a quiet core and a locked ratio of 20
    function void defaults();
      en = 0;
      fast_shift = 2;
      slow_shift = 5;
      mask_len = 16;
      disp = '{12, 10, 8};
      foreach (thr[d]) begin
        thr[d]   = 78;
        entry[d] = 2;
        hold[d]  = 64;
        ratio[d] = 20;
      end
      foreach (slots[c]) begin
        slots[c] = 0;
        dispatch[c] = 15;
        stretch[c] = 0;
      end
    endfunction
  endclass

  // Reference model written from the droop prediction specification
  class pred_model;
    // Input register and pin history
    int a[NC];
    int last_dispatch[NC];
    int last_stretch[NC];
    int last_ratio[ND];

    // Mask counts, accumulators, domain rises, levels and hold counts
    int m[NC];
    int f[NC];
    int s[NC];
    int rise_q[ND];
    int level[ND];
    int hold[ND];
    bit event_pulse[ND];

    // Coverage of the rules, counted as the model steps
    longint unsigned n_rise_from_zero;
    longint unsigned n_rise_from_level;
    longint unsigned n_over_entry_below;
    longint unsigned n_over_at_expiry;
    longint unsigned n_release_step;
    longint unsigned n_release_hold0;
    longint unsigned n_release_hold1;
    longint unsigned n_release_hold_long;
    longint unsigned n_release_disabled;
    longint unsigned n_release_entry0;
    longint unsigned n_over_thr0;
    longint unsigned n_cycles_thr_max;
    longint unsigned n_start_limit;
    longint unsigned n_rise_below_limit;
    longint unsigned n_start_stretch;
    longint unsigned n_start_ratio;
    longint unsigned n_start_double;
    longint unsigned n_start_reload;
    longint unsigned n_start_mask0;
    longint unsigned n_start_mask_max;
    longint unsigned n_masked_update;
    longint unsigned n_masked_saturated;
    longint unsigned n_fast_above_bound;
    longint unsigned n_slow_above_bound;
    longint unsigned n_avg_clipped;
    longint unsigned n_negative_rise;
    longint unsigned n_shift_change_held;

    int last_fast_shift;
    int last_slow_shift;

    function new();
      reset();
    endfunction

    // Reset values of the specification
    function void reset();
      foreach (a[c]) begin
        a[c] = 0;
        last_dispatch[c] = DispatchReset;
        last_stretch[c] = 0;
        m[c] = 0;
        f[c] = 0;
        s[c] = 0;
      end
      foreach (level[d]) begin
        last_ratio[d] = 0;
        rise_q[d] = 0;
        level[d] = 0;
        hold[d] = 0;
        event_pulse[d] = 0;
      end
      last_fast_shift = -1;
      last_slow_shift = -1;
    endfunction

    static function int sat(longint value, int limit);
      return (value > limit) ? limit : int'(value);
    endfunction

    // Whole slots of an accumulator, clipped at 15
    static function int whole_slots(int value, int shift);
      return ((value >> shift) > 15) ? 15 : (value >> shift);
    endfunction

    // Rise of one core from its registered accumulators
    function int core_rise(int c, pred_inputs in);
      return whole_slots(f[c], in.fast_shift) - whole_slots(s[c], in.slow_shift);
    endfunction

    // Advance one clock edge
    function void step(pred_inputs in);
      int next_m[NC];
      int next_f[NC];
      int next_s[NC];
      int next_rise[ND];
      int next_level[ND];
      int next_hold[ND];

      // Mask starts and accumulators
      for (int c = 0; c < NC; c++) begin
        int d;
        bit by_limit;
        bit by_stretch;
        bit by_ratio;
        bit start;
        bit masked;
        d = c / CPD;
        by_limit = (in.dispatch[c] > last_dispatch[c]) && (a[c] == last_dispatch[c]);
        by_stretch = in.stretch[c] < last_stretch[c];
        by_ratio = in.ratio[d] > last_ratio[d];
        start = by_limit || by_stretch || by_ratio;
        masked = m[c] > 0;
        if (by_limit) n_start_limit++;
        if (in.dispatch[c] > last_dispatch[c] && a[c] < last_dispatch[c]) n_rise_below_limit++;
        if (by_stretch) n_start_stretch++;
        if (by_ratio) n_start_ratio++;
        if (int'(by_limit) + int'(by_stretch) + int'(by_ratio) > 1) n_start_double++;
        if (start && masked) n_start_reload++;
        if (start && in.mask_len == 0) n_start_mask0++;
        if (start && in.mask_len == 255) n_start_mask_max++;
        if (f[c] >= (16 << in.fast_shift)) n_fast_above_bound++;
        if (s[c] >= (16 << in.slow_shift)) n_slow_above_bound++;
        next_m[c] = start ? in.mask_len : masked ? m[c] - 1 : 0;
        next_f[c] = f[c] + a[c] - (f[c] >> in.fast_shift);
        if (masked) begin
          longint load;
          load = longint'(next_f[c]) << (in.slow_shift - in.fast_shift);
          next_s[c] = sat(load, 4095);
          n_masked_update++;
          if (load > 4095) n_masked_saturated++;
        end else begin
          next_s[c] = s[c] + a[c] - (s[c] >> in.slow_shift);
        end
      end

      // Domain rises from the registered accumulators
      for (int d = 0; d < ND; d++) begin
        next_rise[d] = 0;
        for (int k = 0; k < CPD; k++) begin
          int c;
          c = d * CPD + k;
          if ((f[c] >> in.fast_shift) > 15 || (s[c] >> in.slow_shift) > 15) n_avg_clipped++;
          next_rise[d] += core_rise(c, in);
        end
      end

      // Levels and hold counts from the registered rise
      for (int d = 0; d < ND; d++) begin
        bit over;
        int h;
        over = in.en && in.entry[d] != 0 && 16 * rise_q[d] > in.thr[d];
        h = (in.hold[d] == 0) ? 1 : in.hold[d];
        if (rise_q[d] < 0) n_negative_rise++;
        if (in.thr[d] == 1023) n_cycles_thr_max++;
        if (over && in.thr[d] == 0) n_over_thr0++;
        if (over) begin
          next_level[d] = (in.entry[d] > level[d]) ? in.entry[d] : level[d];
          next_hold[d]  = 0;
          if (level[d] == 0) n_rise_from_zero++;
          else if (in.entry[d] > level[d]) n_rise_from_level++;
          if (in.entry[d] < level[d]) n_over_entry_below++;
          if (level[d] != 0 && hold[d] + 1 >= h) n_over_at_expiry++;
        end else if (level[d] == 0) begin
          next_level[d] = 0;
          next_hold[d]  = 0;
        end else if (hold[d] + 1 >= h) begin
          next_level[d] = level[d] - 1;
          next_hold[d]  = 0;
          n_release_step++;
          if (in.hold[d] == 0) n_release_hold0++;
          if (in.hold[d] == 1) n_release_hold1++;
          if (in.hold[d] >= 200) n_release_hold_long++;
          if (!in.en) n_release_disabled++;
          if (in.en && in.entry[d] == 0) n_release_entry0++;
        end else begin
          next_level[d] = level[d];
          next_hold[d]  = hold[d] + 1;
        end
      end

      // Shift written while a domain holds a level
      if (last_fast_shift >= 0 &&
          (in.fast_shift != last_fast_shift || in.slow_shift != last_slow_shift)) begin
        for (int d = 0; d < ND; d++) if (level[d] != 0) n_shift_change_held++;
      end
      last_fast_shift = in.fast_shift;
      last_slow_shift = in.slow_shift;

      // Load the registers
      for (int c = 0; c < NC; c++) begin
        a[c] = in.slots[c];
        last_dispatch[c] = in.dispatch[c];
        last_stretch[c] = in.stretch[c];
        m[c] = next_m[c];
        f[c] = next_f[c];
        s[c] = next_s[c];
      end
      for (int d = 0; d < ND; d++) begin
        last_ratio[d] = in.ratio[d];
        event_pulse[d] = (level[d] == 0) && (next_level[d] != 0);
        rise_q[d] = next_rise[d];
        level[d] = next_level[d];
        hold[d] = next_hold[d];
      end
    endfunction

    // Prediction dispatch limit with the current table
    function int pred_lim(int d, pred_inputs in);
      return (level[d] == 0) ? 15 : in.disp[level[d]-1];
    endfunction

    function void report();
      $display("coverage: rise from 0 %0d, from a level %0d, entry below level while over %0d",
               n_rise_from_zero, n_rise_from_level, n_over_entry_below);
      $display(
          "coverage: over at expiry %0d, over at threshold 0 %0d, cycles at threshold 1023 %0d",
          n_over_at_expiry, n_over_thr0, n_cycles_thr_max);
      $display("coverage: release steps %0d (hold 0: %0d, 1: %0d, 200 or more: %0d)",
               n_release_step, n_release_hold0, n_release_hold1, n_release_hold_long);
      $display("coverage: release while disabled %0d, with entry 0 %0d", n_release_disabled,
               n_release_entry0);
      $display("coverage: mask starts by limit %0d, stretch %0d, ratio %0d, two causes %0d",
               n_start_limit, n_start_stretch, n_start_ratio, n_start_double);
      $display("coverage: limit rises below the old limit %0d, reloads %0d, M 0 %0d, M 255 %0d",
               n_rise_below_limit, n_start_reload, n_start_mask0, n_start_mask_max);
      $display("coverage: masked updates %0d (saturated %0d)", n_masked_update, n_masked_saturated);
      $display("coverage: F above bound %0d, S above bound %0d, averages clipped at 15 %0d",
               n_fast_above_bound, n_slow_above_bound, n_avg_clipped);
      $display("coverage: negative domain rise %0d, shift change with a level held %0d",
               n_negative_rise, n_shift_change_held);
    endfunction

    // Return the number of rules never exercised
    function int holes();
      longint unsigned counts[$];
      counts = '{
          n_rise_from_zero,
          n_rise_from_level,
          n_over_entry_below,
          n_over_at_expiry,
          n_release_step,
          n_release_hold0,
          n_release_hold1,
          n_release_hold_long,
          n_release_disabled,
          n_release_entry0,
          n_over_thr0,
          n_cycles_thr_max,
          n_start_limit,
          n_rise_below_limit,
          n_start_stretch,
          n_start_ratio,
          n_start_double,
          n_start_reload,
          n_start_mask0,
          n_start_mask_max,
          n_masked_update,
          n_masked_saturated,
          n_fast_above_bound,
          n_slow_above_bound,
          n_avg_clipped,
          n_negative_rise,
          n_shift_change_held
      };
      return zero_counts(counts);
    endfunction
  endclass

  // Register settings of one episode
  class pred_setting;
    rand int unsigned fast_shift;
    rand int unsigned slow_shift;
    rand int unsigned mask_len;
    rand int unsigned thr;
    rand int unsigned entry;
    rand int unsigned hold;
    rand bit          en;

    constraint shift_c {
      fast_shift <= 4;
      slow_shift inside {[1 : 8]};
      slow_shift > fast_shift;
    }
    constraint mask_c {
      mask_len dist {
        0 := 1,
        [1 : 40] :/ 5,
        255 := 1
      };
    }
    constraint thr_c {
      thr dist {
        0 := 1,
        [1 : 40] :/ 3,
        [41 : 200] :/ 4,
        1023 := 1
      };
    }
    constraint entry_c {
      entry dist {
        0 := 1,
        [1 : 3] :/ 6
      };
    }
    constraint hold_c {
      hold dist {
        0 := 1,
        1 := 1,
        [2 : 40] :/ 5,
        [200 : 400] :/ 1
      };
    }
    constraint en_c {
      en dist {
        0 := 1,
        1 := 6
      };
    }
  endclass

  // Traffic and mode settings of one episode
  class episode;
    rand int unsigned cycles;
    rand int unsigned step_rate;
    rand int unsigned drop_rate;
    rand int unsigned jitter_rate;
    rand int unsigned release_rate;
    rand int unsigned throttle_rate;
    rand int unsigned droop_rate;
    rand int unsigned ratio_rate;
    rand int unsigned write_rate;
    rand int unsigned shift_rate;
    rand bit          closed_loop;
    rand bit          reset_mid;

    constraint len_c {cycles inside {[400 : 2500]};}
    constraint rates_c {
      step_rate inside {[0 : 20]};
      drop_rate inside {[0 : 20]};
      jitter_rate inside {[0 : 100]};
      release_rate inside {[0 : 30]};
      throttle_rate inside {[0 : 30]};
      droop_rate inside {[0 : 10]};
      ratio_rate inside {[0 : 5]};
      write_rate inside {[0 : 6]};
      shift_rate inside {[0 : 2]};
    }
    constraint loop_c {
      closed_loop dist {
        0 := 1,
        1 := 3
      };
    }
    constraint reset_c {
      reset_mid dist {
        0 := 9,
        1 := 1
      };
    }
  endclass

  // Core activity, slow dispatch limits, stretch levels and ratios
  class traffic_gen;
    int demand[NC];
    int base_lim[NC];
    int droop_level[NC];
    int ratio[ND];

    function new();
      foreach (demand[c]) begin
        demand[c] = $urandom_range(6);
        base_lim[c] = 15;
        droop_level[c] = 0;
      end
      foreach (ratio[d]) ratio[d] = 20;
    endfunction

    // Advance by one cycle, rates in events per 1000 cycles
    function void next(episode ep);
      for (int c = 0; c < NC; c++) begin
        if ($urandom_range(999) < ep.step_rate) demand[c] = $urandom_range(15, 9);
        if ($urandom_range(999) < ep.drop_rate) demand[c] = $urandom_range(5);
        if ($urandom_range(999) < ep.jitter_rate) begin
          demand[c] += $urandom_range(1) ? 1 : -1;
          if (demand[c] < 0) demand[c] = 0;
          if (demand[c] > 15) demand[c] = 15;
        end
        if ($urandom_range(999) < ep.throttle_rate) base_lim[c] = $urandom_range(14, 1);
        if (base_lim[c] < 15 && $urandom_range(999) < ep.release_rate) begin
          base_lim[c] += $urandom_range(3) == 0 ? $urandom_range(15 - base_lim[c], 1) : 1;
        end
        if ($urandom_range(999) < ep.droop_rate) droop_level[c] = $urandom_range(3, 1);
        else if (droop_level[c] != 0 && $urandom_range(15) == 0) droop_level[c]--;
      end
      for (int d = 0; d < ND; d++) begin
        if ($urandom_range(999) < ep.ratio_rate) ratio[d] = $urandom_range(63);
      end
    endfunction
  endclass

endpackage
