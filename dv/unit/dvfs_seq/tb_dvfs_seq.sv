// DVFS sequencer unit testbench

module tb_dvfs_seq;
  import kpc_pkg::*;
  import dvfs_seq_tb_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;
  localparam int ND = Cfg.NumDomains;
  localparam int Boot = Cfg.BootRatio;
  localparam int PeriodCycles = 100;
  localparam int MaxRise = 12;
  localparam int MaxFall = 6;

  // DUT connections
  logic clk;
  logic rst_n;
  tick_t tick;
  glob_regs_t glob;
  dom_regs_t [ND-1:0] dom_regs;
  vf_table_t vf_table;
  logic ratio_valid;
  ratio_t [ND-1:0] dom_ratio;
  logic [ND-1:0] dom_warn;
  logic [ND-1:0] dom_floor;
  logic [ND-1:0] dom_stretch;
  logic [ND-1:0] peak_thr;
  vr_rsp_t [ND-1:0] vr_rsp;
  cg_rsp_t [ND-1:0] cg_rsp;
  vr_req_t [ND-1:0] vr_req;
  cg_req_t [ND-1:0] cg_req;
  dom_state_t [ND-1:0] dom_state;
  logic [ND-1:0] dom_held;
  logic [ND-1:0] timeout;
  logic active;

  kpc_dvfs_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .dom_i        (dom_regs),
      .vf_min_i     (vf_table),
      .ratio_valid_i(ratio_valid),
      .dom_ratio_i  (dom_ratio),
      .dom_warn_i   (dom_warn),
      .dom_floor_i  (dom_floor),
      .dom_stretch_i(dom_stretch),
      .peak_thr_i   (peak_thr),
      .vr_rsp_i     (vr_rsp),
      .cg_rsp_i     (cg_rsp),
      .vr_req_o     (vr_req),
      .cg_req_o     (cg_req),
      .dom_state_o  (dom_state),
      .dom_held_o   (dom_held),
      .timeout_o    (timeout),
      .active_o     (active)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Testbench state
  hs_device vr[ND];
  hs_device cg[ND];
  seq_ref ref_m[ND];
  dom_in_t din[ND];
  dom_in_t prev_din[ND];
  int vf_min[NumRatios];
  int vf_act[NumRatios];
  int prev_vf_min[NumRatios];
  int guard;
  int hs_timeout;
  bit dvfs_en;
  bit rst_drive;
  bit pi_valid;
  int pi_ratio[ND];
  int cycle_count;
  int errors;
  int checks;
  bit active_exp;
  bit raise_exp;
  bit prev_start;
  bit prev_switch;
  bit prev_active;
  int switches;
  bit prev_rst_low;
  bit prev_en;
  bit prev_any_open;
  bit prev_period;
  bit prev_pi_valid;
  int prev_pi_ratio[ND];
  bit prev_req_v[ND];
  bit prev_req_f[ND];
  int prev_code_v[ND];
  int prev_ratio_f[ND];
  bit prev_ack[ND];
  bit prev_lock[ND];
  int floor_age[ND];
  int late_fall_v[ND];
  int late_fall_f[ND];
  int late_gaps;
  int prev_hs_timeout;
  int launches_v;
  int launches_f;
  int floor_hits;
  int timeouts_seen;
  string test_name;
  string peer_mode;
  bit peers_mixed;
  int trace_dom = -1;
  int trace_from;

  // Storm switches
  bit storm_pi;
  bit storm_therm;
  bit storm_stretch;
  bit storm_peak;
  bit storm_en;
  bit storm_table;
  bit storm_silent;
  bit en_pulse;
  bit storm_on;
  bit running;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle_count, msg);
  endfunction

  function automatic void expect_eq(int seen, int exp, string what);
    checks++;
    if (seen != exp) fail($sformatf("%s: seen %0d, expected %0d", what, seen, exp));
  endfunction

  // Fill the V/F table with a random non-decreasing curve
  function automatic void random_table();
    int v = $urandom_range(90, 30);
    for (int r = 0; r < NumRatios; r++) begin
      vf_min[r] = v;
      v = v + $urandom_range(4, 0);
      if (v > 255) v = 255;
    end
  endfunction

  function automatic int need(int r);
    return seq_ref::need(vf_min[r], guard);
  endfunction

  // Lowest rail and highest demand of the active table seen by the devices of a domain
  function automatic bit rail_safe(int d);
    int rail_low = vr[d].value;
    int demand = vf_act[cg[d].value];
    if (vr[d].pending && vr[d].pend_value < rail_low) rail_low = vr[d].pend_value;
    if (cg[d].pending && vf_act[cg[d].pend_value] > demand) demand = vf_act[cg[d].pend_value];
    return rail_low >= demand;
  endfunction

  // Drive the DUT inputs from the testbench state
  function automatic void drive();
    rst_n = rst_drive;
    glob = '0;
    glob.dvfs_en = dvfs_en;
    glob.vf_guard = vcode_t'(guard);
    glob.hs_timeout = 16'(hs_timeout);
    tick = '0;
    tick.period = (cycle_count % PeriodCycles) == PeriodCycles - 1;
    ratio_valid = pi_valid;
    for (int r = 0; r < NumRatios; r++) vf_table[r] = vcode_t'(vf_min[r]);
    for (int d = 0; d < ND; d++) begin
      dom_regs[d] = '0;
      dom_regs[d].therm_ceil = ratio_t'(din[d].therm_ceil);
      dom_regs[d].therm_floor = ratio_t'(din[d].therm_floor);
      dom_ratio[d] = ratio_t'(pi_ratio[d]);
      dom_warn[d] = din[d].warn;
      dom_floor[d] = din[d].floor_req;
      dom_stretch[d] = din[d].stretch;
      peak_thr[d] = din[d].peak;
      vr_rsp[d].ack = vr[d].ack;
      cg_rsp[d].lock = cg[d].ack;
    end
  endfunction

  // Randomize the request storm of one cycle
  function automatic void storm();
    pi_valid = 0;
    if (storm_pi && $urandom_range(59, 0) == 0) begin
      pi_valid = 1;
      for (int d = 0; d < ND; d++) pi_ratio[d] = $urandom_range(63, 2);
    end
    if (en_pulse) begin
      dvfs_en  = 0;
      en_pulse = 0;
    end
    if (storm_en) begin
      if (dvfs_en && $urandom_range(2999, 0) == 0) begin
        dvfs_en = 0;
      end else if (!dvfs_en && $urandom_range(199, 0) == 0) begin
        dvfs_en  = 1;
        en_pulse = $urandom_range(3, 0) == 0;
      end
    end
    // Write the table only as the register file allows it
    if (storm_table && !dvfs_en && !prev_en && !active && !prev_active &&
        $urandom_range(49, 0) == 0) begin
      random_table();
    end
    for (int d = 0; d < ND; d++) begin
      if (storm_therm) begin
        if (din[d].floor_req ? $urandom_range(149, 0) == 0 : $urandom_range(799, 0) == 0)
          din[d].floor_req = !din[d].floor_req;
        if ($urandom_range(399, 0) == 0) din[d].warn = !din[d].warn;
      end
      if (storm_stretch && $urandom_range(39, 0) == 0) din[d].stretch = !din[d].stretch;
      if (storm_silent) begin
        if (vr[d].silent ? $urandom_range(149, 0) == 0 : $urandom_range(2999, 0) == 0)
          vr[d].silent = !vr[d].silent;
        if (cg[d].silent ? $urandom_range(149, 0) == 0 : $urandom_range(2999, 0) == 0)
          cg[d].silent = !cg[d].silent;
      end
      if (storm_peak && (din[d].peak ? $urandom_range(19, 0) == 0 : $urandom_range(599, 0) == 0))
        din[d].peak = !din[d].peak;
    end
  endfunction

  // Check a launch against a peer that finished a request dropped by reset
  function automatic void check_after_late_ack(int d, bit rose_v, bit rose_f);
    int settle = seq_ref::settle_len(hs_timeout);
    if (rose_v && vr[d].dropped)
      fail($sformatf("dom %0d voltage launch while the regulator finishes a dropped request", d));
    if (rose_f && cg[d].dropped)
      fail($sformatf("dom %0d clock launch while the clock generator finishes a dropped request", d
           ));
    if (rose_v && late_fall_v[d] >= 0) begin
      late_gaps++;
      if (cycle_count < late_fall_v[d] + settle + 1)
        fail($sformatf(
             "dom %0d voltage launch %0d cycles after the late ack fell, settle %0d",
             d,
             cycle_count - late_fall_v[d],
             settle
             ));
      late_fall_v[d] = -1;
    end
    if (rose_f && late_fall_f[d] >= 0) begin
      late_gaps++;
      if (cycle_count < late_fall_f[d] + settle + 1)
        fail($sformatf(
             "dom %0d clock launch %0d cycles after the late lock fell, settle %0d",
             d,
             cycle_count - late_fall_f[d],
             settle
             ));
      late_fall_f[d] = -1;
    end
  endfunction

  // Check cycle t, step the devices, drive cycle t
  function automatic void cycle_body();
    bit req_v[ND];
    bit req_f[ND];
    int code_v[ND];
    int ratio_f[ND];
    bit any_open;
    bit launch_en;
    bit ready_all;
    bit start;
    bit random_storm = storm_on;

    cycle_count++;
    for (int d = 0; d < ND; d++) begin
      req_v[d]   = vr_req[d].req;
      req_f[d]   = cg_req[d].req;
      code_v[d]  = int'(vr_req[d].code);
      ratio_f[d] = int'(cg_req[d].ratio);
    end

    if (prev_rst_low) begin
      // Reset: no request, reference back to its reset state
      for (int d = 0; d < ND; d++) begin
        if (req_v[d] || req_f[d]) fail($sformatf("dom %0d request raised during reset", d));
        ref_m[d].reset();
      end
      active_exp = 0;
      raise_exp = 0;
      foreach (vf_act[r]) vf_act[r] = 0;
      if (active) fail("active_o high during reset");
    end else begin
      // Check the launches decided in the last cycle and advance the reference
      for (int d = 0; d < ND; d++) begin
        bit rose_v = req_v[d] && !prev_req_v[d];
        bit rose_f = req_f[d] && !prev_req_f[d];
        expect_eq(int'(rose_v), int'(ref_m[d].exp_launch_v), $sformatf("dom %0d voltage launch", d
                  ));
        expect_eq(int'(rose_f), int'(ref_m[d].exp_launch_f), $sformatf("dom %0d clock launch", d));
        if (rose_v && ref_m[d].exp_launch_v)
          expect_eq(code_v[d], ref_m[d].exp_code, $sformatf("dom %0d launched code", d));
        if (rose_f && ref_m[d].exp_launch_f)
          expect_eq(ratio_f[d], ref_m[d].exp_ratio, $sformatf("dom %0d launched ratio", d));
        if (rose_v) launches_v++;
        if (rose_f) launches_f++;
        if (rose_v && prev_ack[d])
          fail($sformatf("dom %0d voltage launch decided with ack high", d));
        if (rose_f && prev_lock[d])
          fail($sformatf("dom %0d clock launch decided with lock high", d));
        check_after_late_ack(d, rose_v, rose_f);
        if (prev_req_v[d] && !prev_ack[d] && (!req_v[d] || code_v[d] != prev_code_v[d]))
          fail($sformatf("dom %0d voltage request not held until ack", d));
        if (prev_req_f[d] && !prev_lock[d] && (!req_f[d] || ratio_f[d] != prev_ratio_f[d]))
          fail($sformatf("dom %0d clock request not held until lock", d));
        expect_eq(int'(dom_held[d]), int'(ref_m[d].exp_held), $sformatf("dom %0d held", d));
        ref_m[d].advance(prev_req_v[d], prev_code_v[d], prev_ack[d], prev_req_f[d], prev_ratio_f[d],
                         prev_lock[d], prev_pi_valid, prev_pi_ratio[d], prev_period, prev_din[d],
                         prev_hs_timeout);
      end
      // Switch the active table, or start or drop the raise before it
      if (prev_switch) begin
        vf_act = prev_vf_min;
        raise_exp = 0;
        switches++;
      end else if (prev_start) begin
        raise_exp = 1;
      end else if (!(prev_en || (active_exp && prev_any_open))) begin
        raise_exp = 0;
      end
      active_exp = prev_en || (active_exp && prev_any_open);
      expect_eq(active, active_exp && !raise_exp, "active_o");
    end

    // Channel phases, operating point and timeout of cycle t
    any_open = 0;
    for (int d = 0; d < ND; d++) begin
      ref_m[d].channels(req_v[d], req_f[d], prev_req_v[d], prev_req_f[d], prev_ack[d],
                        prev_lock[d]);
      any_open |= ref_m[d].open_v || ref_m[d].open_f;
      if (!prev_rst_low) begin
        expect_eq(dom_state[d].ratio, ref_m[d].ratio, $sformatf("dom %0d state ratio", d));
        expect_eq(dom_state[d].vcode, ref_m[d].vcode, $sformatf("dom %0d state vcode", d));
        expect_eq(dom_state[d].f_busy, req_f[d], $sformatf("dom %0d f_busy", d));
        expect_eq(dom_state[d].ratio_next, req_f[d] ? ratio_f[d] : ref_m[d].ratio, $sformatf(
                  "dom %0d ratio_next", d));
        expect_eq(timeout[d], ref_m[d].timeout(hs_timeout), $sformatf("dom %0d timeout", d));
        if (timeout[d]) timeouts_seen++;
      end
    end

    // Step the regulator and clock generator models, check the rail
    for (int d = 0; d < ND; d++) begin
      if (peers_mixed) begin
        vr[d].at_once = $urandom_range(1, 0) == 1;
        cg[d].at_once = $urandom_range(1, 0) == 1;
      end
      vr[d].step(req_v[d], code_v[d]);
      cg[d].step(req_f[d], ratio_f[d]);
      if (vr[d].late_fell) late_fall_v[d] = cycle_count;
      if (cg[d].late_fell) late_fall_f[d] = cycle_count;
      checks++;
      if (!rail_safe(d))
        fail($sformatf(
             "dom %0d rail %0d (pending %0d) below minimum of ratio %0d (pending %0d)",
             d,
             vr[d].value,
             vr[d].pending ? vr[d].pend_value : -1,
             cg[d].value,
             cg[d].pending ? cg[d].pend_value : -1
             ));
    end

    // Trace one domain on request
    if (trace_dom >= 0 && cycle_count >= trace_from && cycle_count < trace_from + 200) begin
      $display(
          "[%0d] trace dom %0d: en %0d act %0d sync %0d R %0d Vc %0d T %0d | v req %0d code %0d ack %0d | f req %0d ratio %0d lock %0d | flr %0d/%0d st %0d pk %0d | cg %0d vr %0d",
          cycle_count, trace_dom, dvfs_en, active, ref_m[trace_dom].sync, ref_m[trace_dom].ratio,
          ref_m[trace_dom].vcode, ref_m[trace_dom].target(din[trace_dom]), req_v[trace_dom],
          code_v[trace_dom], vr[trace_dom].ack, req_f[trace_dom], ratio_f[trace_dom],
          cg[trace_dom].ack, din[trace_dom].floor_req, din[trace_dom].therm_floor,
          din[trace_dom].stretch, din[trace_dom].peak, cg[trace_dom].value, vr[trace_dom].value);
    end

    // Time to the floor ratio
    for (int d = 0; d < ND; d++) begin
      if (din[d].floor_req && dvfs_en && active && !cg[d].silent &&
          (ref_m[d].sync == SyncRun || ref_m[d].sync == SyncSettle) &&
          (floor_age[d] > 0 || cg[d].value > din[d].therm_floor)) begin
        floor_age[d]++;
        if (cg[d].value <= din[d].therm_floor && !cg[d].pending) begin
          floor_hits++;
          floor_age[d] = 0;
        end else if (floor_age[d] > 2 * (MaxRise + MaxFall + 4) + 4) begin
          fail($sformatf("dom %0d floor ratio not reached in time", d));
          floor_age[d] = 0;
        end
      end else begin
        floor_age[d] = 0;
      end
    end

    // Drive cycle t and decide the expected launches
    if (random_storm) storm();
    drive();
    launch_en = active_exp && dvfs_en && rst_drive;
    ready_all = 1;
    for (int d = 0; d < ND; d++) begin
      if (ref_m[d].raise_low(vf_min, guard) || req_v[d]) ready_all = 0;
      if (rst_drive)
        ref_m[d].decide(launch_en, vr[d].ack, cg[d].ack, din[d], vf_act, vf_min, raise_exp, guard);
      else ref_m[d].reset();
    end
    start = dvfs_en && rst_drive && !active_exp;
    prev_switch = dvfs_en && rst_drive && (start || raise_exp) && ready_all;
    prev_start = start;
    prev_vf_min = vf_min;
    prev_active = active;

    // Keep cycle t for the next check
    prev_rst_low = !rst_drive;
    prev_en = dvfs_en && rst_drive;
    prev_any_open = any_open;
    prev_period = tick.period;
    prev_hs_timeout = hs_timeout;
    prev_pi_valid = pi_valid;
    for (int d = 0; d < ND; d++) begin
      prev_req_v[d] = prev_rst_low ? 1'b0 : req_v[d];
      prev_req_f[d] = prev_rst_low ? 1'b0 : req_f[d];
      prev_code_v[d] = code_v[d];
      prev_ratio_f[d] = ratio_f[d];
      prev_ack[d] = vr[d].ack;
      prev_lock[d] = cg[d].ack;
      prev_pi_ratio[d] = pi_ratio[d];
      prev_din[d] = din[d];
    end
    if (!random_storm) pi_valid = 0;

    if (cycle_count % 20000 == 0)
      $display(
          "[%0d] progress: %0d checks, %0d voltage and %0d clock handshakes, %0d errors",
          cycle_count,
          checks,
          launches_v,
          launches_f,
          errors
      );
  endfunction

  always @(negedge clk) begin
    if (running) cycle_body();
  end

  // Let cycles pass, the checks run on every falling edge
  task automatic run(int cycles, bit random_storm = 0);
    storm_on = random_storm;
    repeat (cycles) @(posedge clk);
    storm_on = 0;
  endtask

  // Quiet the inputs and check that every domain settles on its target
  task automatic settle_and_check(string where);
    storm_pi = 0;
    storm_therm = 0;
    storm_stretch = 0;
    storm_peak = 0;
    storm_en = 0;
    storm_table = 0;
    storm_silent = 0;
    en_pulse = 0;
    pi_valid = 0;
    dvfs_en = 1;
    for (int d = 0; d < ND; d++) begin
      din[d].floor_req = 0;
      din[d].warn = 0;
      din[d].stretch = 0;
      din[d].peak = 0;
      vr[d].silent = 0;
      cg[d].silent = 0;
    end
    run(3 * PeriodCycles + 400);
    for (int d = 0; d < ND; d++) begin
      int t = ref_m[d].target(din[d]);
      expect_eq(ref_m[d].sync, SyncRun, $sformatf("%s: dom %0d sync phase", where, d));
      expect_eq(cg[d].value, t, $sformatf("%s: dom %0d clock ratio", where, d));
      expect_eq(vr[d].value, need(t), $sformatf("%s: dom %0d rail code", where, d));
      expect_eq(dom_state[d].ratio, t, $sformatf("%s: dom %0d state ratio", where, d));
      expect_eq(dom_state[d].vcode, need(t), $sformatf("%s: dom %0d state vcode", where, d));
      expect_eq(vr_req[d].req || cg_req[d].req, 0, $sformatf("%s: dom %0d idle", where, d));
    end
    $display("[%0d] settled (%s): %0d errors", cycle_count, where, errors);
  endtask

  task automatic publish(int ratio);
    pi_valid = 1;
    for (int d = 0; d < ND; d++) pi_ratio[d] = ratio;
    run(1);
  endtask

  task automatic block_reset(int cycles);
    rst_drive = 0;
    dvfs_en   = 0;
    en_pulse  = 0;
    run(cycles);
    rst_drive = 1;
  endtask

  // Tests

  task automatic test_storm(int rounds);
    for (int i = 0; i < rounds; i++) begin
      storm_pi = 1;
      storm_therm = 1;
      storm_stretch = 1;
      storm_peak = 1;
      storm_en = 1;
      storm_table = 1;
      storm_silent = 1;
      run(6000, 1);
      settle_and_check($sformatf("storm round %0d", i));
    end
  endtask

  // A same-cycle peer finishes a raise within its first cycle, so take the
  // raise that the reference expects at this edge. The reset then comes in the
  // first request cycle, with the acknowledge already high.
  function automatic bit raise_starts(int d);
    if (peer_mode != "same_cycle") return 0;
    return (ref_m[d].exp_launch_v && ref_m[d].exp_code > vr[d].value) ||
        (ref_m[d].exp_launch_f && ref_m[d].exp_ratio > cg[d].value);
  endfunction

  task automatic test_reset_mid_raise(int rounds);
    for (int i = 0; i < rounds; i++) begin
      int victim = -1;
      storm_pi = 1;
      storm_therm = 1;
      storm_stretch = 1;
      storm_peak = 0;
      storm_en = 0;
      storm_table = 0;
      dvfs_en = 1;
      run($urandom_range(3000, 500), 1);
      // Wait for a raise in flight, then reset the block
      for (int n = 0; n < 5000 && victim < 0; n++) begin
        run(1, 1);
        for (int d = 0; d < ND; d++)
        if (victim < 0 && ((vr_req[d].req && int'(vr_req[d].code) > vr[d].value) ||
              (cg_req[d].req && int'(cg_req[d].ratio) > cg[d].value) ||
              raise_starts(d)))
          victim = d;
      end
      if (victim < 0) fail("no raise found to reset");
      $display("[%0d] reset during a raise of domain %0d", cycle_count, victim);
      block_reset($urandom_range(4, 1));
      storm_pi = 0;
      storm_therm = 0;
      storm_stretch = 0;
      // Enable in the first cycle after reset every other round
      if (i % 2 == 1) run($urandom_range(60, 1));
      dvfs_en = 1;
      settle_and_check($sformatf("re-enable after reset %0d", i));
    end
  endtask

  // Peers finish the requests that a block reset drops and acknowledge them
  // late, within the handshake timeout. DVFS is enabled again at once.
  task automatic test_late_ack(int rounds);
    int late_before = 0;
    int late_after = 0;
    for (int d = 0; d < ND; d++) late_before += vr[d].late_acks + cg[d].late_acks;
    for (int i = 0; i < rounds; i++) begin
      int victim = -1;
      hs_timeout = $urandom_range(80, 30);
      for (int d = 0; d < ND; d++) begin
        vr[d].finish_dropped = 1;
        cg[d].finish_dropped = 1;
        vr[d].min_rise = hs_timeout / 2;
        vr[d].max_rise = hs_timeout - 4;
        cg[d].min_rise = hs_timeout / 2;
        cg[d].max_rise = hs_timeout - 4;
      end
      // Lower or raise every domain, reset with a long remainder in flight
      publish((i % 2 == 0) ? $urandom_range(12, 4) : $urandom_range(63, 40));
      for (int n = 0; n < 5000 && victim < 0; n++) begin
        run(1);
        for (int d = 0; d < ND; d++)
        if (victim < 0 && ((vr_req[d].req && vr[d].phase == 1 && vr[d].count >= 8) ||
                           (cg_req[d].req && cg[d].phase == 1 && cg[d].count >= 8)))
          victim = d;
      end
      if (victim < 0) fail("no open request found to drop");
      $display("[%0d] reset with domain %0d voltage %0s, clock %0s, %0d and %0d cycles to the ack",
               cycle_count, victim, vr_req[victim].req ? "open" : "idle",
               cg_req[victim].req ? "open" : "idle", vr[victim].count, cg[victim].count);
      block_reset($urandom_range(4, 1));
      dvfs_en = 1;
      settle_and_check($sformatf("late ack round %0d", i));
    end
    for (int d = 0; d < ND; d++) begin
      late_after += vr[d].late_acks + cg[d].late_acks;
      vr[d].finish_dropped = 0;
      cg[d].finish_dropped = 0;
      vr[d].min_rise = 0;
      vr[d].max_rise = MaxRise;
      cg[d].min_rise = 0;
      cg[d].max_rise = MaxRise;
    end
    $display("[%0d] %0d late acknowledges, %0d first launches timed after one", cycle_count,
             late_after - late_before, late_gaps);
    if (late_after - late_before < rounds) fail("too few late acknowledges exercised");
    if (late_gaps == 0) fail("no launch timed after a late acknowledge");
  endtask

  task automatic test_silent_floor();
    din[0].therm_floor = 4;
    din[3].therm_floor = 4;
    publish(10);
    settle_and_check("start at 10");
    vr[0].silent = 1;
    vr[3].silent = 1;
    publish(40);
    run(30);
    if (!(vr_req[0].req && cg[0].value == 10))
      fail("dom 0 voltage raise not waiting on the regulator");
    din[0].floor_req = 1;
    din[3].floor_req = 1;
    run(2 * (MaxRise + MaxFall + 4) + 4);
    expect_eq(cg[0].value, din[0].therm_floor, "dom 0 floor ratio with a silent regulator");
    expect_eq(cg[3].value, din[3].therm_floor, "dom 3 floor ratio with a silent regulator");
    run(hs_timeout + 10);
    expect_eq(timeout[0], 1, "dom 0 timeout level");
    expect_eq(vr_req[0].req, 1, "dom 0 voltage request still waiting");
    vr[0].silent = 0;
    vr[3].silent = 0;
    run(3 * (MaxRise + MaxFall + 4));
    expect_eq(timeout[0], 0, "dom 0 timeout cleared");
    expect_eq(vr[0].value, need(din[0].therm_floor), "dom 0 rail lowered after the floor");
    expect_eq(cg[0].value, din[0].therm_floor, "dom 0 still at the floor");
    settle_and_check("floor released");
  endtask

  task automatic test_table_raise();
    // Ratio 30 at code 144, table minimum 140, guardband 4
    publish(30);
    settle_and_check("running at 30");
    expect_eq(vr[0].value, 144, "dom 0 code before the table change");
    dvfs_en = 0;
    run(50);
    expect_eq(active, 0, "active_o after disable");
    for (int r = 30; r < 34; r++) vf_min[r] = 150;
    dvfs_en = 1;
    run(2);
    for (int d = 0; d < ND; d++) begin
      int n = 0;
      while (!vr_req[d].req && !cg_req[d].req && n < 10) begin
        run(1);
        n++;
      end
      expect_eq(vr_req[d].req, 1, $sformatf("dom %0d repairs the rail first", d));
      expect_eq(int'(vr_req[d].code), 154, $sformatf("dom %0d repair code", d));
      expect_eq(cg_req[d].req, 0, $sformatf("dom %0d no clock request before the repair", d));
    end
    settle_and_check("after the table raise");
    expect_eq(vr[0].value, 154, "dom 0 code after the repair");
  endtask

  // Raise the table while disabled between the top code and the first clock
  // step. Domain 0 has a floor request at ratio 19, domain 1 uses the boot
  // ratio. Neither may start its clock before the rail covers the new top.
  task automatic test_fboot_table_raise();
    int top_new;
    bit first_v[2];
    bit first_seen[2];
    bit clock_seen[2];
    int n;
    for (int d = 0; d < ND; d++) begin
      vr[d].min_rise = 5;
      vr[d].max_rise = 5;
    end
    dvfs_en = 1;
    n = 0;
    while (!vr[0].ack && n < 500) begin
      run(1);
      #1;
      n++;
    end
    expect_eq(vr[0].value, need(TopRatio), "dom 0 top code");
    expect_eq(int'(vr[1].ack), 1, "dom 1 top code seen with dom 0");
    dvfs_en = 0;
    for (int d = 0; d < ND; d++) begin
      vr[d].min_rise = 0;
      vr[d].max_rise = MaxRise;
    end
    n = 0;
    while (active && n < 200) begin
      run(1);
      #1;
      n++;
    end
    expect_eq(active, 0, "active_o after the disable");
    expect_eq(ref_m[0].sync, SyncFboot, "dom 0 left in FBOOT");
    expect_eq(ref_m[1].sync, SyncFboot, "dom 1 left in FBOOT");
    expect_eq(cg[0].value, 10, "dom 0 clock not stepped");
    expect_eq(cg[1].value, 10, "dom 1 clock not stepped");

    // Raise the table from ratio 19 up a cycle later, as the register file
    // takes the write, then enable with the floor request
    run(1);
    for (int r = 19; r < NumRatios; r++) vf_min[r] = 41 + (r - 19) / 2;
    top_new = need(TopRatio);
    din[0].therm_floor = 19;
    din[0].floor_req = 1;
    dvfs_en = 1;
    first_seen = '{0, 0};
    clock_seen = '{0, 0};
    for (int i = 0; i < 300; i++) begin
      run(1);
      #1;
      for (int d = 0; d < 2; d++) begin
        if (!first_seen[d] && (vr_req[d].req || cg_req[d].req)) begin
          first_seen[d] = 1;
          first_v[d] = vr_req[d].req;
          expect_eq(int'(vr_req[d].req), 1, $sformatf("dom %0d raises the rail first", d));
          expect_eq(int'(vr_req[d].code), top_new, $sformatf("dom %0d new top code", d));
        end
        if (cg_req[d].req && !clock_seen[d]) begin
          clock_seen[d] = 1;
          expect_eq(int'(cg_req[d].ratio), d == 0 ? 19 : Boot, $sformatf(
                    "dom %0d first clock ratio", d));
          checks++;
          if (vr[d].value < top_new || int'(dom_state[d].vcode) < top_new)
            fail($sformatf(
                 "dom %0d clock request with rail %0d, acknowledged %0d, below top %0d",
                 d,
                 vr[d].value,
                 dom_state[d].vcode,
                 top_new
                 ));
        end
      end
    end
    expect_eq(int'(clock_seen[0] && clock_seen[1]), 1, "both domains stepped the clock");
    $display("[%0d] fboot table raise: top %0d, first launch voltage %0d/%0d", cycle_count,
             top_new, first_v[0], first_v[1]);
    settle_and_check("after the FBOOT table raise");
  endtask

  // Hold dvfs_en high through a block reset, so active_o rises in the first
  // cycle after the reset ends
  task automatic test_enable_in_reset();
    settle_and_check("enabled out of reset");
    publish(35);
    run(40);
    rst_drive = 0;
    run(3);
    rst_drive = 1;
    settle_and_check("enabled across a block reset");
  endtask

  task automatic test_resync();
    // Domains 4 to 7 see a floor request during resynchronization
    for (int d = 4; d < ND; d++) din[d].floor_req = 1;
    dvfs_en = 1;
    run(400);
    for (int d = 0; d < ND; d++) begin
      expect_eq(ref_m[d].sync, SyncRun, $sformatf("dom %0d resynchronized", d));
      expect_eq(cg[d].value, d < 4 ? Boot : din[d].therm_floor, $sformatf("dom %0d ratio", d));
    end
    // Enable and disable back to back
    dvfs_en = 0;
    run(40);
    dvfs_en = 1;
    run(1);
    dvfs_en = 0;
    run(20);
    dvfs_en = 1;
    run(3);
    dvfs_en = 0;
    run(2);
    dvfs_en = 1;
    settle_and_check("after resync");
  endtask

  // Require acknowledges raised and lowered in the first cycle on both channels
  function automatic void check_first_cycle_answers();
    int acks_v = 0;
    int acks_f = 0;
    int releases_v = 0;
    int releases_f = 0;
    for (int d = 0; d < ND; d++) begin
      acks_v += vr[d].first_cycle_acks;
      acks_f += cg[d].first_cycle_acks;
      releases_v += vr[d].first_cycle_releases;
      releases_f += cg[d].first_cycle_releases;
    end
    $display("first-cycle answers: %0d ack and %0d lock rises, %0d ack and %0d lock falls", acks_v,
             acks_f, releases_v, releases_f);
    if (acks_v == 0 || acks_f == 0 || releases_v == 0 || releases_f == 0)
      fail("a channel never answered in the first cycle of a request or of its release");
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "storm";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE_DOM=%d", trace_dom)) trace_dom = -1;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    errors = 0;
    checks = 0;
    cycle_count = 0;
    guard = $urandom_range(8, 0);
    hs_timeout = $urandom_range(60, 16);
    if ($value$plusargs("HS_TIMEOUT=%d", hs_timeout)) $display("hs_timeout %0d", hs_timeout);
    prev_hs_timeout = hs_timeout;
    late_gaps = 0;
    if (test_name == "fboot_table_raise") begin
      // Top code 40 with no guardband
      guard = 0;
      for (int r = 0; r < NumRatios; r++) vf_min[r] = 20 + (r * 20) / 63;
    end else if (test_name == "silent_floor" || test_name == "table_raise") begin
      for (int r = 0; r < NumRatios; r++) vf_min[r] = 50 + 3 * r;
      if (test_name == "table_raise") guard = 4;
    end else begin
      random_table();
    end
    for (int d = 0; d < ND; d++) begin
      // Random operating point of the domain before reset, consistent
      int r0;
      int v0;
      r0 = $urandom_range(63, 4);
      v0 = vf_min[r0] + $urandom_range(10, 0);
      if (v0 > 255) v0 = 255;
      if (test_name == "fboot_table_raise") begin
        r0 = 10;
        v0 = 30;
      end
      vr[d] = new($sformatf("vr%0d", d), v0, MaxRise, MaxFall);
      cg[d] = new($sformatf("cg%0d", d), r0, MaxRise, MaxFall);
      ref_m[d] = new(d, Boot);
      din[d].floor_req = 0;
      din[d].warn = 0;
      din[d].stretch = 0;
      din[d].peak = 0;
      din[d].therm_floor = $urandom_range(10, 2);
      din[d].therm_ceil = $urandom_range(40, 12);
      pi_ratio[d] = Boot;
      floor_age[d] = 0;
      late_fall_v[d] = -1;
      late_fall_f[d] = -1;
      prev_req_v[d] = 0;
      prev_req_f[d] = 0;
      prev_ack[d] = 0;
      prev_lock[d] = 0;
      prev_din[d] = din[d];
    end

    // Choose the peers, same_cycle and mixed answer in the first request cycle
    if (!$value$plusargs("PEERS=%s", peer_mode)) peer_mode = "delayed";
    peers_mixed = peer_mode == "mixed";
    if (peer_mode == "same_cycle") begin
      for (int d = 0; d < ND; d++) begin
        vr[d].at_once = 1;
        cg[d].at_once = 1;
      end
    end else if (peer_mode != "delayed" && !peers_mixed) begin
      fail($sformatf("unknown peer mode %s", peer_mode));
    end
    if (peer_mode != "delayed") $display("peers %s", peer_mode);
    dvfs_en = test_name == "enable_in_reset";
    pi_valid = 0;
    prev_rst_low = 1;
    prev_en = 0;
    active_exp = 0;
    raise_exp = 0;
    prev_start = 0;
    prev_switch = 0;
    prev_active = 0;
    switches = 0;
    foreach (vf_act[r]) vf_act[r] = 0;

    rst_drive = 0;
    drive();
    repeat (3) @(posedge clk);
    running   = 1;
    rst_drive = 1;

    case (test_name)
      "storm": begin
        dvfs_en = 1;
        settle_and_check("first enable");
        test_storm(6);
      end
      "reset_mid_raise": begin
        dvfs_en = 1;
        settle_and_check("first enable");
        test_reset_mid_raise(8);
      end
      "silent_floor": begin
        dvfs_en = 1;
        settle_and_check("first enable");
        test_silent_floor();
      end
      "table_raise": begin
        dvfs_en = 1;
        settle_and_check("first enable");
        test_table_raise();
      end
      "late_ack": begin
        dvfs_en = 1;
        settle_and_check("first enable");
        test_late_ack(8);
      end
      "resync": test_resync();
      "fboot_table_raise": test_fboot_table_raise();
      "enable_in_reset": test_enable_in_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (peer_mode != "delayed") check_first_cycle_answers();
    $display("summary: %0d cycles, %0d checks, %0d voltage and %0d clock handshakes,", cycle_count,
             checks, launches_v, launches_f);
    $display("         %0d floor arrivals timed, %0d timeout cycles, %0d table switches, %0d errors",
             floor_hits, timeouts_seen, switches, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
