// Droop path testbench: front ends, response and ramp limiter

`timescale 1ns / 1ps

module tb_droop_path;
  import kpc_pkg::*;
  import droop_resp_tb_pkg::*;
  import droop_path_tb_pkg::*;

  localparam int DefaultEpisodes = 30;
  localparam int MaxErrors = 20;
  localparam int DispatchReset = KpcDefaultCfg.DispatchReset;

  logic                        clk;
  logic                        rst_ni;
  glob_regs_t                  glob;
  dom_regs_t  [ND-1:0]         dom;
  time_t                       stagger;
  baseline_t  [ND-1:0]         baseline;
  dom_state_t [ND-1:0]         dom_state;
  logic       [NC-1:0][NT-1:0] code;
  logic       [ND-1:0]         peak_thr;
  disp_t      [ND-1:0]         pred_lim;
  disp_t      [NC-1:0]         guard_cap;
  logic       [NC-1:0]         idle;
  level_t     [NC-1:0]         req_level;
  droop_thr_t [ND-1:0]         thr;
  level_t     [NC-1:0]         stretch;
  disp_t      [NC-1:0]         droop_lim;
  logic       [ND-1:0]         dom_stretch;
  logic       [NC-1:0]         droop_evt;
  disp_t      [NC-1:0]         dispatch;

  // Wire the path as the top level does
  for (genvar c = 0; c < NC; c++) begin : g_fe
    kpc_droop_fe #(
        .Cfg(KpcDefaultCfg)
    ) u_fe (
        .clk_i  (clk),
        .rst_ni (rst_ni),
        .en_i   (glob.droop_en),
        .code_i (code[c]),
        .thr_i  (thr[c/CPD]),
        .level_o(req_level[c])
    );
  end

  kpc_droop_resp #(
      .Cfg(KpcDefaultCfg)
  ) u_resp (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .glob_i           (glob),
      .dom_i            (dom),
      .release_stagger_i(stagger),
      .baseline_i       (baseline),
      .dom_state_i      (dom_state),
      .req_level_i      (req_level),
      .thr_o            (thr),
      .stretch_o        (stretch),
      .droop_lim_o      (droop_lim),
      .dom_stretch_o    (dom_stretch),
      .droop_evt_o      (droop_evt)
  );

  kpc_ramp_lim #(
      .Cfg(KpcDefaultCfg)
  ) u_ramp (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .glob_i     (glob),
      .droop_lim_i(droop_lim),
      .pred_lim_i (pred_lim),
      .peak_thr_i (peak_thr),
      .guard_cap_i(guard_cap),
      .idle_i     (idle),
      .dispatch_o (dispatch)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  resp_inputs      rin;
  ramp_inputs      pin;
  resp_model       resp;
  ramp_model       ramp;
  fe_model         fe             [          NC];
  path_episode     ep;
  code_t           code_value     [          NC];
  bit              en;
  int              depth          [          NC];
  int              remain         [          NC];
  history_t        hist           [HistoryDepth];
  int              errors;
  int              checks;
  int              latency_checks;
  longint unsigned cycle_count;
  bit              rst_release;
  int              episodes;
  int              resets;
  int              reset_quiet;
  latency_check    latency;

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void apply();
    glob = '0;
    glob.droop_en = en;
    glob.action = action_e'(rin.action);
    for (int l = 0; l < 4; l++) glob.droop_disp[l] = disp_t'(rin.droop_disp[l]);
    glob.throttle_level = disp_t'(pin.throttle_level);
    glob.wake_level = disp_t'(pin.wake_level);
    glob.ramp_interval = 16'(pin.ramp_interval);
    glob.stagger_interval = 16'(pin.stagger_interval);
    stagger = time_t'(rin.stagger);
    for (int d = 0; d < ND; d++) begin
      dom[d] = '0;
      dom[d].hold_time = 16'(rin.hold_time[d]);
      dom[d].prop_ceil = level_t'(rin.prop_ceil[d]);
      for (int l = 0; l < 3; l++) dom[d].droop_thr[l] = count_t'(rin.droop_thr[d][l]);
      dom[d].droop_hyst = count_t'(rin.droop_hyst[d]);
      for (int i = 0; i < 16; i++) baseline[d][i] = count_t'(rin.baseline[d][i]);
      dom_state[d] = '0;
      dom_state[d].ratio = ratio_t'(rin.ratio[d]);
      dom_state[d].ratio_next = ratio_t'(rin.ratio_next[d]);
      dom_state[d].f_busy = rin.f_busy[d];
      peak_thr[d] = pin.peak[d];
      pred_lim[d] = disp_t'(pin.pred[d]);
    end
    for (int c = 0; c < NC; c++) begin
      code[c] = code_value[c];
      guard_cap[c] = disp_t'(pin.guard[c]);
      idle[c] = pin.idle[c];
    end
  endfunction

  // Record what the latency checks need of this cycle
  function automatic void record();
    history_t h;
    for (int c = 0; c < NC; c++) h.count[c] = code_count(code_value[c]);
    h.enter = resp.enter;
    h.en = en;
    h.action = rin.action;
    h.droop_disp = rin.droop_disp;
    h.monotone = 1;
    for (int l = 1; l < 4; l++) if (rin.droop_disp[l] > rin.droop_disp[l-1]) h.monotone = 0;
    h.in_reset = !rst_ni;
    hist[cycle_count%HistoryDepth] = h;
  endfunction

  // Stretch by edge 2 and dispatch by edge 3 after the code is sampled
  function automatic void check_latency();
    latency_checks += latency.check(hist, cycle_count, reset_quiet, rst_ni, stretch, dispatch);
    while (latency.failures.size() > 0) fail(latency.failures.pop_front());
  endfunction

  // Compare the ports with the models
  function automatic void compare();
    for (int d = 0; d < ND; d++) begin
      for (int l = 0; l < 3; l++) begin
        checks += 2;
        if (int'(thr[d].enter[l]) != resp.enter[d][l])
          fail($sformatf(
               "domain %0d enter[%0d] %0d, expected %0d", d, l, thr[d].enter[l], resp.enter[d][l]));
        if (int'(thr[d].leave[l]) != resp.leave[d][l])
          fail($sformatf(
               "domain %0d leave[%0d] %0d, expected %0d", d, l, thr[d].leave[l], resp.leave[d][l]));
      end
      checks++;
      if (dom_stretch[d] !== resp.dom_stretch(d)) fail($sformatf("domain %0d stretch flag", d));
    end
    for (int c = 0; c < NC; c++) begin
      bit active[3];
      int lvl;
      lvl = fe[c].level(resp.enter[c/CPD], resp.leave[c/CPD], en, active);
      checks += 5;
      if (int'(req_level[c]) != lvl)
        fail($sformatf("core %0d requested level %0d, expected %0d", c, req_level[c], lvl));
      if (int'(stretch[c]) != resp.stretch[c])
        fail($sformatf("core %0d stretch %0d, expected %0d", c, stretch[c], resp.stretch[c]));
      if (int'(droop_lim[c]) != resp.droop_lim(c, rin))
        fail($sformatf(
             "core %0d droop limit %0d, expected %0d", c, droop_lim[c], resp.droop_lim(c, rin)));
      if (droop_evt[c] !== resp.event_pulse[c]) fail($sformatf("core %0d droop event", c));
      if (int'(dispatch[c]) != ramp.dispatch[c])
        fail($sformatf("core %0d dispatch %0d, expected %0d", c, dispatch[c], ramp.dispatch[c]));
    end
  endfunction

  function automatic void check_reset_values();
    checks++;
    if (stretch !== '0 || droop_evt !== '0 || thr !== '0 || req_level !== '0)
      fail("droop outputs not at their reset values during reset");
    for (int c = 0; c < NC; c++) begin
      if (int'(dispatch[c]) != DispatchReset) fail($sformatf("core %0d dispatch in reset", c));
    end
  endfunction

  function automatic void models_reset();
    resp.reset();
    ramp.reset(DispatchReset);
    foreach (fe[c]) fe[c].reset();
  endfunction

  // Step every model across one clock edge
  function automatic void models_step();
    bit active[NC][3];
    int lim   [NC];
    for (int c = 0; c < NC; c++) begin
      rin.req[c] = fe[c].level(resp.enter[c/CPD], resp.leave[c/CPD], en, active[c]);
      lim[c] = resp.droop_lim(c, rin);
    end
    resp.step(rin);
    ramp.step(pin, lim);
    for (int c = 0; c < NC; c++) fe[c].step(code_value[c], active[c]);
  endfunction

  task automatic cycle();
    @(negedge clk);
    if (rst_release) begin
      rst_ni = 1'b1;
      rst_release = 1'b0;
    end
    apply();
    record();
    @(posedge clk);
    if (!rst_ni) models_reset();
    else models_step();
    #0.1;
    cycle_count++;
    if (reset_quiet > 0) reset_quiet--;
    if (!rst_ni) begin
      check_reset_values();
    end else begin
      compare();
      check_latency();
    end
  endtask

  task automatic block_reset(int hold_cycles);
    @(negedge clk);
    #0.3;
    rst_ni = 1'b0;
    resets++;
    #0.1;
    models_reset();
    check_reset_values();
    reset_quiet = 6;
    repeat (hold_cycles) cycle();
    rst_release = 1'b1;
  endtask

  // Thermometer code with the given count and optional isolated bubbles
  function automatic code_t make_code(int count, int noise_rate);
    code_t value;
    value = '0;
    for (int i = 0; i < NT; i++) value[i] = (i < count);
    if ($urandom_range(999) < noise_rate) begin
      int pos;
      pos = $urandom_range(NT - 2, 1);
      value[pos] = ~value[pos];
    end
    if ($urandom_range(999) < noise_rate / 10) value = {$urandom(), $urandom()};
    return value;
  endfunction

  // Program thresholds that sit inside the count range
  function automatic void program_domain(int d, bit monotone);
    int t1;
    int t2;
    int t3;
    rin.hold_time[d] = $urandom_range(12);
    rin.prop_ceil[d] = $urandom_range(3);
    t3 = $urandom_range(8);
    t2 = t3 + $urandom_range(10);
    t1 = t2 + $urandom_range(10);
    if (!monotone) begin
      t1 = $urandom_range(63);
      t2 = $urandom_range(63);
      t3 = $urandom_range(63);
    end
    rin.droop_thr[d][0] = t1;
    rin.droop_thr[d][1] = t2;
    rin.droop_thr[d][2] = t3;
    rin.droop_hyst[d]   = $urandom_range(6);
    for (int i = 0; i < 16; i++) rin.baseline[d][i] = $urandom_range(30, 5);
  endfunction

  task automatic random_episode(int index);
    int reset_at;
    if (!ep.randomize()) $fatal(1, "episode randomization failed");
    if (index % 8 == 3) ep.reset_mid = 1'b1;
    for (int d = 0; d < ND; d++) program_domain(d, $urandom_range(9) != 0);
    rin.action = ep.action;
    pin.ramp_interval = ep.ramp_interval;
    pin.stagger_interval = ep.stagger_interval;
    rin.stagger = ep.release_stagger;
    pin.throttle_level = ep.throttle_level;
    pin.wake_level = ep.wake_level;
    if (ep.monotone) begin
      rin.droop_disp[0] = 15;
      for (int l = 1; l < 4; l++) rin.droop_disp[l] = $urandom_range(rin.droop_disp[l-1]);
    end else begin
      for (int l = 0; l < 4; l++) rin.droop_disp[l] = $urandom_range(15);
    end
    reset_at = ep.reset_mid ? $urandom_range(ep.cycles - 1) : -1;
    for (int i = 0; i < int'(ep.cycles); i++) begin
      // Droop episodes per domain and per core
      for (int d = 0; d < ND; d++) begin
        if ($urandom_range(999) < ep.droop_rate) begin
          int lvl_count;
          int dur;
          lvl_count = $urandom_range(50);
          dur = $urandom_range(ep.max_dur, 1);
          for (int k = 0; k < CPD; k++) begin
            if ($urandom_range(2) != 0) begin
              depth[d*CPD+k]  = lvl_count + $urandom_range(4);
              remain[d*CPD+k] = dur;
            end
          end
        end
      end
      for (int c = 0; c < NC; c++) begin
        if (remain[c] > 0) remain[c]--;
        else depth[c] = $urandom_range(63, 52);
        code_value[c] = make_code(depth[c], ep.noise_rate);
      end

      // Slow path inputs
      for (int d = 0; d < ND; d++) begin
        if ($urandom_range(999) < ep.peak_rate) pin.peak[d] = !pin.peak[d];
        if ($urandom_range(999) < 3) pin.pred[d] = ($urandom_range(2) == 0) ? 15 : $urandom_range(15);
        if ($urandom_range(999) < 5) begin
          rin.ratio[d] = $urandom_range(63);
          rin.ratio_next[d] = $urandom_range(63);
          rin.f_busy[d] = $urandom_range(1);
        end
      end
      for (int c = 0; c < NC; c++) begin
        if ($urandom_range(999) < ep.idle_rate) pin.idle[c] = !pin.idle[c];
        if ($urandom_range(999) < ep.guard_rate) begin
          if ($urandom_range(9) == 0) pin.guard[c] = 0;
          else if ($urandom_range(1) == 0 && pin.guard[c] < 15) pin.guard[c]++;
          else if (pin.guard[c] > 0) pin.guard[c]--;
        end
      end
      if ($urandom_range(999) < ep.en_rate) en = !en;
      if ($urandom_range(999) < ep.action_rate) rin.action = $urandom_range(2);
      if ($urandom_range(999) < 2) pin.ramp_interval = $urandom_range(10);
      if ($urandom_range(999) < 2) pin.stagger_interval = $urandom_range(10);
      if ($urandom_range(999) < 2) rin.stagger = $urandom_range(100, 1);

      if (i == reset_at) begin
        block_reset($urandom_range(3));
        en = 1'b1;
      end
      cycle();
    end
    if (index % 5 == 0)
      $display(
          "episode %0d: %0d cycles, %0d checks, %0d latency checks, %0d errors",
          index,
          cycle_count,
          checks,
          latency_checks,
          errors
      );
  endtask

  initial begin
    rin  = new();
    pin  = new();
    resp = new();
    ramp = new(DispatchReset);
    ep   = new();
    latency = new();
    foreach (fe[c]) fe[c] = new();
    errors = 0;
    resets = 0;
    checks = 0;
    latency_checks = 0;
    cycle_count = 0;
    rst_release = 1'b0;
    reset_quiet = 0;
    en = 1'b1;
    rin.action = 0;
    rin.stagger = StaggerReset;
    for (int l = 0; l < 4; l++) rin.droop_disp[l] = 15;
    for (int d = 0; d < ND; d++) begin
      program_domain(d, 1'b1);
      rin.ratio[d] = 20;
      rin.ratio_next[d] = 20;
      rin.f_busy[d] = 1'b0;
      pin.peak[d] = 1'b0;
      pin.pred[d] = 15;
    end
    for (int c = 0; c < NC; c++) begin
      depth[c] = 63;
      remain[c] = 0;
      code_value[c] = '1;
      pin.guard[c] = 15;
      pin.idle[c] = 1'b0;
    end
    pin.throttle_level = 4;
    pin.wake_level = 2;
    pin.ramp_interval = 4;
    pin.stagger_interval = 8;
    foreach (hist[i]) hist[i].in_reset = 1;

    // Start in reset
    rst_ni = 1'b0;
    apply();
    repeat (3) @(posedge clk);
    #0.1;
    check_reset_values();
    rst_release = 1'b1;

    if (!$value$plusargs("episodes=%d", episodes)) episodes = DefaultEpisodes;
    $display("random: %0d episodes", episodes);
    for (int e = 0; e < episodes; e++) random_episode(e);

    resp.report();
    ramp.report();
    $display("%0d cycles, %0d checks, %0d latency checks, %0d errors", cycle_count, checks,
             latency_checks, errors);
    if (latency_checks == 0) begin
      $display("ERROR: no latency check ran");
      errors++;
    end
    if (ramp.holes() != 0) begin
      $display("ERROR: %0d ramp rules never exercised", ramp.holes());
      errors++;
    end
    $display("%0d block resets under traffic", resets);
    if (resets == 0) begin
      $display("ERROR: no reset under traffic");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "droop path: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
