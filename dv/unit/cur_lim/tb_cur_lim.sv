// Current-limit unit testbench

module tb_cur_lim;
  import kpc_pkg::*;
  import cur_lim_tb_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;

  logic                  clk;
  logic                  rst_n;
  tick_t                 tick;
  glob_regs_t            glob;
  dom_regs_t  [ND-1:0]   dom_regs;
  vcode_t     [ND-1:0]   boot_vcode;
  dom_state_t [ND-1:0]   dom_state;
  vr_req_t    [ND-1:0]   vr_req;
  vr_rsp_t    [ND-1:0]   vr_rsp;
  est_rec_t              est;
  cur_t                  plat;
  logic       [ND-1:0]   peak_thr;
  logic       [ND-1:0]   sust_active;
  pwr_t       [ND-1:0]   dom_cap;
  pwr_t       [ND-1:0]   dom_sust_pwr;
  cur_t       [ND-1:0]   dom_cur;

  kpc_cur_lim #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .dom_i           (dom_regs),
      .boot_vcode_i    (boot_vcode),
      .dom_state_i     (dom_state),
      .vr_req_i        (vr_req),
      .vr_rsp_i        (vr_rsp),
      .est_i           (est),
      .plat_cur_limit_i(plat),
      .peak_thr_o      (peak_thr),
      .sust_active_o   (sust_active),
      .dom_cap_o       (dom_cap),
      .dom_sust_pwr_o  (dom_sust_pwr),
      .dom_cur_o       (dom_cur)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  cur_model  model;
  cur_inputs in;
  int        errors;
  longint    checks;
  int        window_cycles;
  int        bucket_every;
  int        window_count;
  int        win_left;
  int        est_rate;
  int        dom_level[ND];
  int        driven_cap_max[ND];
  bit        window_changes;
  bit        check_caps;
  int        since_bucket;
  int        min_bucket;
  bit        boot_at_state;
  regulator  vreg;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", model.cycle, what);
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    model.compare(peak_thr, dom_cur, dom_cap, dom_sust_pwr, sust_active, check_caps,
                  driven_cap_max);
    while (model.mismatches.size() > 0) fail(model.mismatches.pop_front());
    checks++;
  endtask

  task automatic drive();
    glob = in.glob_pins();
    tick = '{window: in.window, period: 1'b0, bucket: in.bucket};
    est = in.est_pins();
    plat = cur_t'(in.plat);
    dom_regs = in.dom_regs_pins();
    driven_cap_max = in.cap_max;
    dom_state = in.dom_state_pins();
    boot_vcode = in.boot_vcode_pins();
    vr_req = in.vr_req_pins();
    vr_rsp = in.vr_rsp_pins();
  endtask

  // A reset drops every request, an acknowledge still high falls later
  task automatic regulator_reset();
    foreach (in.vr_req[d]) begin
      in.vr_req[d] = 0;
      vr_req[d].req = 1'b0;
      vreg.wait_cycles[d] = $urandom_range(0, 8);
    end
  endtask

  // Model-visible results first, then check, drive and process this cycle
  task automatic cycle_body();
    if (rst_n) begin
      model.show(in);
      check_outputs();
    end
    if (rst_n) vreg.step(in, vr_req, vr_rsp, boot_at_state);
    drive();
    if (rst_n) model.edge_step(in);
  endtask

  // Timebase: window every window_cycles, bucket every bucket_every windows
  // Buckets closer than min_bucket cycles are postponed to a later window
  task automatic next_inputs();
    in.window = 0;
    in.bucket = 0;
    since_bucket++;
    if (win_left == 0) begin
      in.window = 1;
      window_count++;
      if (window_count % bucket_every == 0 && since_bucket >= min_bucket) begin
        in.bucket = 1;
        since_bucket = 0;
      end
      win_left = window_cycles - 1;
    end else begin
      win_left--;
    end
  endtask

  task automatic cycle_step();
    @(negedge clk);
    cycle_body();
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    regulator_reset();
    repeat (cycles) @(negedge clk);
    #0.1ns;
    rst_n = 1'b1;
    cycle_body();
  endtask

  // Random estimate records around each domain's level
  task automatic random_record();
    in.est_valid = ($urandom_range(0, 99) < est_rate);
    in.est_core = $urandom_range(0, NC - 1);
    in.est_total = dom_level[in.est_core/CPD] + int'($urandom_range(0, 2000)) - 1000;
    if ($urandom_range(0, 49) == 0) in.est_total = $urandom_range(0, 65535);
    if (in.est_total < 0) in.est_total = 0;
    if (in.est_total > 65535) in.est_total = 65535;
    in.est_dyn = $urandom_range(0, 65535);
  endtask

  task automatic random_registers();
    in.hyst = $urandom_range(0, 300);
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = $urandom_range(120, 255);
      if ($urandom_range(0, 15) == 0) in.vcode[d] = 0;
      dom_level[d] = $urandom_range(2000, 30000);
      // Peak limit near the domain's current so that both rules fire
      in.peak_limit[d] = (25 * 4 * dom_level[d]) / (2 * (in.vcode[d] == 0 ? 200 : in.vcode[d]));
      in.peak_limit[d] += int'($urandom_range(0, 400)) - 200;
      if (in.peak_limit[d] < 0) in.peak_limit[d] = 0;
      if (in.peak_limit[d] > 65535) in.peak_limit[d] = 65535;
      in.sust_limit[d] = in.peak_limit[d] + int'($urandom_range(0, 600)) - 300;
      if (in.sust_limit[d] < 0) in.sust_limit[d] = 0;
      if (in.sust_limit[d] > 65535) in.sust_limit[d] = 65535;
      in.cap_min[d] = $urandom_range(0, 20000);
      in.cap_max[d] = in.cap_min[d] + int'($urandom_range(0, 400000)) - 1000;
      if (in.cap_max[d] < 0) in.cap_max[d] = 0;
    end
    in.plat = 0;
    for (int d = 0; d < ND; d++) in.plat += in.peak_limit[d];
    in.plat = in.plat * int'($urandom_range(85, 115)) / 100;
    if (in.plat > 65535) in.plat = 65535;
    in.sust_window = $urandom_range(1, 8);
    in.bucket_windows = bucket_every;
  endtask

  // Hand-checked sustained caps, window of 2 buckets, one window per bucket
  task automatic directed_sustained();
    $display("phase: directed sustained caps");
    win_left = 1000000;
    in.est_valid = 0;
    in.plat = 65535;
    in.sust_window = 2;
    in.bucket_windows = 1;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 1000;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);
    // 19.2 W per domain at 1.0 V is 1200 current units
    for (int d = 0; d < ND; d++) set_domain_power(d, 4800);
    window_cycles = 400;
    bucket_every = 1;
    window_count = 0;
    win_left = 0;
    // Close a bucket at the first strobe, however long the phase before was
    since_bucket = min_bucket;
    idle(1);
    if (dom_cap[0] != pwr_t'(24'hFFFFFF)) fail("directed: cap before the first bucket");
    idle(100);
    for (int d = 0; d < ND; d++) set_domain_power(d, 3600);
    // Check between the last cap of the first close and the first of the second
    idle(420 - 132);
    // Headroom 2 * 1000 - 1200 = 800 units, 800 * 200 * 5242 >> 16 = 12797
    for (int d = 0; d < ND; d++) begin
      if (dom_cap[d] != pwr_t'(12797) || !sust_active[d])
        fail($sformatf("directed: first cap of domain %0d is %0d", d, dom_cap[d]));
    end
    idle(400);
    // Headroom 2 * 1000 - 900 = 1100 units, allowed only the limit of 1000 units,
    // 1000 * 200 * 5242 >> 16 = 15997
    for (int d = 0; d < ND; d++) begin
      if (dom_cap[d] != pwr_t'(15997) || sust_active[d] || dom_sust_pwr[d] != pwr_t'(15997))
        fail($sformatf("directed: second cap of domain %0d is %0d, limit power %0d", d,
                       dom_cap[d], dom_sust_pwr[d]));
    end
  endtask

  // A domain held at its sustained cap sees its voltage code fall by 20 % in the middle of
  // a bucket. Window of 2 buckets of two 400-cycle windows, every domain at 1200 units per
  // window, so each allowance is (2 * 1000 * 2 - 2400) / 2 = 800 units and active.
  task automatic directed_sust_vfall();
    int fall_at;
    int changed_at;
    int errors_before;
    $display("phase: sustained cap after a voltage fall within a bucket");
    errors_before = errors;
    win_left = 1000000;
    in.est_valid = 0;
    in.plat = 65535;
    in.sust_window = 2;
    in.bucket_windows = 2;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 1000;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);
    for (int d = 0; d < ND; d++) set_domain_power(d, 4800);
    window_cycles = 400;
    bucket_every = 2;
    window_count = 0;
    win_left = 0;
    since_bucket = min_bucket;

    // First bucket closes at the second strobe, 405 cycles after the first
    idle(1 + 400 + 5 + 340);
    // 800 units at code 200 is 800 * 200 * 5242 >> 16 = 12797
    for (int d = 0; d < ND; d++) begin
      if (dom_cap[d] != pwr_t'(12797) || !sust_active[d])
        fail($sformatf("voltage fall: cap of domain %0d is %0d before the fall", d, dom_cap[d]));
    end

    // Draw the cap's power, then lower domain 5 from 1.0 V to 0.8 V half way through the bucket
    for (int d = 0; d < ND; d++) set_domain_power(d, 12797 / 4);
    idle(100);
    in.vcode[5] = 160;
    fall_at = int'(model.cycle) + 1;
    changed_at = -1;
    // 800 units at code 160 is 800 * 160 * 5242 >> 16 = 10238, shown ND + 1 cycles after
    // the cycle of the new code at the latest
    for (int k = 0; k <= ND + 1; k++) begin
      idle(1);
      if (changed_at < 0 && dom_cap[5] == pwr_t'(10238)) changed_at = k;
      if (dom_cap[5] != pwr_t'(10238) && dom_cap[5] != pwr_t'(12797))
        fail($sformatf("voltage fall: cap %0d between the two allowance powers", dom_cap[5]));
    end
    if (changed_at < 0 || dom_cap[5] != pwr_t'(10238) || !sust_active[5] ||
        dom_sust_pwr[5] != pwr_t'(12797))
      fail($sformatf("voltage fall: %0d cycles after code 160 the cap is %0d, limit power %0d, %s",
                     ND + 1, dom_cap[5], dom_sust_pwr[5], "expected 10238 and 12797"));
    if (dom_cap[4] != pwr_t'(12797) || dom_cap[6] != pwr_t'(12797))
      fail("voltage fall: the cap of another domain moved");
    $display("progress: voltage fall in cycle %0d, cap of domain 5 at 10238 after %0d cycles, %s",
             fall_at, changed_at, (errors == errors_before) ? "case passed" : "case FAILED");
  endtask

  // Two tenants of one domain at 1 V after idle: 20 A limit over 8 buckets, clamps 5 W and 40 W.
  // The domain draws the power of its own cap in every bucket, and the average current over
  // any 8 consecutive buckets must stay at or below the limit.
  task automatic directed_borrow();
    int unsigned drawn[$];
    int unsigned sum;
    int unsigned draw;
    $display("phase: sustained allowance after idle");
    win_left = 1000000;
    in.est_valid = 0;
    in.plat = 65535;
    in.sust_window = 8;
    in.bucket_windows = 1;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 1280;
      in.cap_min[d] = 5120;
      in.cap_max[d] = 40960;
    end
    do_reset(3);
    window_cycles = 800;
    bucket_every = 1;
    window_count = 0;
    win_left = 0;
    idle(1);
    // Idle for ten buckets
    idle(10 * 800);
    for (int b = 0; b < 24; b++) begin
      // Wait for the caps of the last close, then draw their power over the four cores
      idle(560);
      for (int d = 0; d < ND; d++) set_domain_power(d, int'(dom_cap[d]) / 4);
      idle(800 - 560 - 4 * ND);
      draw = (25 * (int'(dom_cap[0]) / 4) * 4) / (2 * 200);
      drawn.push_back(draw);
      if (drawn.size() > 8) void'(drawn.pop_front());
      sum = 0;
      foreach (drawn[k]) sum += drawn[k];
      if (dom_cap[0] > pwr_t'(20476))
        fail($sformatf("borrow: cap %0d above the 20 A limit power 20476", dom_cap[0]));
      if (dom_sust_pwr[0] != pwr_t'(20476))
        fail($sformatf("borrow: limit power %0d, expected 20476", dom_sust_pwr[0]));
      if (sum > 8 * 1280)
        fail($sformatf("borrow: bucket %0d, 8-bucket average %0d above the limit 1280", b,
                       sum / 8));
    end
    $display("progress: borrow case, last cap %0d, last 8-bucket current %0d", dom_cap[0], sum);
  endtask

  // Limit power from the first cycles after reset, and its changes between two caps
  task automatic directed_limit_power();
    $display("phase: sustained limit power after reset");
    win_left = 1000000;
    in.est_valid = 0;
    in.plat = 65535;
    in.sust_window = 2;
    in.bucket_windows = 1;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 1000;
      in.cap_min[d] = 0;
      in.cap_max[d] = 5000;
    end
    do_reset(3);
    // 1000 units at code 200 give 15997, domain d shows it from cycle d + 2
    for (int t = 1; t <= ND + 1; t++) begin
      cycle_step();
      for (int d = 0; d < ND; d++) begin
        if (dom_sust_pwr[d] != pwr_t'((t >= d + 2) ? 15997 : 0))
          fail($sformatf("limit power: domain %0d shows %0d in cycle %0d", d, dom_sust_pwr[d], t));
      end
    end
    if (dom_cap != {ND{pwr_t'(5000)}}) fail("limit power: cap other than CAP_MAX before a bucket");

    // Code 100 halves it to 7998 within ND + 1 cycles, the cap stays
    in.vcode[3] = 100;
    repeat (ND + 2) cycle_step();
    if (dom_sust_pwr[3] != pwr_t'(7998) || dom_cap[3] != pwr_t'(5000))
      fail($sformatf("limit power: %0d at code 100, cap %0d", dom_sust_pwr[3], dom_cap[3]));

    // 3000 units at code 100 give 23995
    in.sust_limit[3] = 3000;
    repeat (ND + 2) cycle_step();
    if (dom_sust_pwr[3] != pwr_t'(23995) || dom_cap[3] != pwr_t'(5000))
      fail($sformatf("limit power: %0d for 3000 units, cap %0d", dom_sust_pwr[3], dom_cap[3]));
  endtask

  task automatic random_phase(int cycles);
    for (int n = 0; n < cycles; n++) begin
      next_inputs();
      random_record();
      if ($urandom_range(0, 1999) == 0) begin
        int d = $urandom_range(0, ND - 1);
        in.vcode[d] = $urandom_range(0, 255);
      end
      if ($urandom_range(0, 999) == 0) in.plat += int'($urandom_range(0, 2000)) - 1000;
      if (in.plat < 0) in.plat = 0;
      if (in.plat > 65535) in.plat = 65535;
      if ($urandom_range(0, 2999) == 0) in.hyst = $urandom_range(0, 300);
      if (window_changes && $urandom_range(0, 19999) == 0) in.sust_window = $urandom_range(1, 64);
      if ($urandom_range(0, 4999) == 0) begin
        int d = $urandom_range(0, ND - 1);
        in.cap_max[d] = $urandom_range(0, 1 << 24);
        if (in.cap_max[d] > 24'hFFFFFF) in.cap_max[d] = 24'hFFFFFF;
      end
      cycle_step();
    end
  endtask

  task automatic set_domain_power(int d, int each);
    for (int j = 0; j < CPD; j++) begin
      next_inputs();
      in.est_valid = 1;
      in.est_core = d * CPD + j;
      in.est_total = each;
      cycle_step();
    end
    in.est_valid = 0;
  endtask

  task automatic idle(int cycles);
    in.est_valid = 0;
    repeat (cycles) begin
      next_inputs();
      cycle_step();
    end
  endtask

  // Hand-checked cases written from the specification
  task automatic directed();
    $display("phase: directed rail and socket compares");
    window_cycles = 400;
    win_left = 1000000;
    bucket_every = 1000;
    in.hyst = 64;
    in.plat = 65535;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 160;
      in.peak_limit[d] = 6400;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end

    // 100 A at 0.8 V is 80 W, 81920 power units
    set_domain_power(2, 20480);
    repeat (6) cycle_step();
    if (peak_thr[2]) fail("directed: rail set at exactly the limit");
    in.est_valid = 1;
    in.est_core = 8;
    in.est_total = 20481;
    cycle_step();
    in.est_valid = 0;
    repeat (3) cycle_step();
    if (peak_thr[2]) fail("directed: rail set before 4 cycles");
    cycle_step();
    if (!peak_thr[2] || peak_thr[1] || peak_thr[3]) fail("directed: rail not set 4 cycles after 81921");

    // Release limit 6336 A-units at code 160 is 81100.8 power units
    in.est_valid = 1;
    in.est_total = 19661;
    cycle_step();
    in.est_valid = 0;
    repeat (5) cycle_step();
    if (!peak_thr[2]) fail("directed: rail cleared at 81101");
    in.est_valid = 1;
    in.est_total = 19660;
    cycle_step();
    in.est_valid = 0;
    repeat (5) cycle_step();
    if (peak_thr[2]) fail("directed: rail kept at 81100");

    // Socket: eight domains of 32 W at 1.0 V draw 32 A each, 16384 units in all
    in.plat = 16384;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      set_domain_power(d, 8192);
    end
    idle(4);
    if (peak_thr != '0) fail("directed: socket set at exactly the limit");

    // One more unit of current in domain 3 sets every flag with the rail's latency
    in.est_valid = 1;
    in.est_core = 12;
    in.est_total = 8192 + 16;
    cycle_step();
    in.est_valid = 0;
    repeat (3) cycle_step();
    if (peak_thr != '0) fail("directed: socket set before 4 cycles");
    cycle_step();
    if (peak_thr != '1) fail("directed: socket not set 4 cycles after the record");

    // The window strobe shows the window's currents 5 cycles later. The
    // window closes at 16385, above the limit, so the flag is held.
    window_strobe();
    idle(4);
    if (dom_cur[3] == 16'd2049) fail("directed: window current shown early");
    idle(1);
    if (dom_cur[0] != 16'd2048 || dom_cur[3] != 16'd2049) fail("directed: window currents");
    if (peak_thr != '1) fail("directed: socket released at a close above the limit");

    // Release limit 16384: the record back at 32 A leaves the flag high, and
    // the next close at 16384 releases it
    in.plat = 16384 + 64;
    in.est_valid = 1;
    in.est_core = 12;
    in.est_total = 8192;
    cycle_step();
    in.est_valid = 0;
    idle(8);
    if (peak_thr != '1) fail("directed: socket released at an evaluation");
    window_strobe();
    idle(4);
    if (peak_thr != '1) fail("directed: socket released before the close cycle ends");
    idle(1);
    if (peak_thr != '0) fail("directed: socket not released at a close at the release limit");
  endtask

  // One window strobe in the next cycle and none after it
  task automatic window_strobe();
    win_left = 0;
    next_inputs();
    in.est_valid = 0;
    cycle_step();
    in.window = 0;
    in.bucket = 0;
    win_left = 1000000;
  endtask

  task automatic send_record(int core, int total);
    next_inputs();
    in.est_valid = 1;
    in.est_core  = core;
    in.est_total = total;
    cycle_step();
    in.est_valid = 0;
  endtask

  // Every core at one total, a record per cycle in core order
  task automatic set_all_cores(int each);
    for (int d = 0; d < ND; d++) set_domain_power(d, each);
  endtask

  // Directed rail cases run on explicit boot codes with no random handshakes
  task automatic rail_case_start(int boot, int state, int limit);
    window_cycles = 400;
    win_left = 1000000;
    bucket_every = 1000;
    boot_at_state = 0;
    vreg.rate = 0;
    in.est_valid = 0;
    in.hyst = 4;
    in.plat = 65535;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = state;
      in.boot_vcode[d] = boot;
      in.vr_ack[d] = 0;
      in.peak_limit[d] = limit;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);
  endtask

  // Return the handshakes to idle and the boot codes to the state codes
  task automatic rail_case_end();
    regulator_reset();
    foreach (in.vr_ack[d]) in.vr_ack[d] = 0;
    boot_at_state = 1;
  endtask

  // A rail that boots at the lowest code of the reset V/F table (60) with no
  // voltage handshake. The state code reads 255 until the first acknowledge.
  task automatic directed_boot_code();
    $display("phase: directed rail check at the boot code");
    rail_case_start(60, 255, 100);

    // 100 units are 480 power units at code 60 and 2040 at code 255
    send_record(0, 480);
    idle(4);
    if (peak_thr != '0) fail("boot code: rail set at exactly 480 power units");
    send_record(1, 1);
    repeat (3) cycle_step();
    if (peak_thr != '0) fail("boot code: rail set before 4 cycles");
    cycle_step();
    if (peak_thr != 8'h01)
      fail("boot code: rail not set at 481 power units, above the limit at code 60");

    // The first request, to code 200, leaves the check at the lower boot code
    in.vr_req[0] = 1;
    in.vr_code[0] = 200;
    idle(2);
    send_record(1, 1);
    idle(4);
    if (peak_thr != 8'h01) fail("boot code: rail released at code 200 while the request is open");

    // A record in the cycle that takes the acknowledge still sees code 60,
    // the record in the next cycle sees code 200 and releases
    in.vr_ack[0] = 1;
    send_record(1, 1);
    send_record(1, 1);
    repeat (3) cycle_step();
    if (peak_thr != 8'h01) fail("boot code: rail released by the record of the acknowledge cycle");
    cycle_step();
    if (peak_thr != '0) fail("boot code: rail kept after the acknowledge of code 200");
    in.vr_ack[0] = 0;

    // A first request below the boot code is used while it is open, 400
    // power units are over 100 units at code 40 and below them at code 60
    send_record(4, 400);
    idle(4);
    if (peak_thr != '0) fail("boot code: domain 1 set at 400 power units and code 60");
    in.vr_req[1] = 1;
    in.vr_code[1] = 40;
    send_record(5, 0);
    idle(4);
    if (peak_thr != 8'h02) fail("boot code: domain 1 not set at the requested code 40");
    rail_case_end();
  endtask

  // A voltage lowering from 200 to 180 near the limit, then a raise to 220
  task automatic directed_lowering();
    $display("phase: directed rail check during voltage handshakes");
    rail_case_start(60, 255, 1000);

    // Bring domain 2 to code 200 with one handshake
    in.vr_req[2] = 1;
    in.vr_code[2] = 200;
    in.vr_ack[2] = 1;
    idle(2);
    in.vr_ack[2] = 0;
    idle(2);

    // 15000 power units against 1000 units, 16000 at code 200 and 14400 at 180
    set_domain_power(2, 3750);
    idle(4);
    if (peak_thr != '0) fail("lowering: rail set at 15000 power units and code 200");
    in.vr_req[2] = 1;
    in.vr_code[2] = 180;
    send_record(8, 3750);
    repeat (3) cycle_step();
    if (peak_thr != '0) fail("lowering: rail set before 4 cycles");
    cycle_step();
    if (peak_thr != 8'h04) fail("lowering: rail not set at code 180 while the lowering is open");

    // The acknowledge keeps code 180
    in.vr_ack[2] = 1;
    idle(1);
    in.vr_ack[2] = 0;
    send_record(9, 3750);
    idle(4);
    if (peak_thr != 8'h04) fail("lowering: rail released after the acknowledge of code 180");

    // A raise to 220 keeps code 180 until its acknowledge, then releases
    in.vr_req[2] = 1;
    in.vr_code[2] = 220;
    send_record(10, 3750);
    idle(4);
    if (peak_thr != 8'h04) fail("raise: rail released at code 220 while the raise is open");
    in.vr_ack[2] = 1;
    idle(1);
    in.vr_ack[2] = 0;
    send_record(11, 3750);
    idle(4);
    if (peak_thr != '0) fail("raise: rail kept after the acknowledge of code 220");
    rail_case_end();
  endtask

  // Boot codes and regulator handshakes of a random phase
  task automatic random_rails(int phase);
    boot_at_state = 0;
    vreg.rate = (phase % 3 == 2) ? 0 : 2;
    for (int d = 0; d < ND; d++) begin
      in.boot_vcode[d] = $urandom_range(60, 255);
      if ($urandom_range(0, 7) == 0) in.boot_vcode[d] = 0;
    end
  endtask

  // Socket projections, written from the specification. At 1.0 V a core at
  // 3200 power units draws 200 current units, and 16 power units more add one
  // unit. Every domain starts at 800 units, 6400 in all, below the limit 8000
  // and its release limit 7936.
  task automatic directed_projection();
    $display("phase: directed socket projections");
    window_cycles = 400;
    win_left = 1000000;
    bucket_every = 1000;
    in.est_valid = 0;
    in.hyst = 64;
    in.plat = 8000;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);
    set_all_cores(3200);
    idle(4);
    if (peak_thr != '0) fail("projection: flag set by an even window at 6400");
    win_left = 0;
    idle(8);
    win_left = 1000000;

    // Domains 0 and 1 rise by 300 units each in the first eight records. The
    // sum 7000 is below the limit, and so is every domain projection. Spread
    // over the whole socket the rise would project to 8800.
    for (int c = 0; c < 2 * CPD; c++) send_record(c, 4400);
    idle(4);
    if (peak_thr != '0) fail("projection: an early rise of two domains to 7000 throttled");
    win_left = 0;
    idle(8);
    win_left = 1000000;

    // Core 8 at 500 units more projects domain 2 from two records to 1800, so
    // the socket to exactly 8000, which does not set
    send_record(8, 11200);
    idle(4);
    if (peak_thr != '0) fail("projection: flag set by a domain projection of exactly the limit");

    // Core 9 at one unit more projects domain 2 to 1802 and the socket to 8002
    send_record(9, 3216);
    repeat (3) cycle_step();
    if (peak_thr != '0) fail("projection: flag set before 4 cycles");
    cycle_step();
    if (peak_thr != '1) fail("projection: 8002 projected from a sum of 7501 not throttled in 4 cycles");

    // Core 10 makes domain 2 1520 units, projected from three records to 1760.
    // The sum 7720 is below the release limit, the projection 7960 is not.
    send_record(10, 6704);
    idle(4);
    if (peak_thr != '1) fail("projection: released while the projection 7960 is above 7936");

    // Core 11 completes domain 2, so the projection is the sum 7720. The flag
    // holds to the close, which releases it at 7720.
    send_record(11, 3200);
    idle(4);
    if (peak_thr != '1) fail("projection: released at an evaluation");
    window_strobe();
    idle(3);
    if (peak_thr != '1) fail("projection: released before the close");
    idle(4);
    if (peak_thr != '0) fail("projection: not released at a close at 7720");

    // The flag was high in the last window, so the socket projection counts.
    // Domains 3 and 4 rise by 10 units per core. Seven records project the
    // socket to 7720 + 70 * 32 / 8 = 8000 and do not set, the eighth to 8040.
    for (int c = 3 * CPD; c < 5 * CPD - 1; c++) send_record(c, 3360);
    idle(4);
    if (peak_thr != '0) fail("projection: flag set by a socket projection of exactly the limit");
    send_record(5 * CPD - 1, 3360);
    repeat (3) cycle_step();
    if (peak_thr != '0) fail("projection: socket projection set before 4 cycles");
    cycle_step();
    if (peak_thr != '1)
      fail("projection: rise of two domains after a throttled window not throttled, sum 7800");
  endtask

  // Socket limit read in cycle 2 of a record, and the release at the window
  // close. At 1.0 V a core at 3200 power units draws 200 current units and 16
  // power units more add one unit. Every domain starts at 800 units, 6400 in
  // all. The limit is 8000 and the release limit 7936.
  task automatic directed_sock_rules();
    int at;
    $display("phase: directed socket limit cycle and release at the close");
    window_cycles = 400;
    win_left = 1000000;
    bucket_every = 1000;
    in.est_valid = 0;
    in.hyst = 64;
    in.plat = 8000;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);
    set_all_cores(3200);
    idle(4);
    window_strobe();
    idle(8);
    if (peak_thr != '0) fail("limit cycle: flag set at 6400");

    // Core 0 at 100 units more projects domain 0 from two records to 1000 and
    // the socket to 6600. The limit is 6599 in cycle 2 and 8000 in cycle 3.
    send_record(0, 4800);
    cycle_step();
    in.plat = 6599;
    cycle_step();
    in.plat = 8000;
    cycle_step();
    if (peak_thr != '0) fail("limit cycle: flag set before 4 cycles");
    cycle_step();
    if (peak_thr != '1) fail("limit cycle: projection 6600 over the limit 6599 of cycle 2 not set");

    // Release at the close (6500). The flag of the close cycle counts in the
    // next two windows, so the third one after it is not a throttled one.
    window_strobe();
    idle(4);
    if (peak_thr != '1) fail("limit cycle: released before the close cycle ends");
    idle(1);
    if (peak_thr != '0) fail("limit cycle: not released at a close at 6500");
    idle(20);
    window_strobe();
    idle(20);
    window_strobe();
    idle(8);

    // Core 1 at 100 units more projects domain 0 to 1100 and the socket to
    // 6700. The limit is 1000 in cycle 1, 6700 in cycle 2 and 6699 from cycle 3.
    send_record(1, 4800);
    in.plat = 1000;
    cycle_step();
    in.plat = 6700;
    cycle_step();
    in.plat = 6699;
    cycle_step();
    cycle_step();
    if (peak_thr != '0) fail("limit cycle: projection 6700 set against the limit of cycle 3 or 1");
    in.plat = 8000;
    idle(8);
    if (peak_thr != '0) fail("limit cycle: flag set without an evaluation");

    // Back to 6400, then a window whose first record projects domain 2 to
    // 2402 and the socket to 8002, and whose later records end it at 6601
    set_domain_power(0, 3200);
    window_strobe();
    idle(8);
    window_strobe();
    idle(8);
    $display("phase: directed socket release at the close");
    send_record(8, 3200 + 16 * 801);
    idle(4);
    if (peak_thr != '1) fail("release: projection 8002 not set");
    send_record(9, 0);
    send_record(10, 0);
    send_record(11, 0);
    idle(4);
    if (peak_thr != '1) fail("release: flag released at an evaluation at 6601");
    window_strobe();
    for (int k = 1; k <= 4; k++) begin
      cycle_step();
      if (peak_thr != '1) fail($sformatf("release: flag low in cycle s+%0d of a close at 6601", k));
    end
    cycle_step();
    if (peak_thr != '0) fail("release: flag not low in cycle s+5 of a close at 6601");

    // The window after the release is throttled. Core 12 at 400 units more
    // projects domain 3 from one record to 2400 and sets, core 12 back at 800
    // ends the window at 6601. A record in cycle s+1 raises the socket to 8101
    // and sets in the close cycle, so the flag never falls.
    send_record(12, 3200 + 16 * 400);
    idle(4);
    if (peak_thr != '1) fail("set wins: projection 8201 after a throttled window not set");
    send_record(12, 3200);
    idle(8);
    window_strobe();
    send_record(16, 3200 + 16 * 1500);
    for (int k = 2; k <= 8; k++) begin
      cycle_step();
      if (peak_thr != '1) fail($sformatf("set wins: flag low in cycle s+%0d", k));
    end

    // The window closes at 8101, above the limit. The next window falls back
    // to 6601 at its first record, and the flag holds through it to its close.
    idle(40);
    window_strobe();
    send_record(16, 3200);
    for (int k = 2; k <= 60; k++) begin
      cycle_step();
      if (peak_thr != '1) fail($sformatf("over: flag low in cycle %0d of the window after 8101", k));
    end
    window_strobe();
    for (int k = 1; k <= 4; k++) begin
      cycle_step();
      if (peak_thr != '1) fail("over: flag low before the close at 6601 ends");
    end
    cycle_step();
    if (peak_thr != '0) fail("over: flag not released at the close at 6601");

    // A close at 7950, between the release limit and the limit, holds the
    // flag. Core 20 at 1349 units more sets by the projection of domain 5.
    send_record(20, 3200 + 16 * 1349);
    idle(4);
    if (peak_thr != '1) fail("between: projection of domain 5 not set");
    idle(20);
    window_strobe();
    idle(30);
    if (peak_thr != '1) fail("between: flag released at a close at 7950");
    send_record(20, 3200);
    idle(20);
    if (peak_thr != '1) fail("between: flag released at an evaluation at 6601");
    window_strobe();
    at = -1;
    for (int k = 1; k <= 8; k++) begin
      cycle_step();
      if (at < 0 && peak_thr == '0) at = k;
    end
    if (at != 5) fail($sformatf("between: released in cycle s+%0d, expected s+5", at));
  endtask

  // A rail whose flag is 1 when its check code reaches 0 is cleared by its next record
  task automatic directed_rail_vzero();
    $display("phase: directed rail clear at code 0");
    rail_case_start(200, 200, 1000);

    // 16400 power units at code 200 are 1025 units, over the limit 1000
    set_domain_power(3, 4100);
    idle(4);
    if (peak_thr != 8'h08) fail("code 0: rail of domain 3 not set at 1025 units");

    // The boot code falls to 0 with no acknowledge taken, so the check code is 0
    in.boot_vcode[3] = 0;
    idle(2);
    if (peak_thr != 8'h08) fail("code 0: rail cleared without a record");
    send_record(13, 4100);
    repeat (3) cycle_step();
    if (peak_thr != 8'h08) fail("code 0: rail cleared before 4 cycles");
    cycle_step();
    if (peak_thr != '0) fail("code 0: rail not cleared by a record at code 0");

    // Back at code 200 the same power sets it again
    in.boot_vcode[3] = 200;
    send_record(14, 4100);
    idle(4);
    if (peak_thr != 8'h08) fail("code 0: rail not set again at code 200");
    rail_case_end();
  endtask

  // A rail waking at the start of a window with the platform limit at 65535.
  // Two domains at 0.6 V draw 133 A and 123 A, far below the limit, and no
  // projection throttles the socket.
  task automatic directed_wake_no_limit();
    $display("phase: directed rail wake without a platform limit");
    window_cycles = 400;
    win_left = 1000000;
    bucket_every = 1000;
    in.est_valid = 0;
    in.hyst = 64;
    in.plat = 65535;
    for (int d = 0; d < ND; d++) begin
      in.vcode[d] = 120;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
    end
    do_reset(3);

    // Core 0 at 20 W draws 2133 units, projected to 4266 for its domain
    send_record(0, 20480);
    idle(4);
    if (peak_thr != '0) fail("wake: one record of 2133 units throttled the socket");

    // The whole domain draws 8533 units
    for (int c = 1; c < CPD; c++) send_record(c, 20480);
    idle(4);
    if (peak_thr != '0) fail("wake: one domain of 8533 units throttled the socket");

    // Three cores of domain 1 make 7466 units, projected to 9954 for the domain
    for (int c = CPD; c < CPD + 3; c++) send_record(c, 23894);
    idle(4);
    if (peak_thr != '0) fail("wake: 15999 from seven records throttled the socket");

    // The eighth record makes the socket 16385. Spread over all 32 cores it
    // would project to 65540, above the limit.
    send_record(CPD + 3, 3700);
    idle(4);
    if (peak_thr != '0) fail("wake: two domains at 16385 throttled the socket");
  endtask

  initial begin
    model = new();
    in = new();
    vreg = new();
    errors = 0;
    checks = 0;
    window_count = 0;
    win_left = 1000000;
    window_cycles = 400;
    check_caps = 1;
    since_bucket = 0;
    min_bucket = 312;
    bucket_every = 2;
    est_rate = 20;
    boot_at_state = 1;
    vreg.rate = 0;
    rst_n = 1'b0;
    in.est_valid = 0;
    in.est_core = 0;
    in.est_total = 0;
    in.est_dyn = 0;
    in.window = 0;
    in.bucket = 0;
    in.plat = 0;
    in.hyst = 0;
    in.sust_window = 1;
    in.bucket_windows = 1;
    foreach (in.vcode[d]) begin
      in.vcode[d] = 200;
      in.peak_limit[d] = 65535;
      in.sust_limit[d] = 65535;
      in.cap_min[d] = 0;
      in.cap_max[d] = 24'hFFFFFF;
      dom_level[d] = 0;
      in.boot_vcode[d] = 200;
      in.vr_req[d] = 0;
      in.vr_code[d] = 0;
      in.vr_ack[d] = 0;
      vreg.wait_cycles[d] = 0;
    end
    drive();
    do_reset(5);

    directed();
    directed_limit_power();

    directed_boot_code();
    directed_lowering();
    directed_projection();
    directed_sock_rules();
    directed_rail_vzero();
    directed_wake_no_limit();
    directed_sustained();
    directed_sust_vfall();
    directed_borrow();
    $display("progress: directed done, %0d errors", errors);

    for (int phase = 0; phase < 9; phase++) begin
      int windows[3] = '{200, 263, 400};
      window_cycles = windows[phase % 3];
      bucket_every = (window_cycles < 320) ? 2 : 1 + (phase % 2);
      // Phase 8 closes a bucket every window of 200 cycles, caps then lag
      if (phase == 8) begin
        bucket_every = 1;
        min_bucket = 0;
        check_caps = 0;
      end
      random_registers();
      random_rails(phase);
      if (phase % 2 == 1) in.vcode[phase % ND] = 0;
      window_changes = (phase != 5);
      if (phase == 5) in.sust_window = 64;
      random_phase((phase == 5) ? 90000 : 30000);
      $display("progress: phase %0d (window %0d, bucket %0d windows) done, %0d checks, %0d errors",
               phase, window_cycles, bucket_every, checks, errors);
      if (phase == 3) begin
        // Reset in mid-traffic, with a record in the first cycle after it
        in.est_valid = 1;
        do_reset(3);
        $display("progress: reset in mid-traffic");
      end
    end

    // Back to long buckets, caps must agree again once two buckets have closed
    window_cycles = 400;
    bucket_every = 2;
    min_bucket = 312;
    random_phase(2000);
    check_caps = 1;
    random_phase(10000);
    $display("progress: recovery from short buckets done, %0d checks, %0d errors", checks, errors);
    $display("coverage: rail at the boot code %0d, after the first acknowledge %0d, below the base at a requested code %0d, acknowledges taken %0d",
             model.n_rail_boot, model.n_rail_known, model.n_rail_lower, model.n_take);
    if (model.n_rail_boot == 0 || model.n_rail_known == 0 || model.n_rail_lower == 0 ||
        model.n_take == 0)
      fail("a voltage rule of the checks was never exercised");

    $display("coverage: rail set %0d clear %0d hold %0d no-voltage %0d", model.n_rail_set,
             model.n_rail_clr, model.n_rail_hold, model.n_rail_vzero);
    $display("coverage: rail flag cleared at code 0 %0d", model.n_rail_vzero_clr);
    $display("coverage: socket set %0d, released at a close %0d, current saturated %0d",
             model.n_sock_set, model.n_sock_clr, model.n_cur_sat);
    $display("coverage: socket held at a close between the limits %0d, above the limit %0d, set in a release cycle %0d",
             model.n_sock_close_hold, model.n_sock_close_over, model.n_sock_set_wins);
    $display("coverage: socket set by a projection alone %0d", model.n_sock_proj_set);
    $display("coverage: socket set by the domain projection %0d, by the socket projection %0d",
             model.n_sock_dom_set, model.n_sock_thr_set);
    $display("coverage: closes %0d restarts %0d full ring %0d active %0d cap_min %0d cap_max %0d",
             model.n_closes, model.n_restart, model.n_full_ring, model.n_active,
             model.n_cap_min, model.n_cap_max);
    $display("coverage: allowance at the limit %0d, cap at the limit power %0d",
             model.n_allow_limit, model.n_cap_limit);
    if (model.n_rail_set == 0 || model.n_rail_clr == 0 || model.n_rail_hold == 0 ||
        model.n_rail_vzero == 0 || model.n_sock_set == 0 || model.n_sock_clr == 0 ||
        model.n_sock_proj_set == 0 || model.n_sock_close_hold == 0 ||
        model.n_sock_close_over == 0 || model.n_sock_set_wins == 0 || model.n_rail_vzero_clr == 0 ||
        model.n_sock_dom_set == 0 || model.n_sock_thr_set == 0 ||
        model.n_closes < 50 || model.n_restart < 2 || model.n_full_ring == 0 ||
        model.n_active == 0 || model.n_cap_min == 0 || model.n_cap_max == 0 ||
        model.n_cap_limit == 0 || model.n_allow_limit == 0)
      fail("a rule was never exercised");

    if (errors == 0) begin
      $display("checks: %0d cycles compared", checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule
