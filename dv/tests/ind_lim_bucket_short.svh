// Sustained limit with buckets shorter than a cap pass

`include "ind_common.svh"
`include "ind_bucket_model.svh"

class ind_lim_bucket_short extends ind_test_base;
  ind_bucket_model bm;
  bit reading = 1'b0;
  int unsigned flag_reads = 0;
  int unsigned pend_period = 100;
  bit moving = 1'b0;

  function new(kpc_env env);
    super.new(env, "ind_lim_bucket_short");
    bm = new(env);
    env.boards.push_back(bm);
  endfunction

  // Read FLAGS of random domains and compare SUST_ACTIVE with the model
  task automatic flag_reader();
    forever begin
      logic [31:0] v;
      int unsigned d;
      if (!reading) begin
        env.wait_cycles(10);
        continue;
      end
      d = $urandom_range(0, MaxDomains - 1);
      rd(dom_addr(d, DomFlags), v);
      bm.check_flag(d, env.axi.last_read.hs_cycle + 1, v[1]);
      flag_reads++;
      env.wait_cycles($urandom_range(0, 12));
    end
  endtask

  // Write the timebase group and wait until it is active
  task automatic timebase(int unsigned window, int unsigned period, int unsigned bucket);
    logic [31:0] v;
    longint unsigned t0 = env.vif.cycle;
    // Write in the order that keeps every pending window times period at 4,000 cycles or more
    if (window * pend_period >= 4000) begin
      wr(RegWindowCycles, window);
      wr(RegPeriodWindows, period);
    end else begin
      wr(RegPeriodWindows, period);
      wr(RegWindowCycles, window);
    end
    pend_period = period;
    wr(RegBucketWindows, bucket);
    env.evt_window = window;
    forever begin
      env.wait_cycles(40);
      rd(RegStatus, v);
      if (!v[StatusTbPending]) break;
      if (env.vif.cycle - t0 > 200000) begin
        error("timebase still pending after 200,000 cycles");
        break;
      end
    end
    progress($sformatf("timebase active: window %0d cycles, period %0d windows, bucket %0d windows", window, period,
                       bucket));
  endtask

  task automatic wait_period();
    do @(posedge env.vif.clk); while (kpc_ref_pkg::probe.tick.period !== 1'b1);
  endtask

  task automatic wait_closes(int unsigned n);
    int unsigned target = bm.closes.size() + n;
    while (bm.closes.size() < target) env.wait_cycles(50);
  endtask

  // Buckets of one window for the given periods, then buckets of four windows again
  task automatic burst(string what, int unsigned window, int unsigned period, int unsigned periods,
                       int unsigned after);
    int unsigned first = bm.closes.size();
    progress($sformatf("%s: buckets of one %0d-cycle window for %0d periods", what, window, periods));
    timebase(window, period, 1);
    for (int unsigned k = 1; k < periods; k++) wait_period();
    timebase(window, period, 4);
    wait_closes(after);
    progress($sformatf("%s: %0d closes; %0d clean, %0d in an exact pass, %0d other so far; %0d errors", what,
                       bm.closes.size() - first, bm.clean_closes, bm.inpass_closes, bm.other_closes, bm.errors));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    real full_cur[MaxDomains];

    progress("reset, weights 1024 with shift 10, sensors masked, ratio floor and ceiling at the boot ratio");
    fork
      bm.run();
    join_none
    ind_start();
    fork
      flag_reader();
    join_none
    wr(RegIdleThr, 0);
    set_weights(null, 1024, 10);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    wr(RegRatioLimits, (KpcDefaultCfg.BootRatio << 8) | KpcDefaultCfg.BootRatio);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");

    // Sustained limits between a third and most of the full-load current of a 250-cycle window
    foreach (full_cur[d]) begin
      real pw = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
        foreach (env.core[c].evt_rate[e]) pw += env.core[c].evt_rate[e] * real'(KpcDefaultCfg.BootRatio) / 4.0 * 250.0;
      full_cur[d] = 25.0 * pw / (2.0 * real'(seq.vc[d]));
      bm.sust_limit[d] = longint'(full_cur[d] * (0.35 + 0.5 * real'($urandom_range(0, 100)) / 100.0));
      wr(dom_addr(d, DomSustLimit), bm.sust_limit[d]);
    end
    progress($sformatf("sustained limits %0d %0d %0d %0d %0d %0d %0d %0d", bm.sust_limit[0], bm.sust_limit[1],
                       bm.sust_limit[2], bm.sust_limit[3], bm.sust_limit[4], bm.sust_limit[5], bm.sust_limit[6],
                       bm.sust_limit[7]));
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 150;
      env.core[c].step_max = 1500;
    end
    wr(RegSustWindow, 8);
    reading = 1'b1;

    // Buckets of 800 cycles, every pass from an idle engine
    timebase(200, 20, 4);
    wait_closes(10);
    progress($sformatf("buckets of 800 cycles: %0d closes, %0d errors", bm.closes.size(), bm.errors));

    // Buckets of 200 cycles, half a pass
    burst("200-cycle buckets", 200, 20, 1, 10);

    // Buckets of 300 cycles, every domain of a pass starts before the next close, window 8 to 5 inside
    progress("300-cycle buckets with SUST_WINDOW 8 to 5 after seven closes");
    begin
      int unsigned first = bm.closes.size();
      timebase(300, 14, 1);
      wait_closes(7);
      wr(RegSustWindow, 5);
      timebase(300, 14, 4);
      wait_closes(8);
      progress($sformatf("300-cycle buckets: %0d closes, %0d ring restarts, %0d errors", bm.closes.size() - first,
                         bm.restarts, bm.errors));
    end

    // Window of 64 buckets, short buckets past the ring depth
    wr(RegSustWindow, 64);
    burst("250-cycle buckets with SUST_WINDOW 64", 250, 16, 4, 8);

    // Voltage moving with the ratio ceiling, so the caps follow the check code between computations
    progress("ratio ceiling moving between 10 and 20, SUST_WINDOW 6");
    wr(RegSustWindow, 6);
    moving = 1'b1;
    fork
      while (moving) begin
        wr(RegRatioLimits, ($urandom_range(10, 20) << 8) | 8);
        env.wait_cycles($urandom_range(600, 2000));
      end
    join_none
    burst("200-cycle buckets with the voltage moving", 200, 20, 2, 8);
    moving = 1'b0;
    reading = 1'b0;
    env.wait_cycles(100);

    progress($sformatf("%0d closes: %0d clean, %0d in an exact pass, %0d other; %0d restarts, %0d words past the depth",
                       bm.closes.size(), bm.clean_closes, bm.inpass_closes, bm.other_closes, bm.restarts, bm.wraps));
    progress($sformatf("caps: %0d exact domain-cycles, %0d loose, %0d held in a pass; FLAGS: %0d reads, %0d exact",
                       bm.cap_exact, bm.cap_loose, bm.blocked_cycles, flag_reads, bm.flag_exact));
    check(bm.clean_closes >= 25, $sformatf("only %0d clean closes", bm.clean_closes));
    check(bm.inpass_closes >= 2, $sformatf("only %0d closes inside an exact pass", bm.inpass_closes));
    check(bm.other_closes >= 60, $sformatf("only %0d closes during passes of unknown timing", bm.other_closes));
    check(bm.restarts >= 3 && bm.wraps >= 1, $sformatf("%0d ring restarts, %0d words past the depth", bm.restarts,
                                                       bm.wraps));
    check(bm.blocked_cycles >= 100, $sformatf("only %0d domain-cycles held in a pass", bm.blocked_cycles));
    check(bm.flag_exact >= 1000, $sformatf("only %0d exact FLAGS reads", bm.flag_exact));
    check(bm.request_cycles >= 1000, $sformatf("voltage requests open in only %0d domain-cycles", bm.request_cycles));
    span_report();
  endtask
endclass
