// Estimation trace for the NumPy model: random events, voltages, temperatures and table corners

`include "pwr_common.svh"


class pwr_est_trace extends pwr_test_base;
  typedef struct {
    vcode_t      vcode[MaxDomains];
    temp_t       temp[MaxCores];
    weight_t     weight[NumEventsFixed];
    logic [4:0]  shift;
    leak_table_t leak;
  } est_hist_t;

  int          fd                                               = 0;
  string       trace_name;
  est_hist_t   hist          [            16];
  delta_t      captured      [      MaxCores] [NumEventsFixed];
  bit          have_capture  [      MaxCores];
  weight_t     emitted_weight[NumEventsFixed];
  int          emitted_shift                                    = -1;
  leak_table_t emitted_leak;
  bit          emitted_any                                      = 1'b0;
  int unsigned records                                          = 0;
  int unsigned windows                                          = 80;

  function new(kpc_env env);
    super.new(env, "pwr_est_trace");
  endfunction

  // Record every estimate with the inputs the specification says it samples
  virtual function void on_cycle(longint unsigned t);
    est_hist_t h;
    if (fd == 0) return;
    if (p.est.valid) begin
      int unsigned c = p.est.core;
      est_hist_t g = hist[(t-11)%16];  // grant: voltage and temperature
      est_hist_t g1 = hist[(t-10)%16];  // weights and table
      est_hist_t g9 = hist[(t-2)%16];  // weight shift
      string line;
      if (!emitted_any || g1.weight != emitted_weight) begin
        line = "W";
        foreach (g1.weight[e]) line = {line, $sformatf(" %0d", g1.weight[e])};
        $fdisplay(fd, "%s", line);
        emitted_weight = g1.weight;
      end
      if (!emitted_any || int'(g9.shift) != emitted_shift) begin
        $fdisplay(fd, "S %0d", g9.shift);
        emitted_shift = int'(g9.shift);
      end
      if (!emitted_any || g1.leak != emitted_leak) begin
        line = "L";
        for (int v = 0; v < int'(LeakVPoints); v++)
        for (int k = 0; k < int'(LeakTPoints); k++) line = {line, $sformatf(" %0d", g1.leak[v][k])};
        $fdisplay(fd, "%s", line);
        emitted_leak = g1.leak;
      end
      emitted_any = 1'b1;
      check(have_capture[c], $sformatf("cycle %0d: estimate for core %0d without a captured strobe", t, c));
      line = $sformatf("E %0d %0d %0d", c, g.vcode[c/4], g.temp[c]);
      foreach (captured[c][e]) line = {line, $sformatf(" %0d", captured[c][e])};
      line = {line, $sformatf(" %0d %0d", p.est.dyn, p.est.total)};
      $fdisplay(fd, "%s", line);
      have_capture[c] = 1'b0;
      records++;
    end

    // Deltas on the strobe, inputs of this cycle into the history
    foreach (captured[c]) begin
      if (p.evt_valid[c]) begin
        foreach (captured[c][e]) captured[c][e] = p.evt_delta[c][e];
        have_capture[c] = 1'b1;
      end
    end
    foreach (h.vcode[d]) h.vcode[d] = p.est_dom_state[d].vcode;
    foreach (h.temp[c]) h.temp[c] = p.est_temp[c];
    foreach (h.weight[e]) h.weight[e] = p.weight[e];
    h.shift = p.glob.weight_shift;
    h.leak = p.leak;
    hist[t%16] = h;
  endfunction

  // Event strobes and their estimates occupy the first 160 cycles of each event window
  task automatic wait_est_quiet();
    while ((env.vif.cycle % env.evt_window) < 160 || (env.vif.cycle % env.evt_window) + 20 > env.evt_window)
      @(posedge env.vif.clk);
  endtask

  task automatic quiet_wr(logic [15:0] addr, logic [31:0] data);
    wait_est_quiet();
    wr(addr, data);
  endtask

  function int unsigned random_temp();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 4095;
      2: return $urandom_range(0, 511);
      3: return $urandom_range(3584, 4095);
      default: return $urandom_range(0, 4095);
    endcase
  endfunction

  // Event rates from quiet cores to saturated 16-bit deltas
  function void random_events();
    foreach (env.core[c]) begin
      int unsigned kind = $urandom_range(0, 9);
      env.core[c].set_activity(1.0);
      foreach (env.core[c].evt_rate[e]) begin
        real r;
        if (kind < 3) r = real'($urandom_range(0, 200)) / 1000.0;
        else if (kind < 8) r = real'($urandom_range(0, 20000)) / 1000.0;
        else r = real'($urandom_range(50, 100));
        env.core[c].evt_rate[e] = r;
      end
    end
    foreach (env.therm[s]) env.therm[s].force_code = random_temp();
  endfunction

  task automatic random_weights();
    for (int e = 0; e < int'(NumEventsFixed); e++) begin
      int unsigned w = ($urandom_range(0, 5) == 0) ? (($urandom_range(0, 1) == 0) ? 0 : 4095) : $urandom_range(0, 4095);
      quiet_wr(weight_addr(e), w);
    end
    quiet_wr(RegWeightShift, $urandom_range(0, 15));
  endtask

  task automatic random_leak();
    for (int v = 0; v < int'(LeakVPoints); v++)
      for (int k = 0; k < int'(LeakTPoints); k++) begin
        int unsigned l = ($urandom_range(
            0, 7
        ) == 0) ? (($urandom_range(
            0, 1
        ) == 0) ? 0 : 65535) : $urandom_range(
            0, 30000
        );
        wr(leak_addr(v, k), l);
      end
  endtask

  virtual task run();
    if (!$value$plusargs("TRACE=%s", trace_name)) trace_name = "build/pwr_est_trace.txt";
    progress($sformatf("trace %s", trace_name));
    fd = $fopen(trace_name, "w");
    if (fd == 0) begin
      error($sformatf("cannot open trace %s", trace_name));
      return;
    end
    $fdisplay(fd, "# estimation trace, seed-dependent stimulus");
    pwr_start();
    pwr_timebase(200, 20);

    // Voltage codes from 0 at ratio 8 to 255 at ratio 59, so the ceiling walks the voltage axis
    progress("program the V/F table, mask the sensors, random weights and table");
    for (int r = 0; r < 64; r++) wr(vf_addr(r), (r < 8) ? 0 : ((r >= 59) ? 255 : (r - 8) * 5));
    wr(RegVfGuard, 0);
    progress("V/F table written");
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    progress("sensors masked");
    random_leak();
    progress("table written");
    random_weights();
    random_events();
    pwr_wr(RegRatioLimits, 32'h0000_3F08);
    set_ctrl(1'b0, 1'b1);
    progress("DVFS enabled");
    // The short timebase and the first ceiling take effect at the first boundary
    wait_periods(1);

    for (int unsigned w = 0; w < windows; w++) begin
      // New events and temperatures every window, new weights every few, a new ceiling every period
      wait_est_quiet();
      random_events();
      if (w % 4 == 3) random_weights();
      if (w == windows / 2) random_leak();
      if (w % 10 == 0) begin
        int unsigned ceil;
        // Visit both ends of the voltage axis first
        case ((w / 10 < 2) ? w / 10 : $urandom_range(
            0, 3
        ))
          0: ceil = 8;
          1: ceil = $urandom_range(59, 63);
          default: ceil = $urandom_range(8, 63);
        endcase
        pwr_wr(RegRatioLimits, 32'h0000_0008 | (ceil << 8));
      end
      env.wait_cycles(env.evt_window - 160);
      if (w % 10 == 9) progress($sformatf("window %0d: %0d estimates traced", w + 1, records));
    end
    $fclose(fd);
    fd = 0;
    progress($sformatf("%0d estimates written to %s", records, trace_name));
    check(records > 1000, "too few estimates traced");
  endtask
endclass
