// Droop path testbench classes

package droop_path_tb_pkg;
  import kpc_pkg::*;
  import droop_resp_tb_pkg::*;

  localparam int NT = KpcDefaultCfg.NumTaps;

  typedef bit [NT-1:0] code_t;

  // Majority bubble correction and ones count, from the specification
  function automatic int code_count(code_t code);
    int n;
    n = 0;
    for (int i = 0; i < NT; i++) begin
      bit v;
      if (i == 0 || i == NT - 1) v = code[i];
      else v = (int'(code[i-1]) + int'(code[i]) + int'(code[i+1])) >= 2;
      n += int'(v);
    end
    return n;
  endfunction

  // Front end of one core
  class fe_model;
    code_t code_reg;
    int    count;
    bit    hyst     [3];

    function new();
      reset();
    endfunction

    function void reset();
      code_reg = '1;
      count = NT;
      foreach (hyst[l]) hyst[l] = 0;
    endfunction

    // Requested level from the count register, thresholds and hysteresis
    function int level(int enter[3], int leave[3], bit en, output bit active[3]);
      int lvl;
      lvl = 0;
      for (int l = 0; l < 3; l++) begin
        active[l] = en && (count < enter[l] || (hyst[l] && count < leave[l]));
        if (active[l]) lvl = l + 1;
      end
      return lvl;
    endfunction

    function void step(code_t code, bit active[3]);
      count = code_count(code_reg);
      code_reg = code;
      foreach (hyst[l]) hyst[l] = active[l];
    endfunction
  endclass

  // Inputs of the dispatch ramp limiter for one cycle
  class ramp_inputs;
    int throttle_level;
    int wake_level;
    int ramp_interval;
    int stagger_interval;
    bit peak[ND];
    int pred[ND];
    int guard[NC];
    bit idle[NC];
  endclass

  // Dispatch ramp limiter, from the specification
  class ramp_model;
    int ramp[NC];
    int count[NC];
    bit pending[NC];
    bit idle_prev[NC];
    int stagger[ND];
    int pointer[ND];
    int dispatch[NC];

    longint unsigned n_drop;
    longint unsigned n_step;
    longint unsigned n_jump;
    longint unsigned n_blocked;
    longint unsigned n_grant;
    longint unsigned n_grant_first;
    longint unsigned n_guard_zero;
    longint unsigned n_idle_cancel;
    longint unsigned n_pred_least;

    function new(int reset_value);
      reset(reset_value);
    endfunction

    function void reset(int reset_value);
      foreach (ramp[c]) begin
        ramp[c] = reset_value;
        count[c] = 0;
        pending[c] = 0;
        idle_prev[c] = 0;
        dispatch[c] = reset_value;
      end
      foreach (stagger[d]) begin
        stagger[d] = 65535;
        pointer[d] = CPD - 1;
      end
    endfunction

    static function int min2(int a, int b);
      return (a < b) ? a : b;
    endfunction

    function int target(int c, ramp_inputs in);
      int t;
      int g;
      t = in.peak[c/CPD] ? in.throttle_level : 15;
      g = (in.guard[c] == 0) ? 1 : in.guard[c];
      t = min2(t, g);
      if (in.idle[c]) t = min2(t, in.wake_level);
      return min2(t, in.pred[c/CPD]);
    endfunction

    function void step(ramp_inputs in, int droop_lim[NC]);
      bit request[NC];
      bit grant  [NC];

      // Wake requests and one grant per domain
      for (int c = 0; c < NC; c++) begin
        request[c] = !in.idle[c] && (pending[c] || idle_prev[c]);
        grant[c]   = 0;
        if (pending[c] && in.idle[c]) n_idle_cancel++;
        if (in.guard[c] == 0) n_guard_zero++;
      end
      for (int d = 0; d < ND; d++) begin
        bit granted;
        granted = 0;
        if (stagger[d] + 1 >= in.stagger_interval) begin
          for (int k = 1; k <= CPD && !granted; k++) begin
            int pos;
            pos = (pointer[d] + k) % CPD;
            if (request[d*CPD+pos]) begin
              grant[d*CPD+pos] = 1;
              granted = 1;
              pointer[d] = pos;
              n_grant++;
              if (!pending[d*CPD+pos]) n_grant_first++;
            end
          end
        end
        if (granted) stagger[d] = 0;
        else if (stagger[d] < 65535) stagger[d]++;
      end

      // Ramp rule table
      for (int c = 0; c < NC; c++) begin
        int t;
        bit blocked;
        t = target(c, in);
        blocked = request[c] && !grant[c];
        if (blocked) n_blocked++;
        if (t < ramp[c]) begin
          ramp[c]  = t;
          count[c] = 0;
          n_drop++;
        end else if (t == ramp[c] || blocked) begin
          count[c] = 0;
        end else if (in.ramp_interval == 0) begin
          ramp[c]  = t;
          count[c] = 0;
          n_jump++;
        end else if (count[c] + 1 >= in.ramp_interval) begin
          ramp[c]++;
          count[c] = 0;
          n_step++;
        end else begin
          count[c]++;
        end
        pending[c]   = blocked;
        idle_prev[c] = in.idle[c];
        dispatch[c]  = min2(ramp[c], droop_lim[c]);
        if (in.pred[c/CPD] < droop_lim[c] && dispatch[c] == in.pred[c/CPD]) n_pred_least++;
      end
    endfunction

    function void report();
      $display("coverage: ramp drop %0d, step %0d, jump %0d", n_drop, n_step, n_jump);
      $display("coverage: wake grants %0d (first cycle %0d), blocked cycles %0d, cancelled %0d",
               n_grant, n_grant_first, n_blocked, n_idle_cancel);
      $display("coverage: guard cap 0 seen %0d", n_guard_zero);
      $display("coverage: prediction limit the least %0d", n_pred_least);
    endfunction

    function int holes();
      int n;
      n = 0;
      if (n_drop == 0) n++;
      if (n_step == 0) n++;
      if (n_jump == 0) n++;
      if (n_grant == 0) n++;
      if (n_grant_first == 0) n++;
      if (n_blocked == 0) n++;
      if (n_idle_cancel == 0) n++;
      if (n_guard_zero == 0) n++;
      if (n_pred_least == 0) n++;
      return n;
    endfunction
  endclass

  localparam int HistoryDepth = 8;

  // One record per cycle for the latency checks
  typedef struct {
    int count[NC];
    int enter[ND][3];
    bit en;
    int action;
    int droop_disp[4];
    bit monotone;
    bit in_reset;
  } history_t;

  // Latency checks of one cycle, a message for each failure
  class latency_check;
    string failures[$];

    static function int required_level(int count, int enter[ND][3], int d);
      int lvl;
      lvl = 0;
      for (int l = 0; l < 3; l++) if (count < enter[d][l]) lvl = l + 1;
      return lvl;
    endfunction

    // Stretch by edge 2 and dispatch by edge 3 after the code is sampled, returns the number
    // of checks made
    function int check(history_t hist[HistoryDepth], longint unsigned cycle_count,
                       int reset_quiet, logic rst_ni, level_t [NC-1:0] stretch,
                       disp_t [NC-1:0] dispatch);
      history_t code_s;
      history_t cmp_s;
      history_t code_d;
      history_t cmp_d;
      history_t now;
      bit clean;
      int checks;
      checks = 0;
      if (cycle_count < 5) return checks;
      now = hist[(cycle_count-1)%HistoryDepth];
      code_s = hist[(cycle_count-3)%HistoryDepth];
      cmp_s = now;
      code_d = hist[(cycle_count-4)%HistoryDepth];
      cmp_d = hist[(cycle_count-2)%HistoryDepth];
      clean = (reset_quiet == 0);
      for (int k = 1; k <= 5; k++) if (hist[(cycle_count-k)%HistoryDepth].in_reset) clean = 0;
      if (!clean || !rst_ni) return checks;
      for (int c = 0; c < NC; c++) begin
        int lvl;
        lvl = required_level(code_s.count[c], cmp_s.enter, c / CPD);
        if (cmp_s.en && cmp_s.action != 1 && lvl > 0) begin
          checks++;
          if (int'(stretch[c]) < lvl)
            failures.push_back($sformatf("core %0d stretch %0d two edges after a level %0d code",
                                         c, stretch[c], lvl));
        end
        lvl = required_level(code_d.count[c], cmp_d.enter, c / CPD);
        if (cmp_d.en && cmp_d.action != 0 && lvl > 0 && now.monotone) begin
          checks++;
          if (int'(dispatch[c]) > now.droop_disp[lvl])
            failures.push_back($sformatf(
                               "core %0d dispatch %0d three edges after a level %0d code, limit %0d",
                               c, dispatch[c], lvl, now.droop_disp[lvl]));
        end
      end
      return checks;
    endfunction
  endclass

  // Settings of one path episode
  class path_episode;
    rand int unsigned cycles;
    rand int unsigned action;
    rand bit          monotone;
    rand int unsigned droop_rate;
    rand int unsigned max_dur;
    rand int unsigned noise_rate;
    rand int unsigned idle_rate;
    rand int unsigned peak_rate;
    rand int unsigned guard_rate;
    rand int unsigned ramp_interval;
    rand int unsigned stagger_interval;
    rand int unsigned release_stagger;
    rand int unsigned throttle_level;
    rand int unsigned wake_level;
    rand int unsigned en_rate;
    rand int unsigned action_rate;
    rand bit          reset_mid;

    constraint len_c {cycles inside {[300 : 2500]};}
    constraint action_c {action inside {[0 : 2]};}
    constraint rates_c {
      droop_rate inside {[1 : 40]};
      max_dur inside {[1 : 40]};
      noise_rate inside {[0 : 300]};
      idle_rate inside {[0 : 30]};
      peak_rate inside {[0 : 10]};
      guard_rate inside {[0 : 50]};
      en_rate inside {[0 : 3]};
      action_rate inside {[0 : 5]};
    }
    constraint interval_c {
      ramp_interval dist {
        0 := 1,
        1 := 1,
        [2 : 10] := 4,
        [20 : 60] := 2
      };
      stagger_interval dist {
        0 := 1,
        1 := 1,
        [2 : 20] := 4,
        [40 : 120] := 2
      };
      release_stagger dist {
        StaggerReset := 3,
        [1 : 20] := 2,
        [21 : 150] := 1
      };
      throttle_level <= 15;
      wake_level <= 15;
    }
    constraint reset_c {
      reset_mid dist {
        0 := 4,
        1 := 1
      };
    }
  endclass

endpackage
