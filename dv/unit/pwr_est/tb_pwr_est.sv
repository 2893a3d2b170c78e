// Estimator idle unit testbench

module tb_pwr_est;
  import kpc_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;
  localparam int NC = Cfg.NumCores;
  localparam int NE = Cfg.NumEvents;
  localparam int ND = Cfg.NumDomains;
  localparam int NP = Cfg.NumParts;
  localparam int NS = Cfg.NumSensors;
  localparam int MinStrobeGap = 160;
  localparam int ThrLag = 2;

  logic                         clk;
  logic                         rst_n;
  tick_t                        tick;
  recip_t                       period_recip;
  glob_regs_t                   glob;
  part_idx_t   [NC-1:0]         core_map;
  weight_t     [NE-1:0]         weight;
  leak_table_t                  leak;
  dom_state_t  [ND-1:0]         dom_state;
  temp_t       [NS-1:0]         temp;
  logic        [NC-1:0]         evt_valid;
  delta_t      [NC-1:0][NE-1:0] evt_delta;
  disp_t       [NC-1:0]         dispatch;
  est_rec_t                     est;
  pwr_core_t   [NC-1:0]         core_est;
  pwr_core_t   [NC-1:0]         core_leak;
  logic        [NC-1:0]         idle;
  logic        [NC-1:0]         overrun;
  logic                         win_valid;
  pwr_t        [NP-1:0]         part_pwr;
  pwr_t        [ND-1:0]         dom_pwr;
  pwr_t                         socket_pwr;
  logic                         avg_valid;
  pwr_core_t   [NC-1:0]         core_avg;
  pwr_t        [NP-1:0]         part_avg;

  kpc_pwr_est #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .period_recip_i(period_recip),
      .glob_i        (glob),
      .core_map_i    (core_map),
      .weight_i      (weight),
      .leak_i        (leak),
      .dom_state_i   (dom_state),
      .temp_i        (temp),
      .evt_valid_i   (evt_valid),
      .evt_delta_i   (evt_delta),
      .dispatch_i    (dispatch),
      .est_o         (est),
      .core_est_o    (core_est),
      .core_leak_o   (core_leak),
      .idle_o        (idle),
      .overrun_o     (overrun),
      .win_valid_o   (win_valid),
      .part_pwr_o    (part_pwr),
      .dom_pwr_o     (dom_pwr),
      .socket_pwr_o  (socket_pwr),
      .avg_valid_o   (avg_valid),
      .core_avg_o    (core_avg),
      .part_avg_o    (part_avg)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  // Model state, from the estimation specification
  int     errors;
  longint cycle;
  longint checks;
  int     records;
  int     idle_records;
  int     zero_limit_records;
  int     lw_run             [    NC];
  int     lw_pending         [    NC];
  longint dyn_pending        [    NC];
  bit     pending            [    NC];
  longint next_strobe        [    NC];
  bit     idle_model         [    NC];
  int     thr_hist           [ThrLag];
  int     shift;
  int     fixed_dyn;
  int     new_thr;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Dynamic estimate of one set of deltas
  function automatic longint dyn_of(delta_t [NE-1:0] d);
    longint sum = 0;
    for (int e = 0; e < NE; e++) sum += longint'(d[e]) * longint'(weight[e]);
    sum = sum >> shift;
    return (sum > 65535) ? 65535 : sum;
  endfunction

  // Check the outputs of the current cycle
  task automatic check_outputs();
    if (est.valid) begin
      int c = int'(est.core);
      longint lhs, rhs;
      bit expect_idle;
      records++;
      if (!pending[c]) begin
        fail($sformatf("record for core %0d without a strobe", c));
      end else begin
        lhs = dyn_pending[c] * 15;
        rhs = longint'(thr_hist[ThrLag-1]) * longint'(lw_pending[c]);
        expect_idle = lhs < rhs;
        if (longint'(est.dyn) != dyn_pending[c])
          fail($sformatf("core %0d dyn %0d expected %0d", c, est.dyn, dyn_pending[c]));
        if (idle[c] !== expect_idle)
          fail($sformatf(
               "core %0d idle %b expected %b (dyn %0d, thr %0d, Lw %0d)",
               c,
               idle[c],
               expect_idle,
               dyn_pending[c],
               thr_hist[ThrLag-1],
               lw_pending[c]
               ));
        if (core_leak[c] !== core_est[c] - est.dyn)
          fail($sformatf(
               "core %0d leak %0d, total %0d, dyn %0d", c, core_leak[c], core_est[c], est.dyn));
        idle_model[c] = expect_idle;
        if (expect_idle) idle_records++;
        if (lw_pending[c] == 0) zero_limit_records++;
        pending[c] = 1'b0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (idle[c] !== idle_model[c])
        fail($sformatf(
             "core %0d idle %b, expected %b held from its last record", c, idle[c], idle_model[c]));
      checks++;
    end
  endtask

  // Random deltas near the threshold scale
  task automatic random_deltas(int c, int scale);
    for (int e = 0; e < NE; e++) begin
      evt_delta[c][e] = ($urandom_range(0, 3) == 0) ? delta_t'($urandom_range(0, scale)) : '0;
    end
    if (fixed_dyn >= 0) begin
      evt_delta[c] = '0;
      evt_delta[c][0] = delta_t'(fixed_dyn);
    end
  endtask

  // Drive one cycle's inputs and step the model over the coming edge
  task automatic drive_cycle(int limit_mode, int scale);
    evt_valid = '0;
    if (new_thr >= 0) glob.idle_thr = pwr_core_t'(new_thr);
    new_thr = -1;
    for (int c = 0; c < NC; c++) begin
      case (limit_mode)
        0: if ($urandom_range(0, 49) == 0) dispatch[c] = disp_t'($urandom_range(1, 15));
        1: if ($urandom_range(0, 199) == 0) dispatch[c] = disp_t'($urandom_range(0, 15));
        default: ;
      endcase
      if (cycle >= next_strobe[c]) begin
        evt_valid[c] = 1'b1;
        random_deltas(c, scale);
        next_strobe[c] = cycle + MinStrobeGap + $urandom_range(0, 240);
      end
    end
    // Keep the threshold of the last cycles, index 0 is this cycle
    for (int k = ThrLag - 1; k > 0; k--) thr_hist[k] = thr_hist[k-1];
    thr_hist[0] = int'(glob.idle_thr);

    // Lowest limit from the previous strobe to this one, both included
    for (int c = 0; c < NC; c++) begin
      int v = int'(dispatch[c]);
      int low = (lw_run[c] < v) ? lw_run[c] : v;
      if (evt_valid[c]) begin
        lw_pending[c]  = low;
        dyn_pending[c] = dyn_of(evt_delta[c]);
        pending[c]     = 1'b1;
        lw_run[c]      = v;
      end else begin
        lw_run[c] = low;
      end
    end
  endtask

  task automatic step(int limit_mode, int scale);
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_cycle(limit_mode, scale);
  endtask

  // Every core strobes at once with fixed deltas and a fixed limit
  task automatic directed(string what, int dyn, int limit, int thr, bit expect_idle);
    new_thr   = thr;
    fixed_dyn = dyn;
    for (int c = 0; c < NC; c++) dispatch[c] = disp_t'(limit);
    repeat (MinStrobeGap + 10) step(2, 0);
    // Strobe twice so that the second window saw only this limit
    repeat (2) begin
      for (int c = 0; c < NC; c++) next_strobe[c] = cycle + 1;
      step(2, 0);
      for (int c = 0; c < NC; c++) next_strobe[c] = cycle + MinStrobeGap + 1000;
      repeat (MinStrobeGap) step(2, 0);
    end
    for (int c = 0; c < NC; c++) begin
      if (idle[c] !== expect_idle)
        fail($sformatf("%s: core %0d idle %b, expected %b", what, c, idle[c], expect_idle));
    end
    $display("directed: %s: dyn %0d, limit %0d, idle_thr %0d, idle %b", what, dyn, limit, thr,
             idle[0]);
  endtask

  // Directed cases, run from one call so that the cycle code is generated once.
  // Wake level 2, 0.5 W threshold: a thread at 0.4 W leaves idle.
  typedef struct {
    string what;
    int    dyn;
    int    limit;
    int    thr;
    bit    expect_idle;
  } directed_case_t;

  directed_case_t cases[5] = '{
      '{"thread throttled to the wake level", 410, 2, 512, 1'b0},
      '{"same activity at the full limit", 410, 15, 512, 1'b1},
      '{"no events at the wake level", 0, 2, 512, 1'b1},
      '{"no events, limit 0 in the window", 0, 0, 512, 1'b0},
      '{"threshold 0 turns idle off", 0, 15, 0, 1'b0}
  };

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    checks = 0;
    records = 0;
    idle_records = 0;
    zero_limit_records = 0;
    tick = '0;
    period_recip = '0;
    glob = '0;
    core_map = '0;
    leak = '0;
    evt_valid = '0;
    evt_delta = '0;
    for (int v = 0; v < LeakVPoints; v++)
    for (int t = 0; t < LeakTPoints; t++) leak[v][t] = pwr_core_t'($urandom_range(0, 4000));
    for (int d = 0; d < ND; d++)
    dom_state[d] = '{
        ratio: '0,
        ratio_next: '0,
        f_busy: 1'b0,
        vcode: vcode_t'($urandom_range(0, 255))
    };
    for (int s = 0; s < NS; s++) temp[s] = temp_t'($urandom_range(0, 4095));
    for (int c = 0; c < NC; c++) begin
      dispatch[c] = DispFull;
      lw_run[c] = 15;
      pending[c] = 1'b0;
      idle_model[c] = 1'b0;
      next_strobe[c] = 1000000;
    end
    for (int k = 0; k < ThrLag; k++) thr_hist[k] = 0;

    // Weights of 1 make dyn equal to the delta in the directed cases
    shift = 0;
    fixed_dyn = 0;
    new_thr = -1;
    weight = '0;
    weight[0] = weight_t'(1);
    glob.weight_shift = shift_t'(shift);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    foreach (cases[k]) begin
      directed(cases[k].what, cases[k].dyn, cases[k].limit, cases[k].thr, cases[k].expect_idle);
    end

    // Random deltas, weights, limits and thresholds
    fixed_dyn = -1;
    for (int e = 0; e < NE; e++) weight[e] = weight_t'($urandom_range(0, 7));
    shift = $urandom_range(0, 2);
    glob.weight_shift = shift_t'(shift);
    for (int c = 0; c < NC; c++) next_strobe[c] = cycle + 1 + $urandom_range(0, 300);
    for (int phase = 0; phase < 12; phase++) begin
      new_thr = $urandom_range(0, 3000);
      repeat (4000) begin
        if ($urandom_range(0, 999) == 0) new_thr = $urandom_range(0, 3000);
        step(phase % 2, 600);
      end
      $display("phase %0d: %0d records, %0d idle, %0d with a limit of 0 in the window", phase,
               records, idle_records, zero_limit_records);
    end

    if (records < 1000) fail($sformatf("only %0d records", records));
    if (idle_records == 0 || idle_records == records) fail("idle never or always set");
    if (zero_limit_records == 0) fail("no window with a limit of 0");
    $display("%0d records, %0d idle, %0d checks", records, idle_records, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
