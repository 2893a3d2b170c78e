// Droop prediction under steady traffic

`timescale 1ns / 1ps

module tb_pred_traffic;
  import kpc_pkg::*;

  localparam int NC = KpcDefaultCfg.NumCores;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;
  localparam int MaxErrors = 20;

  // Lane 0 runs with prediction enabled, lane 1 with it disabled, on one demand
  localparam int Lanes = 2;
  localparam int LaneOn = 0;
  localparam int LaneOff = 1;

  // Reset values of the prediction settings
  localparam int ResetFast = 2;
  localparam int ResetSlow = 5;
  localparam int ResetMask = 16;
  localparam int ResetDisp[3] = '{12, 10, 8};
  localparam int ResetThr = 78;
  localparam int ResetEntry = 2;
  localparam int ResetHold = 64;
  localparam int RampInterval = 100;

  localparam int DefaultCycles = 1_000_000;
  localparam int WarmCycles = 2000;
  localparam real MaxLossPercent = 1.0;

  logic                          clk;
  logic                          rst_ni;
  glob_regs_t                    glob            [Lanes];
  dom_regs_t     [     ND-1:0]   dom;
  dom_state_t    [     ND-1:0]   dom_state;
  level_t        [     NC-1:0]   stretch;
  disp_t         [     NC-1:0]   droop_lim;
  logic          [     ND-1:0]   peak_thr;
  disp_t         [     NC-1:0]   guard_cap;
  logic          [     NC-1:0]   idle;
  disp_t         [     NC-1:0]   slots           [Lanes];
  disp_t         [     NC-1:0]   dispatch        [Lanes];
  disp_t         [     ND-1:0]   pred_lim        [Lanes];
  level_t        [     ND-1:0]   pred_level      [Lanes];
  logic          [     ND-1:0]   pred_evt        [Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    kpc_droop_pred #(
        .Cfg(KpcDefaultCfg)
    ) u_pred (
        .clk_i       (clk),
        .rst_ni      (rst_ni),
        .glob_i      (glob[l]),
        .dom_i       (dom),
        .dom_state_i (dom_state),
        .slots_i     (slots[l]),
        .dispatch_i  (dispatch[l]),
        .stretch_i   (stretch),
        .pred_lim_o  (pred_lim[l]),
        .pred_level_o(pred_level[l]),
        .pred_evt_o  (pred_evt[l])
    );

    kpc_ramp_lim #(
        .Cfg(KpcDefaultCfg)
    ) u_ramp (
        .clk_i      (clk),
        .rst_ni     (rst_ni),
        .glob_i     (glob[l]),
        .droop_lim_i(droop_lim),
        .pred_lim_i (pred_lim[l]),
        .peak_thr_i (peak_thr),
        .guard_cap_i(guard_cap),
        .idle_i     (idle),
        .dispatch_o (dispatch[l])
    );
  end

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  int              errors;
  int              checks;
  longint unsigned cycle_count;
  int              demand          [NC];
  int              prev_level      [Lanes][ND];
  int              prev_lim        [Lanes][ND];
  int              ramped          [Lanes][NC];
  int              ramp_count      [Lanes][NC];
  bit              prev_valid;
  bit              measuring;
  longint unsigned dispatched      [Lanes];
  longint unsigned triggers        [Lanes];
  longint unsigned limited_cycles;
  int              max_level;

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cycle_count, what);
  endfunction

  // Register values: prediction settings at reset, the rest at no limit
  function automatic void program_registers();
    for (int l = 0; l < Lanes; l++) begin
      glob[l] = '0;
      glob[l].action = ActionStretch;
      glob[l].droop_disp = {4'd4, 4'd8, 4'd12, 4'd15};
      glob[l].ramp_interval = 16'(RampInterval);
      glob[l].stagger_interval = 16'd100;
      glob[l].wake_level = 4'd4;
      glob[l].throttle_level = 4'd4;
      glob[l].pred_en = 1'b0;
      glob[l].pred_fast_shift = pred_fast_t'(ResetFast);
      glob[l].pred_slow_shift = pred_slow_t'(ResetSlow);
      glob[l].pred_mask = pred_mask_t'(ResetMask);
      for (int k = 0; k < PredLevels; k++) glob[l].pred_disp[k] = disp_t'(ResetDisp[k]);
    end
    for (int d = 0; d < ND; d++) begin
      dom[d] = '0;
      dom[d].hold_time = 16'd64;
      dom[d].pred_hold = time_t'(ResetHold);
      dom[d].pred_thr = pred_thr_t'(ResetThr);
      dom[d].pred_entry = level_t'(ResetEntry);
      dom_state[d] = '0;
      dom_state[d].ratio = ratio_t'(KpcDefaultCfg.BootRatio);
      dom_state[d].ratio_next = ratio_t'(KpcDefaultCfg.BootRatio);
    end
    stretch = '0;
    droop_lim = {NC{DispFull}};
    peak_thr = '0;
    guard_cap = {NC{DispFull}};
    idle = '0;
  endfunction

  // Binomial(15, 1/2) demand on every core
  function automatic void traffic_demand();
    for (int c = 0; c < NC; c++) demand[c] = $countones(15'($urandom()));
  endfunction

  function automatic void fixed_demand(int n);
    for (int c = 0; c < NC; c++) demand[c] = n;
  endfunction

  // Advance the ramped value of a core to the next edge, the prediction limit its only slow limit
  function automatic void ramp_step(int l, int c, int target);
    if (target < ramped[l][c]) begin
      ramped[l][c] = target;
      ramp_count[l][c] = 0;
    end else if (target == ramped[l][c]) begin
      ramp_count[l][c] = 0;
    end else if (ramp_count[l][c] + 1 >= RampInterval) begin
      ramped[l][c]++;
      ramp_count[l][c] = 0;
    end else begin
      ramp_count[l][c]++;
    end
  endfunction

  // Check the pins of both lanes against the rules of the specification
  function automatic void check_pins();
    for (int l = 0; l < Lanes; l++) begin
      for (int d = 0; d < ND; d++) begin
        int level = int'(pred_level[l][d]);
        int lim = (level == 0) ? 15 : ResetDisp[level-1];
        checks++;
        if (int'(pred_lim[l][d]) != lim)
          fail($sformatf("lane %0d domain %0d prediction limit %0d at level %0d, expected %0d", l, d,
                         pred_lim[l][d], level, lim));
        if (level > ResetEntry)
          fail($sformatf("lane %0d domain %0d level %0d above the entry level", l, d, level));
        if (l == LaneOff && level != 0)
          fail($sformatf("domain %0d level %0d with prediction disabled", d, level));
        if (!prev_valid) continue;
        if (pred_evt[l][d] !== (level != 0 && prev_level[l][d] == 0))
          fail($sformatf("lane %0d domain %0d event %0b, level %0d after %0d", l, d, pred_evt[l][d],
                         level, prev_level[l][d]));
        if (level < prev_level[l][d] - 1)
          fail($sformatf("lane %0d domain %0d level fell from %0d to %0d", l, d, prev_level[l][d],
                         level));
        for (int c = d * CPD; c < (d + 1) * CPD; c++) begin
          ramp_step(l, c, prev_lim[l][d]);
          checks++;
          if (int'(dispatch[l][c]) != ramped[l][c])
            fail($sformatf("lane %0d core %0d dispatch %0d, expected %0d ramped toward the prediction limit %0d of the cycle before",
                           l, c, dispatch[l][c], ramped[l][c], prev_lim[l][d]));
        end
      end
    end
  endfunction

  // Run one cycle: slots from the demand and the pins, checks, counts
  task automatic cycle();
    @(negedge clk);
    check_pins();
    for (int l = 0; l < Lanes; l++) begin
      for (int c = 0; c < NC; c++) begin
        int used = (demand[c] < int'(dispatch[l][c])) ? demand[c] : int'(dispatch[l][c]);
        slots[l][c] = disp_t'(used);
        if (measuring) dispatched[l] += longint'(used);
      end
      for (int d = 0; d < ND; d++) begin
        if (measuring && pred_evt[l][d]) triggers[l]++;
        if (measuring && l == LaneOn && pred_level[l][d] != 0) limited_cycles++;
        if (int'(pred_level[l][d]) > max_level && l == LaneOn) max_level = int'(pred_level[l][d]);
        prev_level[l][d] = int'(pred_level[l][d]);
        prev_lim[l][d] = int'(pred_lim[l][d]);
      end
    end
    prev_valid = 1'b1;
    cycle_count++;
  endtask

  // All cores step from 3 to 15 slots at once: every domain predicts within 5 edges
  task automatic directed_step();
    longint unsigned t0;
    int seen[ND];
    int level_zero_at;
    int free_at;
    fixed_demand(3);
    repeat (1000) cycle();
    for (int d = 0; d < ND; d++) begin
      checks++;
      if (pred_level[LaneOn][d] != 0) fail($sformatf("domain %0d level %0d before the step", d, pred_level[LaneOn][d]));
    end
    $display("step: every core from 3 to 15 slots");
    fixed_demand(15);
    t0 = cycle_count;
    foreach (seen[d]) seen[d] = 0;
    for (int k = 0; k < 8; k++) begin
      cycle();
      for (int c = 0; c < NC; c++) begin
        int pin = int'(dispatch[LaneOn][c]);
        checks++;
        if (k < 5 && pin != 15) fail($sformatf("core %0d dispatch %0d %0d cycles after the step, expected 15", c, pin, k));
        if (k >= 5 && pin != ResetDisp[ResetEntry-1])
          fail($sformatf("core %0d dispatch %0d %0d cycles after the step, expected %0d", c, pin, k,
                         ResetDisp[ResetEntry-1]));
        if (int'(dispatch[LaneOff][c]) != 15)
          fail($sformatf("core %0d dispatch %0d with prediction disabled", c, dispatch[LaneOff][c]));
      end
      for (int d = 0; d < ND; d++) seen[d] += int'(pred_evt[LaneOn][d]);
    end
    for (int d = 0; d < ND; d++) begin
      checks++;
      if (seen[d] != 1) fail($sformatf("domain %0d: %0d prediction events after the step, expected 1", d, seen[d]));
    end

    // Release under constant full demand: level 0, every pin ramped back to 15, no new trigger
    foreach (seen[d]) seen[d] = 0;
    level_zero_at = -1;
    free_at = -1;
    for (int k = 0; k < 3000; k++) begin
      bit all_free = 1'b1;
      cycle();
      for (int d = 0; d < ND; d++) seen[d] += int'(pred_evt[LaneOn][d]);
      for (int c = 0; c < NC; c++) if (dispatch[LaneOn][c] != DispFull) all_free = 1'b0;
      if (level_zero_at < 0 && pred_level[LaneOn] == '0) level_zero_at = k;
      if (free_at < 0 && all_free) free_at = k;
    end
    for (int d = 0; d < ND; d++) begin
      checks++;
      if (seen[d] != 0 || pred_level[LaneOn][d] != 0)
        fail($sformatf("domain %0d: %0d new triggers and level %0d after the release under full demand", d,
                       seen[d], pred_level[LaneOn][d]));
    end
    for (int c = 0; c < NC; c++) begin
      checks++;
      if (dispatch[LaneOn][c] != DispFull)
        fail($sformatf("core %0d dispatch %0d after the release under full demand", c, dispatch[LaneOn][c]));
    end
    $display("step: predicted at the pins 5 cycles after the step, level 0 after %0d cycles, every pin at 15 after %0d cycles, no new trigger",
             level_zero_at, free_at);
  endtask

  initial begin
    int unsigned seed;
    int measure_cycles;
    real loss;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", measure_cycles)) measure_cycles = DefaultCycles;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle_count = 0;
    prev_valid = 1'b0;
    measuring = 1'b0;
    limited_cycles = 0;
    max_level = 0;
    foreach (dispatched[l]) dispatched[l] = 0;
    foreach (triggers[l]) triggers[l] = 0;
    program_registers();
    fixed_demand(0);
    foreach (slots[l]) slots[l] = '0;
    foreach (ramped[l, c]) begin
      ramped[l][c] = 15;
      ramp_count[l][c] = 0;
    end

    // Reset, then let the averages settle on the traffic with prediction disabled
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    $display("warm-up: %0d cycles of traffic with prediction disabled", WarmCycles);
    for (int k = 0; k < WarmCycles; k++) begin
      traffic_demand();
      cycle();
    end

    // Measure both lanes on the same demand
    glob[LaneOn].pred_en = 1'b1;
    measuring = 1'b1;
    $display("traffic: %0d cycles, binomial(15, 1/2) demand per core, seed %0d", measure_cycles, seed);
    for (int k = 0; k < measure_cycles; k++) begin
      traffic_demand();
      cycle();
      if ((k + 1) % 200_000 == 0)
        $display("- %0d cycles: %0d triggers, %0d slots lost", k + 1, triggers[LaneOn],
                 dispatched[LaneOff] - dispatched[LaneOn]);
    end
    measuring = 1'b0;
    loss = 100.0 * real'(dispatched[LaneOff] - dispatched[LaneOn]) / real'(dispatched[LaneOff]);
    $display("slots dispatched: %0d with prediction, %0d without", dispatched[LaneOn], dispatched[LaneOff]);
    $display("loss %0.4f%% (target at most %0.1f%%), %0.1f triggers per 10^6 cycles, %0d domain-cycles above level 0, highest level %0d",
             loss, MaxLossPercent, real'(triggers[LaneOn]) * 1.0e6 / real'(measure_cycles), limited_cycles, max_level);
    if (dispatched[LaneOn] > dispatched[LaneOff])
      fail("more slots dispatched with prediction than without");
    if (loss > MaxLossPercent) fail($sformatf("loss %0.4f%% above %0.1f%%", loss, MaxLossPercent));

    // A predictor that never acts would pass the loss target
    directed_step();

    $display("%0d cycles, %0d checks, %0d errors", cycle_count, checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "prediction traffic: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
