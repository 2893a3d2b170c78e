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
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .glob_i       (glob),
      .dom_i        (dom),
      .baseline_i   (baseline),
      .dom_state_i  (dom_state),
      .req_level_i  (req),
      .thr_o        (thr),
      .stretch_o    (stretch),
      .droop_lim_o  (droop_lim),
      .dom_stretch_o(dom_stretch),
      .droop_evt_o  (droop_evt)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  resp_inputs in;
  resp_model  model;
  req_gen     gen;
  episode     ep;
  dom_setting ds;
  bench_tally tally;
  int         prev_stretch[NC];
  bit         prev_valid;
  bit         rst_release;
  int         episodes;
  int         resets;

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
  endfunction

  // Compare every output with the model
  function automatic void compare();
    model.compare(tally, in, thr, dom_stretch, stretch, droop_lim, droop_evt);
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
    if (!rst_ni) model.reset();
    else model.step(in);
    #0.1;
    tally.cycles++;
    if (!rst_ni) begin
      check_reset_values();
      prev_valid = 1'b0;
    end else begin
      compare();
      check_bounds();
    end
  endtask

  task automatic block_reset(int hold_cycles);
    @(negedge clk);
    #0.3;
    rst_ni = 1'b0;
    resets++;
    #0.1;
    model.reset();
    check_reset_values();
    prev_valid = 1'b0;
    repeat (hold_cycles) cycle();
    rst_release = 1'b1;
  endtask

  // Quiet register settings for the directed cases
  function automatic void quiet_inputs();
    in.action = 0;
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

  // Random episodes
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
    in.action = ep.action;
    reset_at  = ep.reset_mid ? $urandom_range(ep.cycles - 1) : -1;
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
    model = new();
    gen = new();
    ep = new();
    ds = new();
    tally = new("droop response");
    resets = 0;
    prev_valid = 1'b0;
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

    episodes = random_episodes(DefaultEpisodes);
    for (int e = 0; e < episodes; e++) random_episode(e);

    model.report();
    tally.summary();
    tally.require(model.holes() == 0, $sformatf("%0d rules never exercised", model.holes()));
    $display("%0d block resets under traffic", resets);
    tally.require(resets != 0, "no reset under traffic");
    tally.finish();
  end

endmodule
