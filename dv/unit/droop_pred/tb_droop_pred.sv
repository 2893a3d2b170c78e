// Droop prediction unit testbench

`timescale 1ns / 1ps

module tb_droop_pred;
  import kpc_pkg::*;
  import droop_pred_tb_pkg::*;
  import kpc_bench_pkg::*;

  localparam int DefaultEpisodes = 16;
  localparam int WarmCycles = 600;

  logic                clk;
  logic                rst_ni;
  glob_regs_t          glob;
  dom_regs_t  [ND-1:0] dom;
  dom_state_t [ND-1:0] dom_state;
  disp_t      [NC-1:0] slots;
  disp_t      [NC-1:0] dispatch;
  level_t     [NC-1:0] stretch;
  disp_t      [ND-1:0] pred_lim;
  level_t     [ND-1:0] pred_level;
  logic       [ND-1:0] pred_evt;

  kpc_droop_pred #(
      .Cfg(KpcDefaultCfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .glob_i      (glob),
      .dom_i       (dom),
      .dom_state_i (dom_state),
      .slots_i     (slots),
      .dispatch_i  (dispatch),
      .stretch_i   (stretch),
      .pred_lim_o  (pred_lim),
      .pred_level_o(pred_level),
      .pred_evt_o  (pred_evt)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  pred_inputs  in;
  pred_model   model;
  traffic_gen  gen;
  episode      ep;
  pred_setting ps;
  glob_regs_t  glob_noise;
  dom_regs_t   dom_noise     [ND];
  dom_state_t  state_noise   [ND];
  bench_tally  tally;
  bit          rst_release;
  int          episodes;
  int          resets;
  int          resets_held;
  int          episode_index;

  // Fill the fields the unit must not read with random bits
  function automatic void new_noise();
    logic [$bits(glob_regs_t)-1:0] glob_bits;
    logic [ $bits(dom_regs_t)-1:0] dom_bits;
    for (int i = 0; i < $bits(glob_bits); i++) glob_bits[i] = 1'($urandom_range(1));
    glob_noise = glob_regs_t'(glob_bits);
    for (int d = 0; d < ND; d++) begin
      for (int i = 0; i < $bits(dom_bits); i++) dom_bits[i] = 1'($urandom_range(1));
      dom_noise[d]   = dom_regs_t'(dom_bits);
      state_noise[d] = dom_state_t'($urandom());
    end
  endfunction

  // Drive the unit ports from the input record
  function automatic void apply();
    glob = glob_noise;
    glob.pred_en = in.en;
    glob.pred_fast_shift = pred_fast_t'(in.fast_shift);
    glob.pred_slow_shift = pred_slow_t'(in.slow_shift);
    glob.pred_mask = pred_mask_t'(in.mask_len);
    for (int l = 0; l < 3; l++) glob.pred_disp[l] = disp_t'(in.disp[l]);
    for (int d = 0; d < ND; d++) begin
      dom[d] = dom_noise[d];
      dom[d].pred_thr = pred_thr_t'(in.thr[d]);
      dom[d].pred_entry = level_t'(in.entry[d]);
      dom[d].pred_hold = time_t'(in.hold[d]);
      dom_state[d].ratio = ratio_t'(in.ratio[d]);
      dom_state[d].ratio_next = state_noise[d].ratio_next;
      dom_state[d].f_busy = state_noise[d].f_busy;
      dom_state[d].vcode = state_noise[d].vcode;
    end
    for (int c = 0; c < NC; c++) begin
      slots[c] = disp_t'(in.slots[c]);
      dispatch[c] = disp_t'(in.dispatch[c]);
      stretch[c] = level_t'(in.stretch[c]);
    end
  endfunction

  // Compare every output and the specified state with the model
  function automatic void compare();
    int rise;
    for (int d = 0; d < ND; d++) begin
      tally.checks += 4;
      if (int'(pred_level[d]) != model.level[d])
        tally.fail($sformatf("domain %0d level %0d, expected %0d", d, pred_level[d], model.level[d]
                   ));
      if (pred_evt[d] !== model.event_pulse[d])
        tally.fail($sformatf(
                   "domain %0d event %0b, expected %0b", d, pred_evt[d], model.event_pulse[d]));
      if (int'(pred_lim[d]) != model.pred_lim(d, in))
        tally.fail($sformatf(
                   "domain %0d limit %0d, expected %0d", d, pred_lim[d], model.pred_lim(d, in)));
      rise = int'($signed(dut.dom_rise_q[d]));
      if (rise != model.rise_q[d])
        tally.fail($sformatf("domain %0d rise %0d, expected %0d", d, rise, model.rise_q[d]));
    end
    for (int c = 0; c < NC; c++) begin
      tally.checks += 4;
      rise = int'($signed(dut.rise[c]));
      if (rise != model.core_rise(c, in))
        tally.fail($sformatf("core %0d rise %0d, expected %0d", c, rise, model.core_rise(c, in)));
      if (int'(dut.fast_q[c]) != model.f[c])
        tally.fail($sformatf("core %0d F %0d, expected %0d", c, dut.fast_q[c], model.f[c]));
      if (int'(dut.slow_q[c]) != model.s[c])
        tally.fail($sformatf("core %0d S %0d, expected %0d", c, dut.slow_q[c], model.s[c]));
      if (int'(dut.mask_q[c]) != model.m[c])
        tally.fail($sformatf("core %0d mask count %0d, expected %0d", c, dut.mask_q[c], model.m[c]
                   ));
    end
  endfunction

  function automatic void check_reset_values();
    tally.checks++;
    if (pred_level !== '0 || pred_evt !== '0) tally.fail("level or event not 0 during reset");
    for (int d = 0; d < ND; d++) begin
      if (pred_lim[d] !== DispFull)
        tally.fail($sformatf("domain %0d limit not 15 during reset", d));
    end
  endfunction

  // Drive the inputs at the falling edge
  always @(negedge clk) begin
    if (rst_release) begin
      rst_ni = 1'b1;
      rst_release = 1'b0;
    end
    apply();
  end

  // Step the model at the rising edge and compare once the outputs have settled
  always @(posedge clk) begin
    #0.1;
    if (!rst_ni) model.reset();
    else model.step(in);
    tally.cycles++;
    if (!rst_ni) check_reset_values();
    else compare();
  end

  // Wait for one checked clock edge, then the stimulus may change the inputs
  task automatic cycle();
    @(posedge clk);
    #0.2;
  endtask

  task automatic block_reset(int hold_cycles);
    @(negedge clk);
    #0.3;
    for (int d = 0; d < ND; d++) begin
      if (model.level[d] != 0) begin
        resets_held++;
        break;
      end
    end
    rst_ni = 1'b0;
    resets++;
    #0.1;
    model.reset();
    check_reset_values();
    repeat (hold_cycles) cycle();
    rst_release = 1'b1;
  endtask

  // Restart from reset and hold every core of a domain at one slot count and limit, disabled,
  // until the averages of the reset shifts settle. From reset they settle exactly on the count.
  task automatic settle(int d, int count, int limit);
    bit en;
    en = in.en;
    in.en = 1'b0;
    block_reset(1);
    for (int k = 0; k < CPD; k++) begin
      in.slots[d*CPD+k] = count;
      in.dispatch[d*CPD+k] = limit;
    end
    repeat (WarmCycles) cycle();
    in.en = en;
  endtask

  // A load step reaches the level register 4 edges after its slot count is sampled
  task automatic directed_step();
    int d;
    d = 0;
    $display("directed: load step latency and paced release");
    in.defaults();
    settle(d, 4, 15);
    in.en = 1'b1;
    repeat (4) cycle();
    tally.expect_value("level before the step", pred_level[d], 0);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    for (int edge_index = 0; edge_index < 3; edge_index++) begin
      cycle();
      tally.expect_value($sformatf("level after edge %0d of the step", edge_index), pred_level[d],
                         0);
    end
    cycle();
    tally.expect_value("level after edge 3 of the step", pred_level[d], 2);
    tally.expect_value("event after edge 3 of the step", pred_evt[d], 1);
    tally.expect_value("limit at level 2", pred_lim[d], 10);
    tally.expect_value("other domain", pred_level[1], 0);
    cycle();
    tally.expect_value("event one cycle later", pred_evt[d], 0);

    // Release one level per hold time after the last cycle over the threshold
    in.hold[d] = 5;
    while (16 * model.rise_q[d] > in.thr[d]) cycle();
    for (int i = 0; i < 5; i++) begin
      tally.expect_value($sformatf("level %0d cycles after the last over", i), pred_level[d], 2);
      cycle();
    end
    for (int i = 0; i < 5; i++) begin
      tally.expect_value($sformatf("level %0d cycles after the first step", i), pred_level[d], 1);
      cycle();
    end
    tally.expect_value("level after two hold times", pred_level[d], 0);
    tally.expect_value("limit at level 0", pred_lim[d], 15);
  endtask

  // A release at the old limit is masked, one below it is not
  task automatic directed_mask();
    int d;
    d = 1;
    $display("directed: release mask");
    in.defaults();
    in.en = 1'b1;
    in.thr[d] = 20;
    in.mask_len = 40;
    settle(d, 8, 8);
    tally.expect_value("level at a steady limit", pred_level[d], 0);

    // Limit rise with every core at its old limit
    for (int k = 0; k < CPD; k++) in.dispatch[d*CPD+k] = 15;
    cycle();
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (60) begin
      cycle();
      tally.expect_value("level after a masked release", pred_level[d], 0);
    end

    // Limit rise with the cores one slot below their old limit
    settle(d, 7, 8);
    for (int k = 0; k < CPD; k++) in.dispatch[d*CPD+k] = 15;
    cycle();
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (4) cycle();
    tally.expect_value("level after a release below the old limit", pred_level[d], 2);

    // Masking off
    in.hold[d] = 1;
    settle(d, 8, 8);
    in.mask_len = 0;
    for (int k = 0; k < CPD; k++) in.dispatch[d*CPD+k] = 15;
    cycle();
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (4) cycle();
    tally.expect_value("level after a release with M 0", pred_level[d], 2);

    // Stretch fall and ratio lock mask a step of the same cycle
    in.mask_len = 40;
    for (int k = 0; k < CPD; k++) in.stretch[d*CPD+k] = 2;
    settle(d, 6, 15);
    for (int k = 0; k < CPD; k++) in.stretch[d*CPD+k] = 1;
    cycle();
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (60) begin
      cycle();
      tally.expect_value("level after a stretch fall", pred_level[d], 0);
    end
    settle(d, 6, 15);
    in.ratio[d] = 24;
    cycle();
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (60) begin
      cycle();
      tally.expect_value("level after a ratio lock", pred_level[d], 0);
    end
  endtask

  // Entry and enable changes while a level is held
  task automatic directed_entry();
    int d;
    d = 2;
    $display("directed: entry and enable changes while held");
    in.defaults();
    in.en = 1'b1;
    in.thr[d] = 0;
    in.entry[d] = 1;
    in.hold[d] = 3;
    settle(d, 3, 15);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (4) cycle();
    tally.expect_value("level at entry 1", pred_level[d], 1);
    in.entry[d] = 3;
    cycle();
    tally.expect_value("level after entry 3 while over", pred_level[d], 3);
    in.entry[d] = 1;
    cycle();
    tally.expect_value("level with entry below it", pred_level[d], 3);
    in.entry[d] = 0;
    for (int lvl = 3; lvl >= 1; lvl--) begin
      repeat (3) begin
        tally.expect_value("level releasing after entry 0", pred_level[d], lvl);
        cycle();
      end
    end
    tally.expect_value("level released after entry 0", pred_level[d], 0);
    in.entry[d] = 2;
    in.hold[d]  = 0;
    settle(d, 3, 15);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (4) cycle();
    tally.expect_value("level at entry 2", pred_level[d], 2);
    in.en = 1'b0;
    cycle();
    tally.expect_value("level one cycle after disable, hold 0", pred_level[d], 1);
    cycle();
    tally.expect_value("level two cycles after disable, hold 0", pred_level[d], 0);
  endtask

  // Check that every core of a domain rests with the given accumulators and a rise of 0, and that
  // the domain stays at level 0 with a domain rise of 0
  task automatic expect_rest(int d, int fast_acc, int slow_acc, string what);
    for (int k = 0; k < CPD; k++) begin
      tally.expect_value($sformatf("%s, core %0d F", what, k), dut.fast_q[d*CPD+k], fast_acc);
      tally.expect_value($sformatf("%s, core %0d S", what, k), dut.slow_q[d*CPD+k], slow_acc);
      tally.expect_value($sformatf("%s, core %0d rise", what, k), $signed(dut.rise[d*CPD+k]), 0);
    end
    repeat (200) begin
      tally.expect_value($sformatf("%s, domain rise", what), $signed(dut.dom_rise_q[d]), 0);
      tally.expect_value($sformatf("%s, level", what), pred_level[d], 0);
      cycle();
    end
  endtask

  // Both accumulators fall to a steady count, after a step that raises the level at threshold 0
  task automatic rest_from_above(int d, int fast_shift, int slow_shift);
    in.fast_shift = fast_shift;
    in.slow_shift = slow_shift;
    settle(d, 12, 15);
    tally.expect_value("level at rest from below, threshold 0", pred_level[d], 0);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (8) cycle();
    tally.expect_value("level after a step from 12 slots", pred_level[d], 2);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 5;
    repeat (WarmCycles) cycle();

    // Each stops one below the next whole slot, the top of its rest band
    expect_rest(d, (6 << fast_shift) - 1, (6 << slow_shift) - 1, $sformatf(
                "fall from above, shifts %0d and %0d", fast_shift, slow_shift));
  endtask

  // Averages that come to rest on a slot count from either side give a rise of exactly 0, so a
  // domain at threshold 0 releases to level 0 under a steady load
  task automatic directed_rest();
    int d;
    d = 3;
    $display("directed: rise of 0 at rest on a steady slot count");
    in.defaults();
    in.en = 1'b1;
    in.thr[d] = 0;
    in.hold[d] = 8;
    rest_from_above(d, 2, 5);
    rest_from_above(d, 1, 4);

    // A short burst from 3 slots takes F above 5 slots and leaves S below it. F falls back
    // and S rises to exactly 5 slots, and the domain is over until S gets there.
    in.fast_shift = 2;
    in.slow_shift = 5;
    settle(d, 3, 15);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 15;
    repeat (4) cycle();
    tally.expect_value("level after a burst from 3 slots", pred_level[d], 2);
    for (int k = 0; k < CPD; k++) in.slots[d*CPD+k] = 5;
    repeat (12) cycle();
    tally.expect_value("level while S is below 5 slots", pred_level[d], 2);
    repeat (WarmCycles) cycle();
    expect_rest(d, (6 << 2) - 1, 5 << 5, "F from above and S from below");
  endtask

  // Random episodes
  task automatic random_episode(int index);
    int reset_at;
    if (!ep.randomize()) $fatal(1, "episode randomization failed");
    if (index % 6 == 2) ep.reset_mid = 1'b1;
    if (!ps.randomize()) $fatal(1, "setting randomization failed");
    new_noise();
    in.en = ps.en;
    in.fast_shift = ps.fast_shift;
    in.slow_shift = ps.slow_shift;
    in.mask_len = ps.mask_len;
    for (int l = 0; l < 3; l++) in.disp[l] = $urandom_range(15);
    for (int d = 0; d < ND; d++) begin
      if (!ps.randomize()) $fatal(1, "domain randomization failed");
      in.thr[d]   = ps.thr;
      in.entry[d] = ps.entry;
      in.hold[d]  = ps.hold;
    end
    reset_at = ep.reset_mid ? $urandom_range(ep.cycles - 1, 100) : -1;
    for (int i = 0; i < int'(ep.cycles); i++) begin
      gen.next(ep);
      for (int c = 0; c < NC; c++) begin
        int lim;
        lim = gen.base_lim[c];
        if (ep.closed_loop && model.pred_lim(c / CPD, in) < lim) lim = model.pred_lim(c / CPD, in);
        in.dispatch[c] = lim;
        in.slots[c] = (gen.demand[c] < in.dispatch[c]) ? gen.demand[c] : in.dispatch[c];
        if ($urandom_range(199) == 0) in.slots[c] = $urandom_range(15);
        in.stretch[c] = gen.droop_level[c];
      end
      for (int d = 0; d < ND; d++) in.ratio[d] = gen.ratio[d];
      if ($urandom_range(99) == 0) state_noise[$urandom_range(ND-1)] = dom_state_t'($urandom());

      // Register writes in mid-episode
      if ($urandom_range(999) < ep.write_rate) begin
        int unsigned pick;
        if (!ps.randomize()) $fatal(1, "setting randomization failed");
        pick = $urandom_range(6);
        case (pick)
          0: in.thr[$urandom_range(ND-1)] = ps.thr;
          1: in.entry[$urandom_range(ND-1)] = ps.entry;
          2: in.hold[$urandom_range(ND-1)] = ps.hold;
          3: in.mask_len = ps.mask_len;
          4: in.disp[$urandom_range(2)] = $urandom_range(15);
          5: in.en = ps.en;
          default: in.thr[$urandom_range(ND-1)] = $urandom_range(120);
        endcase
      end
      if ($urandom_range(999) < ep.shift_rate) begin
        if (!ps.randomize()) $fatal(1, "setting randomization failed");
        in.fast_shift = ps.fast_shift;
        in.slow_shift = ps.slow_shift;
      end
      if (i == reset_at) begin
        block_reset($urandom_range(4));
        gen = new();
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
    ps = new();
    tally = new("droop prediction");
    resets = 0;
    resets_held = 0;
    rst_release = 1'b0;
    in.defaults();
    new_noise();

    // Start in reset
    rst_ni = 1'b0;
    repeat (3) cycle();
    rst_release = 1'b1;

    directed_step();
    directed_mask();
    directed_entry();
    directed_rest();
    block_reset(2);

    episodes = random_episodes(DefaultEpisodes);
    for (episode_index = 0; episode_index < episodes; episode_index++) begin
      random_episode(episode_index);
    end

    model.report();
    tally.summary();
    tally.require(model.holes() == 0, $sformatf("%0d rules never exercised", model.holes()));
    $display("%0d block resets under traffic, %0d with a level held", resets, resets_held);
    tally.require(resets_held != 0, "no reset with a level held");
    tally.finish();
  end

endmodule
