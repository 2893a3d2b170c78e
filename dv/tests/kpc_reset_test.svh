// Reset tests: reset alone, reset under traffic, access right after reset

class kpc_reset_test extends kpc_test_base;
  bit traffic_on = 1'b0;
  bit traffic_running = 1'b0;
  int unsigned reset_cycles_checked = 0;
  int unsigned first_cycle_checks = 0;

  function new(kpc_env env);
    super.new(env, "kpc_reset_test");
    env.add_droop_model();
  endfunction

  // Check the pins in every cycle of reset and in the first cycle after it
  task automatic reset_monitor();
    int unsigned rel = 0;
    forever begin
      @(env.sampled);
      rel = next_release_count(rel, env.snap.rst_n, env.snap.rst_pulse);
      if (env.resets > 0 && rel <= env.rst_sync_stages + 1) begin
        string when = env.snap.rst_n ? $sformatf("%0d cycles after the reset pin rose", rel - 1)
                                     : "while reset is asserted";
        axi_lite_rsp_t a = env.snap.axi_rsp;
        longint unsigned cyc = env.snap.cycle;
        reset_cycles_checked++;
        if (rel == env.rst_sync_stages + 1) first_cycle_checks++;
        checks++;
        if (a.aw_ready || a.w_ready || a.ar_ready)
          error($sformatf("cycle %0d %s: AXI ready high (aw %0b w %0b ar %0b)", cyc, when, a.aw_ready,
                          a.w_ready, a.ar_ready));
        checks++;
        if (a.b_valid || a.r_valid)
          error($sformatf("cycle %0d %s: response valid (b %0b r %0b)", cyc, when, a.b_valid, a.r_valid));
        checks++;
        if (env.snap.irq) error($sformatf("cycle %0d %s: interrupt high", cyc, when));
        foreach (env.snap.core_out[c]) begin
          checks++;
          if (env.snap.core_out[c].stretch != 0 || env.snap.core_out[c].dispatch != disp_t'(KpcDefaultCfg.DispatchReset))
            error($sformatf("cycle %0d %s: core %0d stretch %0d dispatch %0d, expected 0 and %0d", cyc,
                            when, c, env.snap.core_out[c].stretch, env.snap.core_out[c].dispatch,
                            KpcDefaultCfg.DispatchReset));
        end
        foreach (env.snap.vr_req[d]) begin
          checks++;
          if (env.snap.vr_req[d].req || env.snap.cg_req[d].req)
            error($sformatf("cycle %0d %s: domain %0d request high (vr %0b cg %0b)", cyc, when, d,
                            env.snap.vr_req[d].req, env.snap.cg_req[d].req));
          if (!env.snap.rst_n) begin
            checks++;
            if (env.snap.vr_req[d].code != 0 || env.snap.cg_req[d].ratio != ratio_t'(KpcDefaultCfg.BootRatio))
              error($sformatf("cycle %0d in reset: domain %0d code %0d ratio %0d, expected 0 and the boot ratio",
                              cyc, d, env.snap.vr_req[d].code, env.snap.cg_req[d].ratio));
          end
        end
      end
    end
  endtask

  // Random register traffic from management and partition 0
  task automatic traffic();
    logic [31:0] data;
    axi_status_e st;
    traffic_running = 1'b1;
    while (traffic_on) begin
      if (env.in_reset()) begin
        env.wait_cycles(1);
        continue;
      end
      fork
        env.axi.write(dom_addr($urandom_range(0, 7), DomHoldTime), $urandom_range(1, 300), st);
        env.axi.read(16'($urandom_range(0, 16'h88) & 16'hFFFC), data, st);
        env.axi.read(part_addr(0, PartDemand), data, st, 4'd0);
      join
    end
    traffic_running = 1'b0;
  endtask

  // Registers that must read their reset values
  task automatic check_registers_reset(string what);
    for (int d = 0; d < MaxDomains; d++) rd_check(dom_addr(d, DomHoldTime), 64, {what, ": HOLD_TIME"});
    rd_check(RegCtrl, 0, {what, ": CTRL"});
    rd_check(RegMode, 32'h100, {what, ": MODE"});
    rd_check(RegWindowCycles, 400, {what, ": WINDOW_CYCLES"});
    rd_check(RegPeriodRecip, 167772, {what, ": PERIOD_RECIP"});
    rd_check(part_addr(0, PartDemand), 0, {what, ": P0.DEMAND"});
    rd_check(RegIrqEn, 0, {what, ": IRQ_EN"});
  endtask

  // Drive an access from the first cycle the pin reset is high or from the first cycle after release
  task automatic access_after_reset(bit from_pin_release);
    longint unsigned aw_hs = 0, w_hs = 0, ar_hs = 0;
    bit b_done = 0, r_done = 0;
    logic [31:0] rdata;
    axi_resp_e bresp, rresp;
    int unsigned n = 0;
    logic [15:0] waddr = dom_addr($urandom_range(0, 7), DomHoldTime);
    logic [31:0] wdata = $urandom_range(1, 16'hFFFF);

    progress($sformatf("access in the %s", from_pin_release ? "cycle the reset pin rises" : "first cycle after release"));
    env.reset_dut($urandom_range(2, 10), 1'b1);
    if (!from_pin_release) while (env.released_cycles < env.rst_sync_stages) @(env.sampled);
    // Now at the falling edge before the chosen cycle's sampling edge
    if (!from_pin_release) @(negedge env.vif.clk);
    env.vif.axi_req.aw = '{addr: waddr, prot: 3'b0, user: RequesterMgmt};
    env.vif.axi_req.w = '{data: wdata, strb: 4'hF};
    env.vif.axi_req.ar = '{addr: RegId, prot: 3'b0, user: RequesterMgmt};
    env.vif.axi_req.aw_valid = 1'b1;
    env.vif.axi_req.w_valid = 1'b1;
    env.vif.axi_req.ar_valid = 1'b1;
    env.vif.axi_req.b_ready = 1'b1;
    env.vif.axi_req.r_ready = 1'b1;
    while (!(b_done && r_done) && n < 200) begin
      @(posedge env.vif.clk);
      n++;
      if (env.vif.axi_req.aw_valid && env.vif.axi_rsp.aw_ready) aw_hs = env.vif.cycle;
      if (env.vif.axi_req.w_valid && env.vif.axi_rsp.w_ready) w_hs = env.vif.cycle;
      if (env.vif.axi_req.ar_valid && env.vif.axi_rsp.ar_ready) ar_hs = env.vif.cycle;
      if (env.vif.axi_rsp.b_valid && !b_done) begin
        b_done = 1;
        bresp = env.vif.axi_rsp.b_resp;
      end
      if (env.vif.axi_rsp.r_valid && !r_done) begin
        r_done = 1;
        rresp = env.vif.axi_rsp.r.resp;
        rdata = env.vif.axi_rsp.r.data;
      end
      @(negedge env.vif.clk);
      if (aw_hs != 0) env.vif.axi_req.aw_valid = 1'b0;
      if (w_hs != 0) env.vif.axi_req.w_valid = 1'b0;
      if (ar_hs != 0) env.vif.axi_req.ar_valid = 1'b0;
      if (b_done) env.vif.axi_req.b_ready = 1'b0;
      if (r_done) env.vif.axi_req.r_ready = 1'b0;
    end
    env.axi.bus_idle();
    check(b_done && r_done, $sformatf("access after reset incomplete (write response %0b, read response %0b)",
                                      b_done, r_done));
    if (aw_hs != 0) check(aw_hs > env.release_cycle, "AW accepted before the first cycle after release had passed");
    if (w_hs != 0) check(w_hs > env.release_cycle, "W accepted before the first cycle after release had passed");
    if (ar_hs != 0) check(ar_hs > env.release_cycle, "AR accepted before the first cycle after release had passed");
    if (r_done) check(rresp == RespOkay && rdata == KpcIdValue,
                      $sformatf("ID read right after reset returned 0x%08h resp %0d", rdata, rresp));
    if (b_done) check(bresp == RespOkay, $sformatf("write right after reset returned resp %0d", bresp));
    progress($sformatf("handshakes AW %0d W %0d AR %0d, release cycle %0d", aw_hs, w_hs, ar_hs,
                       env.release_cycle));
    rd_check(waddr, wdata, "HOLD_TIME written right after reset");
  endtask

  // Reset with one AXI channel half done
  task automatic half_open_reset(int unsigned kind);
    logic [15:0] a1 = dom_addr(4, DomHoldTime);
    logic [15:0] a2 = dom_addr(5, DomHoldTime);
    logic [31:0] data;
    int unsigned n = 0;
    string names[4] = '{"AW accepted, no W", "W accepted, no AW", "B held by BREADY low", "R held by RREADY low"};
    progress($sformatf("reset with %s", names[kind]));
    @(negedge env.vif.clk);
    case (kind)
      0: begin
        env.vif.axi_req.aw = '{addr: a1, prot: 3'b0, user: RequesterMgmt};
        env.vif.axi_req.aw_valid = 1'b1;
      end
      1: begin
        env.vif.axi_req.w = '{data: 32'h111, strb: 4'hF};
        env.vif.axi_req.w_valid = 1'b1;
      end
      2: begin
        env.vif.axi_req.aw = '{addr: a1, prot: 3'b0, user: RequesterMgmt};
        env.vif.axi_req.w = '{data: 32'h222, strb: 4'hF};
        env.vif.axi_req.aw_valid = 1'b1;
        env.vif.axi_req.w_valid = 1'b1;
      end
      default: begin
        env.vif.axi_req.ar = '{addr: RegId, prot: 3'b0, user: RequesterMgmt};
        env.vif.axi_req.ar_valid = 1'b1;
      end
    endcase
    // Hold the request until its handshakes are done, then wait a little
    while (n < 50) begin
      @(posedge env.vif.clk);
      n++;
      if (env.vif.axi_rsp.aw_ready && env.vif.axi_req.aw_valid) begin
        @(negedge env.vif.clk);
        env.vif.axi_req.aw_valid = 1'b0;
      end else if (env.vif.axi_rsp.w_ready && env.vif.axi_req.w_valid) begin
        @(negedge env.vif.clk);
        env.vif.axi_req.w_valid = 1'b0;
      end else if (env.vif.axi_rsp.ar_ready && env.vif.axi_req.ar_valid) begin
        @(negedge env.vif.clk);
        env.vif.axi_req.ar_valid = 1'b0;
      end
    end
    env.reset_dut($urandom_range(1, 6), 1'b1);
    env.wait_release();
    // No response may appear for the dropped transfer
    repeat (30) begin
      @(posedge env.vif.clk);
      check(!env.vif.axi_rsp.b_valid && !env.vif.axi_rsp.r_valid,
            $sformatf("cycle %0d: response valid after reset without a request", env.vif.cycle));
    end
    wr(a2, 32'h333);
    rd_check(a2, 32'h333, "write after a reset with a half-open transfer");
    rd_check(a1, 64, "address of the dropped transfer keeps its reset value");
  endtask

  virtual task run();
    int unsigned rounds = 6;
    void'($value$plusargs("ROUNDS=%d", rounds));
    fork
      reset_monitor();
    join_none

    // Reset alone
    progress("reset alone");
    start($urandom_range(3, 20));
    check_registers_reset("after the first reset");
    env.wait_cycles(200);
    foreach (env.vif.core_out[c])
      check(env.vif.core_out[c].stretch == 0, $sformatf("core %0d stretched with droop disabled", c));

    // Reset under traffic
    for (int round = 0; round < int'(rounds); round++) begin
      progress($sformatf("reset under traffic, round %0d", round));
      foreach (env.vr[d]) env.vr[d].slew_cycles = $urandom_range(1, 12);
      foreach (env.cg[d]) env.cg[d].lock_cycles = $urandom_range(10, 200);
      foreach (env.det[c]) env.det[c].force_count = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 14) : 63;
      wr(RegCtrl, 32'h5);
      traffic_on = 1'b1;
      fork
        traffic();
      join_none
      env.wait_cycles($urandom_range(20, 1500));

      // Stop issuing new transfers; the ones in flight meet the reset
      traffic_on = 1'b0;
      env.reset_dut($urandom_range(1, 8), 1'b1);
      env.wait_release();
      while (traffic_running) env.wait_cycles(1);
      env.wait_cycles(5);
      check_registers_reset($sformatf("round %0d", round));
      foreach (env.vif.core_out[c])
        check(env.vif.core_out[c].stretch == 0, $sformatf("core %0d stretched after reset with droop disabled", c));
      // Resynchronize after the reset while the regulator may still finish the dropped request
      wr(RegCtrl, 32'h4);
      env.wait_cycles(3000);
      wr(RegCtrl, 32'h0);
      env.wait_cycles(500);
    end
    foreach (env.det[c]) env.det[c].force_count = -1;

    // Access at once after reset
    for (int n = 0; n < 4; n++) access_after_reset(n % 2);

    // Reset with half-open AXI transfers
    for (int kind = 0; kind < 4; kind++) half_open_reset(kind);

    progress($sformatf("%0d reset cycles checked, %0d first cycles after release", reset_cycles_checked,
                       first_cycle_checks));
    check(first_cycle_checks >= 10, "too few releases checked");
  endtask
endclass

// Block reset in the middle of a voltage lowering, then DVFS enabled again at once.
// The regulator either abandons the dropped request (kpc_reset_dvfs_test) or
// finishes and acknowledges it late (kpc_reset_late_ack_test).
class kpc_reset_dvfs_test extends kpc_test_base;
  bit late_ack = 1'b0;

  function new(kpc_env env);
    super.new(env, "kpc_reset_dvfs_test");
  endfunction

  // Wait until a domain's regulator request for a code is open
  task automatic wait_vr_request(int unsigned d, int unsigned code, int unsigned limit);
    int unsigned n = 0;
    while (!(env.vif.vr_req[d].req && env.vif.vr_req[d].code == vcode_t'(code)) && n < limit) begin
      env.wait_cycles(1);
      n++;
    end
    check(n < limit, $sformatf("domain %0d: no regulator request for code %0d within %0d cycles", d, code, limit));
  endtask

  virtual task run();
    longint unsigned boundary;
    foreach (env.vr[d]) begin
      env.vr[d].finish_dropped = late_ack;
      env.vr[d].slew_cycles = 30;
    end
    foreach (env.cg[d]) env.cg[d].finish_dropped = late_ack;
    progress("reset, resynchronize at the boot ratio");
    start();
    boundary = env.release_cycle + 39999;
    short_timebase(200, 20);
    wr(RegCtrl, 32'h4);
    wait_vr_request(0, vf_reset(20) + 2, 20000);

    // Lower every domain to ratio 8: clock first, then the rail slowly down
    wr(RegRatioLimits, 32'h0808);
    while (env.vif.cycle < boundary + 10) env.wait_cycles(50);
    progress("ceiling 8 published, waiting for the rail to move down");
    wait_vr_request(0, vf_reset(8) + 2, 4000);
    env.wait_cycles(300);
    progress($sformatf("reset with the rail of domain 0 at code %0d on its way to %0d", env.vr[0].code_now,
                       env.vr[0].code_target));
    env.reset_dut(3, 1'b1);
    env.wait_release();

    // Enable again at once, with the clock still at 8 and the rail wherever it is
    wr(RegCtrl, 32'h4);
    env.wait_cycles(12000);
    foreach (env.cg[d])
      check(env.cg[d].ratio_now == KpcDefaultCfg.BootRatio,
            $sformatf("domain %0d clock at ratio %0d after resynchronization, expected the boot ratio", d,
                      env.cg[d].ratio_now));
    progress($sformatf("domain 0 rail code %0d, clock ratio %0d", env.vr[0].code_now, env.cg[0].ratio_now));
  endtask
endclass

class kpc_reset_late_ack_test extends kpc_reset_dvfs_test;
  function new(kpc_env env);
    super.new(env);
    name = "kpc_reset_late_ack_test";
    late_ack = 1'b1;
  endfunction
endclass
