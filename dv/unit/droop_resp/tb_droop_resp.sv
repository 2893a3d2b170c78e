// Droop response unit testbench

`timescale 1ns / 1ps

module tb_droop_resp;
  import kpc_pkg::*;
  import droop_resp_tb_pkg::*;
  import kpc_bench_pkg::*;

  localparam int DefaultEpisodes = 24;

  logic                clk;
  logic                rst_ni;
  glob_regs_t          glob;
  dom_regs_t  [ND-1:0] dom;
  time_t               stagger;
  baseline_t  [ND-1:0] baseline;
  dom_state_t [ND-1:0] dom_state;
  level_t     [NC-1:0] req;
  droop_thr_t [ND-1:0] thr;
  level_t     [NC-1:0] stretch;
  disp_t      [NC-1:0] droop_lim;
  logic       [ND-1:0] dom_stretch;
  logic       [NC-1:0] droop_evt;

  kpc_droop_resp #(
      .Cfg(KpcDefaultCfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .glob_i           (glob),
      .dom_i            (dom),
      .release_stagger_i(stagger),
      .baseline_i       (baseline),
      .dom_state_i      (dom_state),
      .req_level_i      (req),
      .thr_o            (thr),
      .stretch_o        (stretch),
      .droop_lim_o      (droop_lim),
      .dom_stretch_o    (dom_stretch),
      .droop_evt_o      (droop_evt)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  resp_inputs  in;
  resp_tracker models;
  req_gen      gen;
  episode      ep;
  dom_setting  ds;
  bench_tally  tally;
  int          prev_stretch   [NC];
  bit          prev_valid;
  bit          rst_release;
  int          episodes;
  int          resets;
  int          seen_level     [NC];
  bit          seen_valid     [NC];
  longint      last_change    [NC];
  bit          change_valid   [NC];
  longint      last_dom_step  [ND];
  bit          dom_step_valid [ND];
  longint      bound_start    [NC];
  bit          bound_valid    [NC];
  int          bound_hold     [NC];
  int          bound_stagger  [NC];
  longint      release_checks;
  longint      bound_checks;
  longint      spacing_checks;

  // Drive the unit ports from the input record
  function automatic void apply();
    glob = '0;
    glob.action = action_e'(in.action);
    for (int l = 0; l < 4; l++) glob.droop_disp[l] = disp_t'(in.droop_disp[l]);
    for (int d = 0; d < ND; d++) begin
      dom[d] = '0;
      dom[d].hold_time = 16'(in.hold_time[d]);
      dom[d].prop_ceil = level_t'(in.prop_ceil[d]);
      for (int l = 0; l < 3; l++) dom[d].droop_thr[l] = count_t'(in.droop_thr[d][l]);
      dom[d].droop_hyst = count_t'(in.droop_hyst[d]);
      for (int i = 0; i < 16; i++) baseline[d][i] = count_t'(in.baseline[d][i]);
      dom_state[d] = '0;
      dom_state[d].ratio = ratio_t'(in.ratio[d]);
      dom_state[d].ratio_next = ratio_t'(in.ratio_next[d]);
      dom_state[d].f_busy = in.f_busy[d];
      dom_state[d].vcode = vcode_t'($urandom());
    end
    for (int c = 0; c < NC; c++) req[c] = level_t'(in.req[c]);
    stagger = time_t'(in.stagger);
  endfunction

  // Compare every output with the model
  function automatic void compare();
    models.compare(tally, in, thr, dom_stretch, stretch, droop_lim, droop_evt);
  endfunction

  // Target of a core from the requests and the ceiling of its domain
  function automatic int pin_target(int c);
    int d;
    int top;
    d   = c / CPD;
    top = 0;
    for (int k = 0; k < CPD; k++) if (in.req[d*CPD+k] > top) top = in.req[d*CPD+k];
    if (top > in.prop_ceil[d]) top = in.prop_ceil[d];
    return (top > in.req[c]) ? top : in.req[c];
  endfunction

  // Longest gap between two release steps of one core with its target below its level
  function automatic int release_bound(int hold, int stagger_cycles);
    int first;
    int second;
    first  = ((hold == 0) ? 1 : hold) + (CPD - 1) * stagger_cycles;
    second = CPD * stagger_cycles;
    return (first > second) ? first : second;
  endfunction

  function automatic void forget_release_history();
    for (int c = 0; c < NC; c++) begin
      seen_valid[c]   = 1'b0;
      change_valid[c] = 1'b0;
      bound_valid[c]  = 1'b0;
    end
    for (int d = 0; d < ND; d++) dom_step_valid[d] = 1'b0;
  endfunction

  // Check the release rules at the stretch pins, which show the level unless the action is
  // throttle alone
  function automatic void check_release();
    longint edge_index;
    int     steps      [ND];
    edge_index = longint'(tally.cycles);
    for (int d = 0; d < ND; d++) steps[d] = 0;
    for (int c = 0; c < NC; c++) begin
      int d;
      int level_now;
      int target;
      int hold;
      int bound;
      bit shown;
      d = c / CPD;
      level_now = int'(stretch[c]);
      target = pin_target(c);
      hold = (in.hold_time[d] == 0) ? 1 : in.hold_time[d];
      shown = (in.action != 1);
      bound = release_bound(bound_hold[c], bound_stagger[c]);
      if (!shown || !seen_valid[c]) begin
        change_valid[c] = 1'b0;
        bound_valid[c]  = 1'b0;
      end else begin
        // End the bound interval when the target reaches the level or a setting changes
        if (bound_valid[c] && (target >= seen_level[c] || in.hold_time[d] != bound_hold[c] ||
                               in.stagger != bound_stagger[c]))
          bound_valid[c] = 1'b0;

        if (level_now < seen_level[c]) begin
          release_checks++;
          tally.checks += 4;
          if (level_now != seen_level[c] - 1)
            tally.fail($sformatf(
                       "core %0d released from %0d to %0d in one edge", c, seen_level[c], level_now
                       ));
          if (target >= seen_level[c])
            tally.fail($sformatf(
                       "core %0d released from %0d with target %0d", c, seen_level[c], target));
          if (change_valid[c] && edge_index - last_change[c] < longint'(hold))
            tally.fail($sformatf(
                       "core %0d released %0d cycles after its last change, hold %0d",
                       c,
                       edge_index - last_change[c],
                       hold
                       ));
          if (in.stagger > 0 && dom_step_valid[d]) spacing_checks++;
          if (bound_valid[c]) bound_checks++;
          if (in.stagger > 0 && dom_step_valid[d] &&
              edge_index - last_dom_step[d] < longint'(in.stagger))
            tally.fail($sformatf(
                       "domain %0d released %0d cycles after its last one, stagger %0d",
                       d,
                       edge_index - last_dom_step[d],
                       in.stagger
                       ));
          steps[d]++;
          last_change[c]   = edge_index;
          change_valid[c]  = 1'b1;
          bound_start[c]   = edge_index;
          bound_valid[c]   = 1'b1;
          bound_hold[c]    = in.hold_time[d];
          bound_stagger[c] = in.stagger;
        end else if (level_now > seen_level[c]) begin
          last_change[c]  = edge_index;
          change_valid[c] = 1'b1;
          bound_valid[c]  = 1'b0;
        end else if (bound_valid[c] && edge_index - bound_start[c] >= longint'(bound)) begin
          tally.checks++;
          tally.fail($sformatf(
                     "core %0d held level %0d for %0d cycles after a release, bound %0d",
                     c,
                     level_now,
                     edge_index - bound_start[c],
                     bound
                     ));
          bound_valid[c] = 1'b0;
        end
      end
      seen_level[c] = level_now;
      seen_valid[c] = shown;
    end

    // One release step per edge and domain with the stagger on
    for (int d = 0; d < ND; d++) begin
      if (steps[d] == 0) continue;
      tally.checks++;
      if (in.stagger > 0 && steps[d] > 1)
        tally.fail(
            $sformatf(
            "domain %0d took %0d release steps in one edge, stagger %0d", d, steps[d], in.stagger));
      last_dom_step[d]  = edge_index;
      dom_step_valid[d] = 1'b1;
    end
  endfunction

  // Check the response bound and the release rule without the model
  function automatic void check_bounds();
    for (int c = 0; c < NC; c++) begin
      tally.checks++;
      if (in.action != 1 && int'(stretch[c]) < in.req[c])
        tally.fail(
            $sformatf(
            "core %0d stretch %0d below its request %0d one edge later", c, stretch[c], in.req[c]));
      if (prev_valid && in.action != 1 && prev_stretch[c] > int'(stretch[c]) + 1)
        tally.fail($sformatf(
                   "core %0d stretch released from %0d to %0d", c, prev_stretch[c], stretch[c]));
      prev_stretch[c] = int'(stretch[c]);
    end
    prev_valid = 1'b1;
  endfunction

  function automatic void check_reset_values();
    tally.checks++;
    if (stretch !== '0 || droop_evt !== '0 || dom_stretch !== '0 || thr !== '0)
      tally.fail("outputs not at their reset values during reset");
    for (int c = 0; c < NC; c++) begin
      if (droop_lim[c] !== DispFull) tally.fail($sformatf("core %0d droop limit in reset", c));
    end
  endfunction

  // Run one clock cycle: drive, clock, model, compare
  task automatic cycle();
    @(negedge clk);
    if (rst_release) begin
      rst_ni = 1'b1;
      rst_release = 1'b0;
    end
    apply();
    @(posedge clk);
    if (!rst_ni) models.reset();
    else models.step(tally, in);
    #0.1;
    tally.cycles++;
    if (!rst_ni) begin
      check_reset_values();
      prev_valid = 1'b0;
      forget_release_history();
    end else begin
      compare();
      check_bounds();
      check_release();
    end
  endtask

  task automatic block_reset(int hold_cycles);
    @(negedge clk);
    #0.3;
    rst_ni = 1'b0;
    resets++;
    #0.1;
    models.reset();
    check_reset_values();
    prev_valid = 1'b0;
    forget_release_history();
    repeat (hold_cycles) cycle();
    rst_release = 1'b1;
  endtask

  // Quiet register settings for the directed cases
  function automatic void quiet_inputs();
    in.action  = 0;
    in.stagger = 0;
    for (int l = 0; l < 4; l++) in.droop_disp[l] = 15 - 3 * l;
    for (int d = 0; d < ND; d++) begin
      in.hold_time[d] = 5;
      in.prop_ceil[d] = 0;
      for (int l = 0; l < 3; l++) in.droop_thr[d][l] = 30 - 10 * l;
      in.droop_hyst[d] = 4;
      for (int i = 0; i < 16; i++) in.baseline[d][i] = i;
      in.ratio[d] = 20;
      in.ratio_next[d] = 20;
      in.f_busy[d] = 1'b0;
    end
    for (int c = 0; c < NC; c++) in.req[c] = 0;
  endfunction

  // Release paces one level per hold time
  task automatic directed_release();
    int hold;
    hold = 5;
    $display("directed: paced release, hold time %0d", hold);
    quiet_inputs();
    repeat (3) cycle();
    in.req[0] = 3;
    cycle();
    tally.expect_value("core 0 stretch after the request", stretch[0], 3);
    tally.expect_value("core 0 droop event", droop_evt[0], 1);
    in.req[0] = 0;
    for (int lvl = 3; lvl >= 1; lvl--) begin
      for (int i = 0; i < hold; i++) begin
        tally.expect_value($sformatf("core 0 stretch during hold %0d of level %0d", i, lvl),
                           stretch[0], lvl);
        cycle();
      end
    end
    tally.expect_value("core 0 stretch after release", stretch[0], 0);
  endtask

  // Propagation is capped by the ceiling and off at 0
  task automatic directed_propagation();
    $display("directed: propagation ceiling");
    quiet_inputs();
    in.prop_ceil[1] = 2;
    in.req[5] = 3;
    cycle();
    tally.expect_value("core 5 stretch", stretch[5], 3);
    tally.expect_value("core 4 propagated stretch", stretch[4], 2);
    tally.expect_value("core 7 propagated stretch", stretch[7], 2);
    tally.expect_value("core 3 outside the domain", stretch[3], 0);
    tally.expect_value("domain 1 stretch flag", dom_stretch[1], 1);
    in.req[5] = 0;
    in.prop_ceil[1] = 0;
    repeat (40) cycle();
    in.req[5] = 3;
    cycle();
    tally.expect_value("core 4 with propagation off", stretch[4], 0);
    in.req[5] = 0;
    repeat (40) cycle();
  endtask

  // A core in a droop keeps the old action until it is back at level 0
  task automatic directed_action_change();
    $display("directed: action change during a droop");
    quiet_inputs();
    in.action = 1;
    in.req[8] = 2;
    repeat (3) cycle();
    tally.expect_value("core 8 stretch in throttle mode", stretch[8], 0);
    tally.expect_value("core 8 droop limit in throttle mode", droop_lim[8], in.droop_disp[2]);
    in.action = 0;
    cycle();
    tally.expect_value("core 8 droop limit in the change cycle", droop_lim[8], in.droop_disp[2]);
    tally.expect_value("core 8 stretch after the change", stretch[8], 2);
    cycle();
    tally.expect_value("core 8 droop limit kept by the union", droop_lim[8], in.droop_disp[2]);
    in.req[8] = 0;
    repeat (12) cycle();
    tally.expect_value("core 8 level released", stretch[8], 0);
    tally.expect_value("core 8 droop limit after release", droop_lim[8], 15);
  endtask

  // Expect the stretch of the cores of one domain, given per core
  function automatic void expect_domain(int d, int expected[CPD], string when);
    for (int k = 0; k < CPD; k++)
    tally.expect_value($sformatf("core %0d stretch %s", d * CPD + k, when), stretch[d*CPD+k],
                       expected[k]);
  endfunction

  // Four cores due together with the hold time below the stagger, pointer at 3 after reset
  task automatic directed_stagger_order();
    int hold;
    int gap;
    int expected[CPD];
    hold = 100;
    gap  = 200;
    $display("directed: four cores due together, hold time %0d, stagger %0d", hold, gap);
    block_reset(2);
    quiet_inputs();
    in.hold_time[0] = hold;
    in.stagger = gap;
    for (int k = 0; k < CPD; k++) in.req[k] = 2;
    repeat (3) cycle();
    for (int k = 0; k < CPD; k++) in.req[k] = 0;

    // First steps at hold plus 0, 1, 2 and 3 staggers, second steps 4 staggers later
    for (int n = 0; n <= hold + (2 * CPD) * gap + 2; n++) begin
      for (int k = 0; k < CPD; k++) begin
        expected[k] = 2;
        if (n >= hold + k * gap) expected[k]--;
        if (n >= hold + (CPD + k) * gap) expected[k]--;
      end
      expect_domain(0, expected, $sformatf("%0d cycles into the release", n));
      cycle();
    end
  endtask

  // With the stagger off the cores of a domain release together
  task automatic directed_stagger_off();
    int hold;
    int expected[CPD];
    hold = 5;
    $display("directed: stagger off, four cores release together, hold time %0d", hold);
    quiet_inputs();
    in.stagger = 0;
    for (int k = 0; k < CPD; k++) in.req[CPD+k] = 3;
    repeat (2) cycle();
    for (int k = 0; k < CPD; k++) in.req[CPD+k] = 0;
    for (int n = 0; n <= 3 * hold + 2; n++) begin
      for (int k = 0; k < CPD; k++) expected[k] = (n >= 3 * hold) ? 0 : 3 - n / hold;
      expect_domain(1, expected, $sformatf("%0d cycles into the release", n));
      cycle();
    end
  endtask

  // A stagger and hold time of 1 give one step per cycle in round-robin order
  task automatic directed_stagger_one();
    int expected[CPD];
    $display("directed: stagger 1 and hold time 1, one step per cycle");
    block_reset(1);
    quiet_inputs();
    in.hold_time[3] = 1;
    in.stagger = 1;
    for (int k = 0; k < CPD; k++) in.req[3*CPD+k] = 3;
    repeat (2) cycle();
    for (int k = 0; k < CPD; k++) in.req[3*CPD+k] = 0;
    for (int n = 0; n <= 3 * CPD + 2; n++) begin
      for (int k = 0; k < CPD; k++) begin
        expected[k] = 3;
        for (int j = 0; j < n && j < 3 * CPD; j++) if (j % CPD == k) expected[k]--;
      end
      expect_domain(3, expected, $sformatf("%0d cycles into the release", n));
      cycle();
    end
  endtask

  // Return a waiting core of the domain, or -1
  function automatic int waiting_core(int d);
    resp_model main_model;
    main_model = models.main();
    for (int k = 0; k < CPD; k++) if (main_model.waiting[d*CPD+k]) return d * CPD + k;
    return -1;
  endfunction

  // Raise, action change, stagger and hold writes and a reset while cores wait
  task automatic directed_waiting();
    int c;
    $display("directed: events while cores wait for the slot");
    quiet_inputs();
    in.hold_time[2] = 3;
    in.stagger = 20;
    for (int k = 0; k < CPD; k++) in.req[2*CPD+k] = 3;
    repeat (2) cycle();
    for (int k = 0; k < CPD; k++) in.req[2*CPD+k] = 0;
    repeat (6) cycle();

    // Raise a waiting core back to its level
    c = waiting_core(2);
    tally.require(c >= 0, "no core waits after the common release");
    if (c >= 0) begin
      in.req[c] = 3;
      cycle();
      tally.expect_value($sformatf("core %0d stretch after a rise while waiting", c), stretch[c],
                         3);
      in.req[c] = 0;
    end

    // Change the action, the stagger and the hold time while cores wait
    repeat (4) cycle();
    tally.require(waiting_core(2) >= 0, "no core waits before the action change");
    in.action = 2;
    repeat (3) cycle();
    in.action = 0;
    tally.require(waiting_core(2) >= 0, "no core waits before the stagger write");
    in.stagger = 7;
    repeat (2) cycle();
    tally.require(waiting_core(2) >= 0, "no core waits before the hold time write");
    in.hold_time[2] = 40;
    repeat (5) cycle();
    in.hold_time[2] = 3;
    in.stagger = 30;
    repeat (10) cycle();

    // Reset the block while cores wait
    tally.require(waiting_core(2) >= 0, "no core waits before the reset");
    block_reset(1);
    quiet_inputs();
    in.stagger = 30;
    cycle();
    tally.expect_value("core 8 stretch after the reset", stretch[8], 0);
    repeat (5) cycle();
  endtask

  // Random episodes
  function automatic bit any_waiting();
    for (int d = 0; d < ND; d++) if (models.any_waiting(d)) return 1;
    return 0;
  endfunction

  task automatic random_episode(int index);
    int reset_at;
    if (!ep.randomize()) $fatal(1, "episode randomization failed");
    if (index % 8 == 3) ep.reset_mid = 1'b1;
    for (int d = 0; d < ND; d++) begin
      if (!ds.randomize()) $fatal(1, "domain randomization failed");
      in.hold_time[d] = ds.hold_time;
      in.prop_ceil[d] = ds.prop_ceil;
      in.droop_thr[d][0] = ds.thr1;
      in.droop_thr[d][1] = ds.thr2;
      in.droop_thr[d][2] = ds.thr3;
      in.droop_hyst[d] = ds.hyst;
    end
    in.action  = ep.action;
    in.stagger = stagger_value(ep.stagger_kind, in.hold_time[$urandom_range(ND-1)]);
    reset_at   = ep.reset_mid ? $urandom_range(ep.cycles - 1) : -1;
    for (int i = 0; i < int'(ep.cycles); i++) begin
      gen.next(ep);
      for (int c = 0; c < NC; c++) in.req[c] = gen.level[c];
      if ($urandom_range(999) < ep.action_rate) in.action = $urandom_range(3);
      for (int d = 0; d < ND; d++) begin
        if ($urandom_range(999) < ep.ratio_rate) begin
          in.ratio[d] = $urandom_range(63);
          in.ratio_next[d] = $urandom_range(63);
          in.f_busy[d] = $urandom_range(1);
        end
        if ($urandom_range(999) < ep.write_rate) begin
          in.baseline[d][$urandom_range(15)] = $urandom_range(63);
          in.droop_thr[d][$urandom_range(2)] = $urandom_range(63);
          in.droop_hyst[d] = $urandom_range(63);
          in.hold_time[d] = $urandom_range(12);
          in.prop_ceil[d] = $urandom_range(3);
        end
      end
      if ($urandom_range(999) < ep.write_rate)
        in.droop_disp[$urandom_range(3)] = $urandom_range(15);
      if ($urandom_range(999) < ep.stagger_rate && (any_waiting() || $urandom_range(7) == 0))
        in.stagger = stagger_value(
            $urandom_range(StaggerKinds - 1), in.hold_time[$urandom_range(ND-1)]
        );
      if (i == reset_at) begin
        block_reset($urandom_range(4));
        gen = new();
        for (int c = 0; c < NC; c++) in.req[c] = $urandom_range(3);
      end
      cycle();
    end
    if (index % 4 == 0) tally.progress(index);
  endtask

  initial begin
    in = new();
    models = new();
    gen = new();
    ep = new();
    ds = new();
    tally = new("droop response");
    resets = 0;
    release_checks = 0;
    bound_checks = 0;
    spacing_checks = 0;
    prev_valid = 1'b0;
    forget_release_history();
    rst_release = 1'b0;
    quiet_inputs();
    for (int d = 0; d < ND; d++)
    for (int i = 0; i < 16; i++) in.baseline[d][i] = $urandom_range(63);
    for (int l = 0; l < 4; l++) in.droop_disp[l] = $urandom_range(15);

    // Start in reset
    rst_ni = 1'b0;
    apply();
    repeat (3) @(posedge clk);
    #0.1;
    check_reset_values();
    rst_release = 1'b1;

    directed_release();
    directed_propagation();
    directed_action_change();
    directed_stagger_order();
    directed_stagger_off();
    directed_stagger_one();
    directed_waiting();

    episodes = random_episodes(DefaultEpisodes);
    for (int e = 0; e < episodes; e++) random_episode(e);

    models.main().report();
    $display("pointer choices: %0d, at most %0d candidate models at once", models.n_forks,
             models.most);
    $display("%0d release steps checked at the pins", release_checks);
    $display("%0d checked against the stagger, %0d against the bound", spacing_checks,
             bound_checks);
    tally.summary();
    tally.require(models.main().holes() == 0, $sformatf(
                  "%0d rules never exercised", models.main().holes()));
    tally.require(release_checks != 0, "no release step checked at the pins");
    tally.require(spacing_checks != 0, "no release step checked against the stagger");
    tally.require(bound_checks != 0, "no release step checked against the bound");
    $display("%0d block resets under traffic", resets);
    tally.require(resets != 0, "no reset under traffic");
    tally.finish();
  end

endmodule
