// Estimation latency under simultaneous and periodic core strobes

`include "pwr_common.svh"

class pwr_est_latency extends pwr_test_base;
  localparam int unsigned LatencyLimit = 140;
  localparam int unsigned IrqOverrunBit = 6;

  longint unsigned strobe_cycle  [MaxCores];
  bit              outstanding   [MaxCores];
  int unsigned     strobes       [MaxCores];
  int unsigned     records       [MaxCores];
  bit              checking                  = 1'b0;
  bit              exact_schedule            = 1'b0;
  bit              expect_overrun            = 1'b0;
  bit              irq_seen                  = 1'b0;
  int unsigned     worst_latency             = 0;
  int unsigned     worst_round               = 0;
  longint unsigned round_strobe              = 0;
  longint unsigned round_last                = 0;
  int unsigned     rounds                    = 0;
  int unsigned     last_core                 = MaxCores - 1;
  int unsigned     round_base                = 0;

  function new(kpc_env env);
    super.new(env, "pwr_est_latency");
  endfunction

  // Match every record with its strobe and time it
  virtual function void on_cycle(longint unsigned t);
    if (p.est.valid) begin
      int unsigned c = p.est.core;
      if (c < MaxCores) last_core = c;
      if (c >= MaxCores) error($sformatf("cycle %0d: record for core %0d", t, c));
      else if (checking) begin
        if (!outstanding[c] && !expect_overrun)
          error($sformatf("cycle %0d: record for core %0d without a strobe", t, c));
        else if (outstanding[c]) begin
          int unsigned lat = int'(t - strobe_cycle[c]);
          check(lat <= LatencyLimit, $sformatf(
                "cycle %0d: core %0d record %0d cycles after its strobe, limit %0d",
                t,
                c,
                lat,
                LatencyLimit
                ));
          // Round-robin from the core after the last one granted
          if (exact_schedule) begin
            int unsigned slot = (c + MaxCores - round_base - 1) % MaxCores;
            check(lat == 12 + 4 * slot, $sformatf(
                  "cycle %0d: core %0d record %0d cycles after the common strobe, specified %0d",
                  t,
                  c,
                  lat,
                  12 + 4 * slot
                  ));
          end
          if (lat > worst_latency) worst_latency = lat;
          if (strobe_cycle[c] == round_strobe && t > round_last) round_last = t;
          outstanding[c] = 1'b0;
          records[c]++;
        end
      end
    end

    foreach (strobe_cycle[c]) begin
      if (!p.evt_valid[c] || !checking) continue;
      if (c == 0) round_base = last_core;
      if (outstanding[c] && !expect_overrun)
        error($sformatf(
              "cycle %0d: core %0d strobes again with no record for its strobe of cycle %0d",
              t,
              c,
              strobe_cycle[c]
              ));
      strobe_cycle[c] = t;
      outstanding[c]  = 1'b1;
      strobes[c]++;
    end

    if (env.vif.irq === 1'b1) begin
      irq_seen = 1'b1;
      if (checking && !expect_overrun) error($sformatf("cycle %0d: overrun interrupt", t));
    end
  endfunction

  // New random event rates for every core
  function void random_rates();
    foreach (env.core[c]) begin
      env.core[c].set_activity(real'($urandom_range(0, 100)) / 100.0);
      foreach (env.core[c].evt_rate[e])
      env.core[c].evt_rate[e] = real'($urandom_range(0, 30000)) / 1000.0;
    end
  endfunction

  // Place every domain's strobes; none before the given cycle
  function void place_strobes(longint unsigned first, int unsigned window, bit stagger);
    env.evt_window = window;
    foreach (env.evt_offset[d])
    env.evt_offset[d] = int'(first) + (stagger ? $urandom_range(0, window - 1) : 0);
  endfunction

  function void clear_counts();
    foreach (strobes[c]) begin
      strobes[c] = 0;
      records[c] = 0;
      outstanding[c] = 1'b0;
    end
  endfunction

  // Every strobe has exactly one record and no overrun was flagged
  task automatic end_phase(string what);
    logic [31:0] status, overrun;
    int unsigned total = 0;
    env.wait_cycles(200);
    foreach (strobes[c]) begin
      check(!outstanding[c], $sformatf(
            "%s: core %0d has no record for its strobe of cycle %0d", what, c, strobe_cycle[c]));
      check(records[c] == strobes[c], $sformatf(
            "%s: core %0d strobed %0d times, %0d records", what, c, strobes[c], records[c]));
      check(strobes[c] > 0, $sformatf("%s: core %0d never strobed", what, c));
      total += strobes[c];
    end
    rd(RegIrqStatus, status);
    check(!status[IrqOverrunBit], $sformatf(
          "%s: IRQ_STATUS 0x%03h has the overrun bit", what, status));
    rd(RegOverrun, overrun);
    check(overrun == 0, $sformatf("%s: OVERRUN reads 0x%08h", what, overrun));
    progress($sformatf(
             "%s: %0d strobes, %0d records matched, worst latency so far %0d cycles",
             what,
             total,
             total,
             worst_latency
             ));
  endtask

  virtual task run();
    logic [31:0] status;
    int unsigned aligned_rounds = 60, periodic_rounds = 80;

    pwr_start();
    program_weights();
    wr(RegIrqStatus, 32'h3FF);
    wr(RegIrqEn, 32'h1 << IrqOverrunBit);
    env.wait_cycles(400);
    rd(RegIrqStatus, status);
    check(!status[IrqOverrunBit], $sformatf(
          "IRQ_STATUS 0x%03h has the overrun bit before the test", status));

    // Stop the periodic strobes and let the last estimates drain
    place_strobes(env.vif.cycle + 1_000_000_000, 1_000_000_000, 1'b0);
    env.wait_cycles(300);
    checking = 1'b1;

    // Strobe all cores in one cycle, rounds at random spacing
    progress("all 32 cores strobe together");
    exact_schedule = 1'b1;
    clear_counts();
    for (int unsigned r = 0; r < aligned_rounds; r++) begin
      longint unsigned at = env.vif.cycle + $urandom_range(160, 400);
      random_rates();
      place_strobes(at, 1_000_000_000, 1'b0);
      while (env.vif.cycle < at + 2) @(posedge env.vif.clk);
      round_strobe = at;
      foreach (strobe_cycle[c]) begin
        if (strobe_cycle[c] != strobe_cycle[0])
          error($sformatf(
                "round %0d: core %0d strobed in cycle %0d, core 0 in %0d",
                r,
                c,
                strobe_cycle[c],
                strobe_cycle[0]
                ));
      end
      round_strobe = strobe_cycle[0];
      round_last   = 0;
      while (env.vif.cycle < round_strobe + 150) @(posedge env.vif.clk);
      check(round_last > round_strobe, $sformatf("round %0d: no record of the round", r));
      if (round_last > round_strobe && round_last - round_strobe > worst_round)
        worst_round = int'(round_last - round_strobe);
      rounds++;
      if (r % 20 == 19)
        progress(
            $sformatf(
            "round %0d: last record %0d cycles after the strobe", r + 1, round_last - round_strobe
            ));
    end
    end_phase("simultaneous strobes");
    exact_schedule = 1'b0;

    // Every core every 160 cycles, aligned then staggered, then random slower periods
    progress("every core strobes every 160 cycles, aligned");
    clear_counts();
    random_rates();
    place_strobes(env.vif.cycle + 50, 160, 1'b0);
    env.wait_cycles(160 * periodic_rounds);
    place_strobes(env.vif.cycle + 1_000_000_000, 1_000_000_000, 1'b0);
    end_phase("aligned, 160 cycles");

    progress("every core strobes every 160 cycles, staggered");
    for (int unsigned k = 0; k < 4; k++) begin
      clear_counts();
      random_rates();
      place_strobes(env.vif.cycle + 50, 160, 1'b1);
      env.wait_cycles(160 * periodic_rounds / 4);
      place_strobes(env.vif.cycle + 1_000_000_000, 1_000_000_000, 1'b0);
      end_phase($sformatf("staggered, 160 cycles, pattern %0d", k));
    end

    progress("random periods from 161 to 400 cycles, staggered");
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned window = $urandom_range(161, 400);
      clear_counts();
      random_rates();
      place_strobes(env.vif.cycle + 50, window, 1'b1);
      env.wait_cycles(window * 20);
      place_strobes(env.vif.cycle + 1_000_000_000, 1_000_000_000, 1'b0);
      end_phase($sformatf("staggered, %0d cycles", window));
    end

    // Control: a second strobe of domain 7 while its cores wait must flag an overrun
    progress("control: second strobe of domain 7 while pending");
    begin
      longint unsigned at = env.vif.cycle + 100;
      expect_overrun = 1'b1;
      place_strobes(at, 1_000_000_000, 1'b0);
      while (env.vif.cycle < at + 30) @(posedge env.vif.clk);
      env.evt_offset[MaxDomains-1] = int'(at + 40);
      env.wait_cycles(300);
      rd(RegIrqStatus, status);
      check(status[IrqOverrunBit], $sformatf(
            "control: IRQ_STATUS 0x%03h lacks the overrun bit", status));
      check(irq_seen, "control: irq pin never rose for the overrun");
      for (int c = 0; c < int'(MaxCores); c++)
      check(!outstanding[c], $sformatf("control: core %0d still waits for a record", c));
    end

    progress($sformatf(
             "worst latency from a common strobe of all 32 cores to the last record: %0d cycles (%0d rounds)",
             worst_round,
             rounds
             ));
    progress($sformatf(
             "worst latency from any strobe to its record: %0d cycles, limit %0d",
             worst_latency,
             LatencyLimit
             ));
    check(worst_round <= LatencyLimit, "simultaneous strobes exceed the latency limit");
  endtask
endclass
