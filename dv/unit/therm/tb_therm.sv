// Thermal unit testbench

module tb_therm;
  import kpc_pkg::*;
  import therm_tb_pkg::*;

  localparam kpc_cfg_t Cfg = KpcDefaultCfg;

  logic                           clk;
  logic                           rst_n;
  tick_t                          tick;
  glob_regs_t                     glob;
  sensor_regs_t [NS-1:0]          sensor_regs;
  temp_t        [NS-1:0]          sensor;
  logic                           prochot_n;
  pwr_core_t    [Cfg.NumCores-1:0] core_est;
  pwr_core_t    [Cfg.NumCores-1:0] core_leak;
  temp_t        [NS-1:0]          temp;
  logic         [NS-1:0]          warn;
  logic         [NS-1:0]          trip;
  logic         [NS-1:0]          fault;
  logic                           prochot;
  logic         [ND-1:0]          dom_warn;
  logic         [ND-1:0]          dom_floor;

  kpc_therm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .sensor_regs_i(sensor_regs),
      .sensor_i     (sensor),
      .prochot_ni   (prochot_n),
      .core_est_i   (core_est),
      .core_leak_i  (core_leak),
      .temp_o       (temp),
      .warn_o       (warn),
      .trip_o       (trip),
      .fault_o      (fault),
      .prochot_o    (prochot),
      .dom_warn_o   (dom_warn),
      .dom_floor_o  (dom_floor)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  therm_model  model;
  therm_inputs in;
  int          errors;
  longint      checks;
  int          hold_left[NS];
  int          prochot_left;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", model.cycle, what);
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    model.compare(temp, warn, trip, fault, dom_warn, dom_floor, prochot);
    while (model.mismatches.size() > 0) fail(model.mismatches.pop_front());
    checks++;
  endtask

  task automatic drive();
    glob = in.glob_pins();
    tick = '{window: 1'b0, period: 1'b0, bucket: in.bucket};
    prochot_n = in.prochot_n;
    sensor = in.sensor_pins();
    sensor_regs = in.sensor_regs_pins();
    core_leak = in.random_leak_pins();
    core_est = in.est_pins(core_leak);
  endtask

  // One cycle: check, drive, step the model over the coming edge
  task automatic cycle_body();
    if (rst_n) check_outputs();
    drive();
    if (rst_n) model.edge_step(in);
  endtask

  task automatic cycle_step();
    @(negedge clk);
    cycle_body();
  endtask

  // Reset at a falling edge, release at a later one and run that cycle at once
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    repeat (cycles) @(negedge clk);
    #0.1ns;
    rst_n = 1'b1;
    cycle_body();
  endtask

  // Random traffic for a number of cycles
  task automatic random_phase(int cycles, int bucket_period, int prochot_rate);
    for (int n = 0; n < cycles; n++) begin
      in.bucket = ($urandom_range(0, bucket_period - 1) == 0);
      for (int i = 0; i < NS; i++) begin
        if (hold_left[i] > 0) begin
          hold_left[i]--;
        end else begin
          case ($urandom_range(0, 99))
            0: in.code[i] = $urandom_range(0, 4095);
            1: hold_left[i] = $urandom_range(200, 2000);
            2, 3, 4, 5: in.code[i] = in.warn_thr[i] - int'($urandom_range(0, 2 * in.hyst + 2));
            default: begin
              in.code[i] += int'($urandom_range(0, 6)) - 3;
            end
          endcase
          if (in.code[i] < 0) in.code[i] = 0;
          if (in.code[i] > 4095) in.code[i] = 4095;
        end
        if ($urandom_range(0, 49) == 0) in.pwr[i] = $urandom_range(0, 65535);
        if ($urandom_range(0, 3999) == 0) in.mask[i] = ~in.mask[i];
      end
      if ($urandom_range(0, 2999) == 0) in.stuck_buckets = $urandom_range(0, 3);
      if (prochot_left > 0) begin
        prochot_left--;
        if (prochot_left == 0) in.prochot_n = ~in.prochot_n;
      end else if ($urandom_range(0, 999) < prochot_rate) begin
        in.prochot_n = ~in.prochot_n;
        prochot_left = $urandom_range(1, 8);
      end
      cycle_step();
    end
  endtask

  task automatic random_registers();
    in.hyst = $urandom_range(0, 40);
    in.smin = $urandom_range(0, 200);
    in.smax = $urandom_range(3500, 4095);
    in.stuck_buckets = $urandom_range(0, 3);
    in.stuck_delta = $urandom_range(0, 4000);
    for (int i = 0; i < NS; i++) begin
      in.warn_thr[i] = $urandom_range(1000, 3000);
      in.trip_thr[i] = in.warn_thr[i] + int'($urandom_range(0, 300)) - 20;
      in.mask[i] = ($urandom_range(0, 9) == 0);
      in.code[i] = in.warn_thr[i] - int'($urandom_range(0, 100));
    end
  endtask

  // Hand-checked cases written from the specification
  task automatic directed();
    $display("phase: directed thresholds, range, mask, stuck, PROCHOT");
    for (int i = 0; i < NS; i++) begin
      in.code[i] = 500;
      in.warn_thr[i] = 1000;
      in.trip_thr[i] = 2000;
      in.mask[i] = 0;
      in.pwr[i] = 1000;
    end
    in.hyst = 16;
    in.smin = 1;
    in.smax = 'hFFE;
    in.stuck_buckets = 0;
    in.stuck_delta = 2048;
    in.bucket = 0;
    in.prochot_n = 1;
    repeat (40) cycle_step();
    if (warn[5] || trip[5] || fault[5] || dom_warn[1] || dom_floor[1])
      fail("directed: flags set at 500");

    // Warn at the threshold, hold inside the hysteresis, clear below it
    in.code[5] = 1000;
    repeat (34) cycle_step();
    if (!warn[5] || !dom_warn[1] || trip[5]) fail("directed: warn not set at threshold");
    in.code[5] = 984;
    repeat (34) cycle_step();
    if (!warn[5]) fail("directed: warn cleared inside hysteresis (984 + 16 = 1000)");
    in.code[5] = 983;
    repeat (34) cycle_step();
    if (warn[5] || dom_warn[1]) fail("directed: warn kept below hysteresis (983 + 16 < 1000)");

    // Out of range reads as hot with the top code
    in.code[9] = 'hFFF;
    repeat (34) cycle_step();
    if (!fault[9] || !warn[9] || !trip[9] || temp[9] != 12'hFFF || !dom_floor[2])
      fail("directed: out-of-range sensor not faulted");
    in.code[9] = 500;
    repeat (34) cycle_step();
    if (fault[9] || warn[9] || trip[9] || temp[9] != 12'd500)
      fail("directed: fault or flags kept after the code returned to 500");

    // Masked sensor reports nothing and the raw code
    in.mask[12] = 1;
    in.code[12] = 0;
    repeat (34) cycle_step();
    if (fault[12] || warn[12] || trip[12] || temp[12] != 12'd0)
      fail("directed: masked sensor reported");
    in.mask[12] = 0;
    in.code[12] = 500;

    // Flat code under moving power becomes stuck after two buckets
    in.stuck_buckets = 2;
    in.stuck_delta = 100;
    in.code[20] = 700;
    repeat (40) cycle_step();
    for (int b = 0; b < 3; b++) begin
      in.bucket = 1;
      cycle_step();
      in.bucket = 0;
      repeat (40) cycle_step();
      if (fault[20]) fail("directed: stuck under flat power");
    end
    in.pwr[20] = 1100;
    repeat (34) cycle_step();
    if (fault[20]) fail("directed: stuck at a move of exactly the delta");
    in.bucket = 1;
    cycle_step();
    in.bucket = 0;
    repeat (40) cycle_step();
    if (fault[20]) fail("directed: bucket counted without a move past the delta");

    // Count two buckets from the screening that sees the move
    in.pwr[20] = 1101;
    repeat (34) cycle_step();
    if (fault[20]) fail("directed: stuck at the move itself");
    for (int b = 1; b <= 2; b++) begin
      in.bucket = 1;
      cycle_step();
      in.bucket = 0;
      repeat (40) cycle_step();
      if (b == 1 && fault[20]) fail("directed: stuck after one bucket of two");
    end
    if (!fault[20] || temp[20] != 12'hFFF) fail("directed: stuck sensor not faulted");
    in.code[20] = 701;
    repeat (34) cycle_step();
    if (fault[20]) fail("directed: stuck kept after a code change");
    in.stuck_buckets = 0;

    // PROCHOT pulses of 3 cycles are filtered, 4 cycles pass after 5
    in.prochot_n = 0;
    repeat (3) cycle_step();
    in.prochot_n = 1;
    repeat (10) cycle_step();
    if (prochot) fail("directed: 3-cycle PROCHOT pulse passed the filter");
    in.prochot_n = 0;
    repeat (6) cycle_step();
    if (prochot) fail("directed: PROCHOT early");
    cycle_step();
    if (!prochot || dom_floor != '1) fail("directed: PROCHOT not asserted 5 cycles after the first low sample");
    in.prochot_n = 1;
    repeat (10) cycle_step();
    if (prochot) fail("directed: PROCHOT not released");
  endtask


  // One bucket strobe, then time for every sensor to be screened
  task automatic bucket_step();
    in.bucket = 1;
    cycle_step();
    in.bucket = 0;
    repeat (40) cycle_step();
  endtask

  // Load step under a 10-bucket, 2 W stuck rule. Sensor 24 is healthy and
  // follows the step two buckets late, sensor 28 is frozen.
  task automatic directed_load_step();
    localparam int Healthy = 24;
    localparam int Frozen = 28;
    $display("phase: directed load step, healthy and frozen sensors");
    in.stuck_buckets = 10;
    in.stuck_delta = 2048;
    in.code[Healthy] = 800;
    in.code[Frozen] = 900;
    in.pwr[Healthy] = 1024;
    in.pwr[Frozen] = 1024;
    repeat (40) cycle_step();

    // Idle at 1 W for 50 buckets
    for (int b = 0; b < 50; b++) begin
      bucket_step();
      if (fault[Healthy] || fault[Frozen]) fail("load step: stuck while idle under flat power");
    end

    // Step to 6 W, then count buckets from the screening that sees the move
    in.pwr[Healthy] = 6144;
    in.pwr[Frozen] = 6144;
    repeat (34) cycle_step();
    if (fault[Healthy] || fault[Frozen] || dom_floor[6] || dom_floor[7])
      fail("load step: stuck at the first screening after the step");
    for (int b = 1; b <= 20; b++) begin
      if (b >= 3) in.code[Healthy]++;
      bucket_step();
      if (fault[Healthy] || dom_floor[6]) fail($sformatf("load step: healthy sensor stuck at bucket %0d", b));
      if (b < 10 && fault[Frozen]) fail($sformatf("load step: frozen sensor stuck at bucket %0d of 10", b));
      if (b >= 10 && (!fault[Frozen] || temp[Frozen] != 12'hFFF || !dom_floor[7]))
        fail($sformatf("load step: frozen sensor not stuck at bucket %0d", b));
    end

    // Return to 1 W, the healthy code cools two buckets late
    in.pwr[Healthy] = 1024;
    in.pwr[Frozen] = 1024;
    for (int b = 1; b <= 20; b++) begin
      if (b >= 3) in.code[Healthy]--;
      bucket_step();
      if (fault[Healthy]) fail($sformatf("load step: healthy sensor stuck at bucket %0d after the return", b));
      if (!fault[Frozen] || !dom_floor[7]) fail($sformatf("load step: stuck fault released at bucket %0d at 1 W", b));
    end

    // Release on a code change
    in.code[Frozen] = 901;
    repeat (34) cycle_step();
    if (fault[Frozen]) fail("load step: stuck kept after a code change");
    in.stuck_buckets = 0;
  endtask

  // Turn the stuck rule off with sensor 28 stuck, then on again. The fault
  // clears at the next screening and the count starts again from the write.
  task automatic directed_rule_off();
    localparam int Frozen = 28;
    $display("phase: directed stuck rule turned off and on");
    in.stuck_buckets = 10;
    in.stuck_delta = 2048;
    in.pwr[Frozen] = 1024;
    in.code[Frozen] = 950;
    repeat (40) cycle_step();
    in.pwr[Frozen] = 6144;
    repeat (34) cycle_step();
    for (int b = 1; b <= 10; b++) bucket_step();
    if (!fault[Frozen] || !dom_floor[7]) fail("rule off: frozen sensor not stuck after 10 buckets");

    // Rule off, fault gone at the next screening
    in.stuck_buckets = 0;
    repeat (34) cycle_step();
    if (fault[Frozen] || trip[Frozen] || dom_floor[7] || temp[Frozen] != 12'd950)
      fail("rule off: stuck fault kept after STUCK.BUCKETS was written to 0");
    for (int b = 1; b <= 15; b++) begin
      bucket_step();
      if (fault[Frozen] || dom_floor[7]) fail($sformatf("rule off: stuck at bucket %0d with the rule off", b));
    end

    // Rule on again, a full count from the write
    in.stuck_buckets = 10;
    for (int b = 1; b <= 12; b++) begin
      bucket_step();
      if (b < 10 && fault[Frozen])
        fail($sformatf("rule on again: stuck at bucket %0d of 10, buckets of the off time counted", b));
      if (b >= 10 && (!fault[Frozen] || !dom_floor[7]))
        fail($sformatf("rule on again: frozen sensor not stuck at bucket %0d", b));
    end
    in.code[Frozen] = 951;
    repeat (34) cycle_step();
    if (fault[Frozen]) fail("rule on again: stuck kept after a code change");
    in.stuck_buckets = 0;
  endtask

  initial begin
    model = new();
    in = new();
    errors = 0;
    checks = 0;
    prochot_left = 0;
    foreach (hold_left[i]) hold_left[i] = 0;
    rst_n = 1'b0;
    in.hyst = 0;
    in.smin = 0;
    in.smax = 0;
    in.stuck_buckets = 0;
    in.stuck_delta = 0;
    in.bucket = 0;
    in.prochot_n = 1;
    foreach (in.code[i]) begin
      in.code[i] = 0;
      in.warn_thr[i] = 0;
      in.trip_thr[i] = 0;
      in.mask[i] = 0;
      in.pwr[i] = 0;
    end
    drive();
    do_reset(5);

    directed();
    directed_load_step();
    directed_rule_off();
    $display("progress: directed done, %0d errors", errors);

    for (int phase = 0; phase < 6; phase++) begin
      random_registers();
      random_phase(20000, 150 + 100 * phase, 5);
      $display("progress: random phase %0d done, %0d checks, %0d errors", phase, checks, errors);
      if (phase == 2) begin
        // Reset in mid-traffic, with a bucket strobe in the first cycle after it
        do_reset(3);
        in.bucket = 1;
        cycle_step();
        in.bucket = 0;
        $display("progress: reset in mid-traffic");
      end
    end

    $display("coverage: warn set %0d clear %0d, trip set %0d clear %0d, hold %0d",
             model.n_warn_set, model.n_warn_clr, model.n_trip_set, model.n_trip_clr,
             model.n_hold);
    $display("coverage: range %0d, stuck %0d, stuck cleared by the rule off %0d, masked %0d, prochot changes %0d",
             model.n_range, model.n_stuck, model.n_stuck_off, model.n_masked, model.n_prochot);
    if (model.n_warn_set == 0 || model.n_warn_clr == 0 || model.n_trip_set == 0 ||
        model.n_trip_clr == 0 || model.n_hold == 0 || model.n_range == 0 ||
        model.n_stuck == 0 || model.n_stuck_off == 0 || model.n_masked == 0 ||
        model.n_prochot < 4)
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
