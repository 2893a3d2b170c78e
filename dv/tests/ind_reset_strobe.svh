// Event strobes while the block is in reset, and the first strobe after it

`include "ind_droop_common.svh"

// Capture, round-robin grants, records, idle flags and overrun pulses around resets
class ind_strobe_model extends kpc_ref_model;
  localparam int unsigned GrantGap = 4;
  localparam int unsigned RecordDelay = 11;

  kpc_reg_ref regs;
  ind_capture cap;
  ind_est_capture ecap;

  typedef struct {
    longint unsigned grant;
    int unsigned core;
    logic [NumEventsFixed-1:0][DeltaW-1:0] delta;
    int unsigned lowest;
  } flight_t;

  logic [NumEventsFixed-1:0][DeltaW-1:0] cap_delta[MaxCores];
  bit pending[MaxCores];
  int unsigned track_low[MaxCores];
  int unsigned cap_low[MaxCores];
  bit overrun_due[MaxCores];
  int unsigned last_grant;
  longint unsigned last_grant_cycle;
  bit granted_any;
  flight_t flights[$];
  longint unsigned est_model[MaxCores];
  bit idle_model[MaxCores];

  int unsigned rel = 0;
  bit seen_reset = 1'b0;
  longint unsigned release_cycle = 0;

  // First strobe of each core after the latest release, and its record
  bit first_seen[MaxCores];
  bit first_open[MaxCores];
  bit out_of_reset = 1'b0;

  // Figures
  longint unsigned strobes_pin_low = 0, strobes_sync = 0, strobes_out = 0, records = 0, nonzero_records = 0;
  longint unsigned overruns = 0, first_records = 0, first_at_release = 0, idle_records = 0, reset_cycles = 0;
  longint unsigned flights_dropped = 0, pending_dropped = 0, cycles = 0;
  int unsigned first_offsets[int];

  function new(kpc_reg_ref regs, ind_capture cap, ind_est_capture ecap);
    super.new("ind_strobe_model");
    this.regs = regs;
    this.cap = cap;
    this.ecap = ecap;
    reset_state();
  endfunction

  function void reset_state();
    foreach (pending[c]) begin
      pending[c] = 1'b0;
      track_low[c] = 15;
      cap_low[c] = 15;
      overrun_due[c] = 1'b0;
      est_model[c] = 0;
      idle_model[c] = 1'b0;
      first_seen[c] = 1'b0;
      first_open[c] = 1'b0;
      cap_delta[c] = '0;
    end
    last_grant = MaxCores - 1;
    last_grant_cycle = 0;
    granted_any = 1'b0;
    flights.delete();
  endfunction

  // Record of a grant, with the weights, shift and idle threshold the units see now
  function void finish(flight_t f, const ref ind_probe_t r, input longint unsigned t);
    longint unsigned sum = 0;
    longint unsigned dyn;
    int unsigned shift = regs.get(RegWeightShift) & 5'h1F;
    longint unsigned thr = regs.get(RegIdleThr) & 16'hFFFF;
    bit idle;
    for (int e = 0; e < int'(NumEventsFixed); e++)
      sum += longint'(f.delta[e]) * longint'(regs.get(weight_addr(e)) & 12'hFFF);
    dyn = sum >> shift;
    if (dyn > 65535) dyn = 65535;
    idle = (dyn * 15 < thr * f.lowest);
    records++;
    if (dyn != 0) nonzero_records++;
    if (idle) idle_records++;
    checks++;
    if (!(r.est.valid && r.est.core == core_idx_t'(f.core) && r.est.dyn == pwr_core_t'(dyn) &&
          r.est.total == pwr_core_t'(dyn)))
      error($sformatf("cycle %0d: record valid %0b core %0d dyn %0d total %0d, expected core %0d dyn %0d total %0d (grant %0d)",
                      t, r.est.valid, r.est.core, r.est.dyn, r.est.total, f.core, dyn, dyn, f.grant));
    if (first_open[f.core]) first_records++;
    first_open[f.core] = 1'b0;
    est_model[f.core] = dyn;
    idle_model[f.core] = idle;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r = cap.take(s.cycle);
    ind_est_probe_t e = ecap.take(s.cycle);
    int unsigned grant_core = MaxCores;
    string when;

    if (!s.rst_n || s.rst_pulse) seen_reset = 1'b1;
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    if (!seen_reset || s.cycle < 2) return;
    if (!r.valid || !e.valid) begin
      error($sformatf("cycle %0d: no probe record", s.cycle));
      return;
    end

    // Reset: strobes ignored, every output 0
    if (rel <= regs.rst_sync_stages) begin
      when = s.rst_n ? "in the synchronizer cycles" : "with the reset pin low";
      foreach (s.evt_valid[c]) begin
        if (!s.evt_valid[c]) continue;
        if (s.rst_n) strobes_sync++;
        else strobes_pin_low++;
      end
      if (out_of_reset) begin
        flights_dropped += flights.size();
        foreach (pending[c]) pending_dropped += pending[c];
      end
      out_of_reset = 1'b0;
      reset_cycles++;
      checks++;
      if (r.est.valid || e.idle != 0 || e.overrun != 0)
        error($sformatf("cycle %0d %s: record valid %0b, idle %h, overrun %h, expected 0", s.cycle, when, r.est.valid,
                        e.idle, e.overrun));
      foreach (r.core_est[c]) begin
        checks++;
        if (r.core_est[c] != 0) error($sformatf("cycle %0d %s: core %0d estimate %0d, expected 0", s.cycle, when, c,
                                                r.core_est[c]));
      end
      reset_state();
      return;
    end
    if (rel == regs.rst_sync_stages + 1) release_cycle = s.cycle;
    out_of_reset = 1'b1;
    cycles++;

    // Outputs of this cycle
    if (flights.size() > 0 && flights[0].grant + RecordDelay == s.cycle) finish(flights.pop_front(), r, s.cycle);
    else begin
      checks++;
      if (r.est.valid)
        error($sformatf("cycle %0d (%0d after release): record for core %0d dyn %0d that no strobe after reset explains",
                        s.cycle, s.cycle - release_cycle, r.est.core, r.est.dyn));
    end
    foreach (pending[c]) begin
      checks++;
      if (r.core_est[c] != pwr_core_t'(est_model[c]) || e.idle[c] != idle_model[c] || e.overrun[c] != overrun_due[c])
        error($sformatf("cycle %0d (%0d after release): core %0d estimate %0d idle %0b overrun %0b, expected %0d %0b %0b",
                        s.cycle, s.cycle - release_cycle, c, r.core_est[c], e.idle[c], e.overrun[c], est_model[c],
                        idle_model[c], overrun_due[c]));
      overrun_due[c] = 1'b0;
    end

    // Grant: lowest pending core after the last one, four cycles apart
    if (!granted_any || s.cycle >= last_grant_cycle + GrantGap) begin
      for (int k = 1; k <= int'(MaxCores); k++) begin
        int unsigned c = (last_grant + k) % MaxCores;
        if (pending[c]) begin
          grant_core = c;
          break;
        end
      end
    end
    if (grant_core < MaxCores) begin
      flight_t f;
      f.grant = s.cycle;
      f.core = grant_core;
      f.delta = cap_delta[grant_core];
      f.lowest = cap_low[grant_core];
      flights.push_back(f);
      pending[grant_core] = 1'b0;
      last_grant = grant_core;
      last_grant_cycle = s.cycle;
      granted_any = 1'b1;
    end

    // Strobes after the grant, lowest pin limit from the previous strobe or the first cycle after reset
    foreach (pending[c]) begin
      int unsigned pin = s.core_out[c].dispatch;
      int unsigned low = (pin < track_low[c]) ? pin : track_low[c];
      if (!s.evt_valid[c]) begin
        track_low[c] = low;
        continue;
      end
      strobes_out++;
      if (!first_seen[c]) begin
        int off = int'(s.cycle - release_cycle);
        first_seen[c] = 1'b1;
        first_open[c] = 1'b1;
        if (off == 0) first_at_release++;
        if (off > 8) off = 8;
        if (first_offsets.exists(off)) first_offsets[off]++;
        else first_offsets[off] = 1;
      end
      track_low[c] = pin;
      cap_low[c] = low;
      if (pending[c]) begin
        overrun_due[c] = 1'b1;
        overruns++;
      end
      cap_delta[c] = e.delta[c];
      pending[c] = 1'b1;
    end
  endfunction

  function string offsets_report();
    string s = "";
    foreach (first_offsets[o]) begin
      string more = "";
      if (o == 8) more = " or more";
      s = {s, $sformatf(" %0d%s: %0d", o, more, first_offsets[o])};
    end
    return s;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles out of reset and %0d in it", name, checks, errors, cycles,
             reset_cycles);
    $display("%s: %0d strobes with the reset pin low, %0d in the synchronizer cycles, %0d after release",
             name, strobes_pin_low, strobes_sync, strobes_out);
    $display("%s: %0d records (%0d non-zero, %0d idle), %0d from first strobes, %0d overruns, %0d grants and %0d captures cut by a reset",
             name, records, nonzero_records, idle_records, first_records, overruns, flights_dropped, pending_dropped);
  endfunction
endclass

class ind_reset_strobe extends ind_droop_base;
  ind_strobe_model sm;
  int unsigned strobe_prob = 0;  // in 1/10000 per core and cycle
  bit reset_strobes = 1'b0;      // cores strobe at random while the block is in reset
  longint unsigned last_strobe[MaxCores];

  // Directed strobes: a burst at the next draw, and the first strobes after the next release
  bit burst = 1'b0;
  int first_offset = -1;
  bit [MaxCores-1:0] first_cores;
  longint unsigned first_cycle = 0;
  int unsigned first_resets = 0;  // fire only after the reset that follows the arming

  function new(kpc_env env);
    super.new(env, "ind_reset_strobe", 1'b0);
    sm = new(env.reg_ref, cap, ecap);
    env.add_ref_model(sm);
  endfunction

  // Draw the strobes of the next cycle after every sample; random ones at most one per core in 200 cycles
  task automatic strobe_driver();
    forever begin
      longint unsigned next;
      bit next_in_reset;
      int next_off = -1;
      bit first_due;
      @(env.sampled);
      next = env.snap.cycle + 1;
      next_in_reset = !env.snap.rst_n || env.released_cycles < env.rst_sync_stages;
      if (env.released_cycles == env.rst_sync_stages) next_off = 0;
      else if (env.released_cycles > env.rst_sync_stages) next_off = int'(next - env.release_cycle);
      first_due = first_offset >= 0 && next_off == first_offset && env.resets > first_resets;
      foreach (env.core[c]) begin
        bit want;
        if (next_in_reset) want = reset_strobes && ($urandom_range(0, 3) != 0);
        else begin
          want = ($urandom_range(0, 9999) < strobe_prob) && (next >= last_strobe[c] + 200);
          if (burst || (first_due && first_cores[c])) want = 1'b1;
          if (want) last_strobe[c] = next;
        end
        env.core[c].evt_en = want;
      end
      if (!next_in_reset) burst = 1'b0;
      if (first_due) begin
        first_offset = -1;
        first_cycle = next;
      end
    end
  endtask

  task automatic program_estimator();
    for (int e = 0; e < int'(NumEventsFixed); e++) wr(weight_addr(e), $urandom_range(0, 4095));
    wr(RegWeightShift, $urandom_range(4, 12));
    wr(RegIdleThr, ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 65535));
  endtask

  // One round: traffic, a reset with estimates in flight and strobes in it, then the first strobes
  task automatic round(int unsigned k);
    string what = $sformatf("round %0d", k);
    int unsigned off;
    bit [MaxCores-1:0] cores;

    // Traffic, then a burst of every core shortly before the reset
    strobe_prob = 40;
    env.wait_cycles($urandom_range(400, 1200));
    strobe_prob = 0;
    env.wait_cycles(200);
    burst = 1'b1;
    env.wait_cycles($urandom_range(1, 120));

    // First strobes at a chosen offset from release, for a random set of cores
    case (k % 5)
      0: off = 0;
      1: off = 1;
      2: off = $urandom_range(2, 6);
      3: off = $urandom_range(7, 80);
      default: off = 400;
    endcase
    cores = {$urandom, $urandom};
    if (cores == '0) cores[0] = 1'b1;
    first_cores = cores;
    first_resets = env.resets;
    first_offset = off;
    first_cycle = 0;

    // Strobes through the reset and the synchronizer cycles
    progress($sformatf("%s: reset with estimates in flight, strobes while it lasts, first strobes of %0d cores %0d cycles after release",
                       what, $countones(cores), off));
    reset_strobes = 1'b1;
    env.reset_dut($urandom_range(1, 12), 1'b1);
    env.wait_release();
    reset_strobes = 1'b0;
    if (off >= 400) begin
      progress($sformatf("%s: weights, shift and idle threshold programmed before the first strobes", what));
      program_estimator();
    end
    while (first_cycle == 0) env.wait_cycles(1);
    check(first_cycle == env.release_cycle + off, $sformatf("%s: first strobes in cycle %0d, release %0d, aimed at +%0d",
                                                           what, first_cycle, env.release_cycle, off));
    env.wait_cycles(300);

    // No overrun since the reset
    rd_check(RegIrqStatus, 32'h0, $sformatf("%s: IRQ_STATUS estimate overrun bit", what), 32'h40);
    if (off < 400) program_estimator();
  endtask

  virtual task run();
    int unsigned rounds = 10;
    void'($value$plusargs("ROUNDS=%d", rounds));
    foreach (env.core[c]) begin
      env.core[c].evt_en = 1'b0;
      env.core[c].set_activity(1.0);
      foreach (env.core[c].evt_rate[e]) env.core[c].evt_rate[e] = real'($urandom_range(0, 3000)) / 1000.0;
      last_strobe[c] = 0;
    end
    env.evt_window = 1;
    foreach (env.evt_offset[d]) env.evt_offset[d] = 0;
    first_cores = '1;
    first_resets = 0;
    first_offset = 0;
    reset_strobes = 1'b1;
    fork
      strobe_driver();
    join_none
    progress("reset with strobes in it, every core strobes in the first cycle after release");
    droop_start();
    reset_strobes = 1'b0;
    while (first_cycle == 0) env.wait_cycles(1);
    env.wait_cycles(300);
    program_estimator();
    for (int k = 0; k < int'(rounds); k++) round(k);
    strobe_prob = 0;
    env.wait_cycles(400);
    env.flush();

    progress($sformatf("%0d strobes with the pin low and %0d in the synchronizer cycles ignored, %0d first strobes at release",
                       sm.strobes_pin_low, sm.strobes_sync, sm.first_at_release));
    progress($sformatf("first-strobe offsets after release:%s", sm.offsets_report()));
    progress($sformatf("%0d records compared (%0d non-zero), %0d first-strobe records, %0d grants and %0d captures cut by a reset",
                       sm.records, sm.nonzero_records, sm.first_records, sm.flights_dropped, sm.pending_dropped));
    check(sm.strobes_pin_low >= 100 && sm.strobes_sync >= 20, "too few strobes during reset");
    check(sm.first_at_release >= 20, $sformatf("only %0d first strobes in the first cycle after release", sm.first_at_release));
    check(sm.first_records >= 100 && sm.nonzero_records >= 50, "too few first-strobe or non-zero records");
    check(sm.flights_dropped + sm.pending_dropped >= 10, "resets did not meet estimates in flight");
    check(sm.overruns == 0, $sformatf("%0d overruns in a test that spaces strobes 200 cycles apart", sm.overruns));
    span_report();
  endtask
endclass
