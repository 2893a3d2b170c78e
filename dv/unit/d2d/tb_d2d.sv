// Die-to-die exchange unit testbench

`timescale 1ns / 1ps

module tb_d2d;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
  import d2d_tb_pkg::*;

  localparam int DefaultEpisodes = 10;
  localparam int DieA = 0;
  localparam int DieB = 1;

  typedef enum int {
    ModeLinked,
    ModeScriptA,
    ModeScriptB
  } mode_e;

  logic                   clk;
  logic        [1:0]      rst_n;
  tick_t       [1:0]      tick;
  glob_regs_t  [1:0]      glob;
  d2d_regs_t   [1:0]      regs;
  pwr_t        [1:0]      plat;
  pwr_t        [1:0]      die_limit;
  logic        [1:0]      cut;
  logic        [1:0]      busy;
  logic        [1:0]      done;
  logic        [1:0]      cut_done;
  pwr_t        [1:0]      claim_guar;
  pwr_t        [1:0]      claim_total;
  d2d_tx_req_t [1:0]      tx_req;
  d2d_tx_rsp_t [1:0]      tx_rsp;
  d2d_rx_t     [1:0]      rx;
  d2d_status_t [1:0]      status;
  d2d_evt_t    [1:0]      evt;

  for (genvar d = 0; d < 2; d++) begin : g_die
    kpc_d2d #(
        .Cfg     (KpcDefaultCfg),
        .tx_req_t(d2d_tx_req_t),
        .tx_rsp_t(d2d_tx_rsp_t),
        .rx_t    (d2d_rx_t)
    ) dut (
        .clk_i           (clk),
        .rst_ni          (rst_n[d]),
        .tick_i          (tick[d]),
        .glob_i          (glob[d]),
        .regs_i          (regs[d]),
        .plat_pwr_limit_i(plat[d]),
        .die_limit_o     (die_limit[d]),
        .cut_o           (cut[d]),
        .alloc_busy_i    (busy[d]),
        .alloc_done_i    (done[d]),
        .cut_done_i      (cut_done[d]),
        .claim_guar_i    (claim_guar[d]),
        .claim_total_i   (claim_total[d]),
        .tx_req_o        (tx_req[d]),
        .tx_rsp_i        (tx_rsp[d]),
        .rx_i            (rx[d]),
        .status_o        (status[d]),
        .evt_o           (evt[d])
    );
  end

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  bench_tally       tally;
  d2d_cover         cov;
  alloc_model       alloc        [2];
  die_regs          mgmt         [2];
  link_dir          to_die       [2];
  primary_checker   pchk         [2];
  secondary_checker schk         [2];
  safety_checker    safety;
  die_obs           obs          [2];
  die_obs           prev         [2];

  mode_e            mode;
  longint           now;
  bit               die_rst      [2];
  longint           plat_value   [2];
  int               window_len   [2];
  int               period_wins  [2];
  int               period_len   [2];
  int               phase        [2];
  int               ready_per_mille [2];
  bit               link_forced_down;
  int               since_reset;
  bit               drop_next    [2];
  longint           flight_sent  [2];
  d2d_rx_t          script_rx    [2];
  bit               script_ready [2];
  bit               script_link  [2];
  int               pri;
  int               sec;
  longint           max_cycles;
  longint           trace_from;
  longint           trace_to;

  // Directed test in progress and its cycle budget
  string            test_name;
  longint           deadline;
  bit               stalled;

  // Random traffic state
  bit               random_on;
  int               mgmt_state   [2];
  longint           mgmt_at      [2];
  longint           down_until;
  longint           s_lo;
  longint           s_hi;
  int               claim_rate;
  int               plat_rate;
  int               socket_rate;
  int               down_rate;
  int               toggle_rate;
  int               reset_rate;
  int               write_rate;
  int               resets_done;
  int               toggles_done;
  int               downs_done;

  // Inputs of cycle now
  task automatic drive();
    for (int d = 0; d < 2; d++) begin
      int count;

      // Restart the timebase with the reset: the first period strobe comes in cycle
      // PERIOD_WINDOWS x WINDOW_CYCLES - 1 after the release
      if (!die_rst[d] && !rst_n[d]) phase[d] = int'((longint'(period_len[d]) - (now - 1) %
                                                      period_len[d]) % period_len[d]);
      count = int'((now + phase[d]) % period_len[d]);
      rst_n[d] = !die_rst[d];
      tick[d] = '0;
      tick[d].window = rst_n[d] && (count % window_len[d]) == 0;
      tick[d].period = rst_n[d] && (count == 0);
      glob[d] = '0;
      glob[d].cap_en = mgmt[d].cap_en;
      glob[d].socket_limit = pwr_t'(mgmt[d].socket_act);
      glob[d].window_cycles = time_t'(window_len[d]);
      glob[d].period_windows = time_t'(period_wins[d]);
      regs[d] = mgmt[d].act;
      plat[d] = pwr_t'(plat_value[d]);
      busy[d] = alloc[d].busy(now);
      done[d] = alloc[d].done(now);
      cut_done[d] = alloc[d].cut_done(now);
      claim_guar[d] = pwr_t'(alloc[d].claim_guar(now));
      claim_total[d] = pwr_t'(alloc[d].claim_total(now));
      if (mode == ModeLinked) begin
        d2d_msg_t m;
        longint   sent;
        rx[d] = '0;
        rx[d].link_up = link_up();
        if (rx[d].link_up && to_die[d].head(now, m, sent)) begin
          rx[d].valid = 1'b1;
          rx[d].msg = m;
          flight_sent[d] = sent;
        end else flight_sent[d] = -1;
        tx_rsp[d].ready = chance(ready_per_mille[d]);
      end else begin
        rx[d] = script_rx[d];
        rx[d].link_up = script_link[d];
        tx_rsp[d].ready = script_ready[d];
        flight_sent[d] = -1;
      end
    end
  endtask

  function automatic bit link_up();
    return !link_forced_down && !die_rst[0] && !die_rst[1] && since_reset >= 2;
  endfunction

  function automatic void sample();
    for (int d = 0; d < 2; d++) begin
      die_obs o;
      int     count;
      o = obs[d];
      count = int'((now + phase[d]) % period_len[d]);
      o.cycle = now;
      o.rst_n = rst_n[d];
      o.period = tick[d].period;
      o.cap_en = glob[d].cap_en;
      o.socket = longint'(glob[d].socket_limit);
      o.plat = longint'(plat[d]);
      o.s = min2(o.socket, o.plat);
      o.regs = regs[d];
      o.die_limit = longint'(die_limit[d]);
      o.cut = cut[d];
      o.busy = busy[d];
      o.done = done[d];
      o.cut_done = cut_done[d];
      o.claim_guar = longint'(claim_guar[d]);
      o.claim_total = longint'(claim_total[d]);
      o.tx = tx_req[d];
      o.ready = tx_rsp[d].ready;
      o.rx = rx[d];
      o.status = status[d];
      o.evt = evt[d];
      o.remaining = (count == 0) ? period_len[d] : period_len[d] - count;
      o.cut_ok = alloc[d].cut_ok;
      o.cut_taken = 1'b0;
      o.after_reset = rst_n[d] && !prev[d].rst_n;
    end
  endfunction

  // Print the pins of both dies in the cycles asked for with +trace_from= and +trace_to=
  function automatic void trace();
    for (int d = 0; d < 2; d++) begin
      die_obs o;
      o = obs[d];
      $display("trace %0d die %0d: rst %0d role %0d cap %0d per %0d S %0d lim %0d cut %0d busy %0d done %0d cdone %0d | tx %0d rdy %0d k%0d t%0d v%0d | rx %0d/%0d k%0d t%0d v%0d g%0d d%0d | R %0d pv %0d out %0d g %0d t%0d hold %0d | ri %0d | evt %b",
               now, d, o.rst_n, o.regs.role, o.cap_en, o.period, o.s, o.die_limit, o.cut, o.busy,
               o.done, o.cut_done, o.tx.valid, o.ready, o.tx.msg.kind, o.tx.msg.tag,
               o.tx.msg.value, o.rx.link_up, o.rx.valid, o.rx.msg.kind, o.rx.msg.tag,
               o.rx.msg.value, o.rx.msg.guar, o.rx.msg.demand, o.status.reservation,
               o.status.peer_valid, o.status.grant_outstanding, o.status.grant,
               o.status.grant_tag, o.status.holding, o.regs.resend_interval, o.evt);
    end
  endfunction

  // Checks and models of cycle now
  function automatic void step();
    if (now >= trace_from && now <= trace_to) trace();
    for (int d = 0; d < 2; d++) begin
      alloc[d].step(obs[d]);
      obs[d].cut_taken = alloc[d].cut_taken;
    end

    // Sideband adapter
    if (mode == ModeLinked) begin
      if (!link_up()) begin
        if (to_die[0].msgs.size() != 0 || to_die[1].msgs.size() != 0) begin
          cov.hit(CovMsgFlushed);
          cov.hit(CovDownTransfer);
        end
        to_die[0].flush();
        to_die[1].flush();
      end else begin
        for (int d = 0; d < 2; d++) begin
          if (rx[d].valid) to_die[d].pop();
          if (obs[d].sent()) begin
            if (!to_die[1-d].push(obs[d].tx.msg, now, drop_next[d])) begin
              safety.disturb();
              pchk[0].disturb();
              pchk[1].disturb();
              cov.hit(CovMsgLost);
            end
            drop_next[d] = 1'b0;
          end
        end
      end
    end

    for (int d = 0; d < 2; d++) begin
      pchk[d].step(obs[d], prev[d]);
      schk[d].step(obs[d], prev[d]);
      check_common(d);
    end
    if (mode == ModeLinked)
      safety.step(obs[pri], prev[pri], obs[sec], prev[sec], flight_sent[pri],
                  max2(to_die[sec].max_value(), rx[sec].valid ? longint'(rx[sec].msg.value) : 0));

    for (int d = 0; d < 2; d++) begin
      mgmt[d].clock(obs[d].period);
      prev[d].copy(obs[d]);
    end
    if (die_rst[0] || die_rst[1]) since_reset = 0;
    else since_reset++;
    for (int d = 0; d < 2; d++) script_rx[d].valid = 1'b0;
    now++;
    tally.cycles = longint'(now);
    if (now > max_cycles) begin
      tally.fail($sformatf("run stopped after %0d cycles in %s", now, test_name));
      tally.finish();
    end
  endfunction

  // Reset, standalone and link rules every role keeps
  function automatic void check_common(int d);
    die_obs o;
    o = obs[d];
    tally.checks++;
    if (!o.rst_n) begin
      if (o.tx.valid) tally.fail($sformatf("die %0d: tx valid in reset", d));
      return;
    end
    if (o.tx.valid && !o.link()) tally.fail($sformatf("die %0d: tx valid with link-up low", d));
    if (o.regs.role == RoleStandalone && prev[d].regs.role == RoleStandalone) begin
      d2d_status_t want;
      want = '0;
      want.link_up = o.link();
      tally.checks += 5;
      if (o.status != want)
        tally.fail($sformatf("die %0d: standalone status %p, expected all 0 but link-up %0d", d,
                             o.status, want.link_up));
      if (o.die_limit != PwrOnes)
        tally.fail($sformatf("die %0d: standalone die limit %0h, expected all ones", d,
                             o.die_limit));
      if (o.tx.valid) tally.fail($sformatf("die %0d: standalone die offers a message", d));
      if (o.cut) tally.fail($sformatf("die %0d: standalone die requests a cut", d));
      if (o.evt != '0) tally.fail($sformatf("die %0d: standalone die raises event %b", d, o.evt));
      if (o.rx.valid && o.rx.link_up) begin
        cov.hit(CovMsgIgnoredStandalone);
        if (o.after_reset) cov.hit(CovMsgAfterReset);
      end
      if (o.period) cov.hit(CovRoleStandalone, d);
    end
  endfunction

  // Drive, sample and check every cycle in one process, so that the directed
  // tasks, which Verilator inlines at every call, stay small
  event stepped;

  always @(negedge clk) begin
    if (random_on) random_env();
    drive();
    #0.5;
    sample();
    step();
    ->stepped;
  end

  task automatic cycle();
    @(stepped);
  endtask

  task automatic run(int n);
    repeat (n) cycle();
  endtask

  // Management
  function automatic void set_claims(int d, longint guar, longint total);
    alloc[d].guar_next = guar;
    alloc[d].total_next = total;
  endfunction

  function automatic void write_role(int d, int role);
    mgmt[d].pend_next.role = role_e'(role);
  endfunction

  function automatic void program_defaults(int d);
    mgmt[d].pend_next.peer_reserve = pwr_t'(PwrOnes);
    mgmt[d].pend_next.uncapped_draw = pwr_t'(PwrOnes);
    mgmt[d].pend_next.grant_step = pwr_t'(Watt);
    mgmt[d].pend_next.resend_interval = time_t'(1500);
    mgmt[d].pend_next.silent_count = silent_count_t'(4);
    mgmt[d].pend_next.weight_primary = 8'd1;
    mgmt[d].pend_next.weight_secondary = 8'd1;
  endfunction

  // Start a directed test with a budget of periods of the slower die
  task automatic begin_test(string name, int periods);
    test_name = name;
    deadline = now + longint'(periods) * longint'(max_period()) + 20000;
    stalled = 1'b0;
    $display("directed: %s, from cycle %0d", name, now);
    $fflush();
  endtask

  function automatic void note(string what);
    $display("directed:   %s, cycle %0d", what, now);
  endfunction

  task automatic end_test();
    $display("directed: %s done at cycle %0d, %0d checks, %0d errors", test_name, now,
             tally.checks, tally.errors);
    $fflush();
  endtask

  function automatic int max_period();
    return (period_len[0] > period_len[1]) ? period_len[0] : period_len[1];
  endfunction

  // Fail the test once when its budget is used up, so that its waits end
  function automatic bit late();
    if (now <= deadline) return 1'b0;
    if (!stalled) tally.fail($sformatf("%s: stalled, cycle budget used up", test_name));
    stalled = 1'b1;
    return 1'b1;
  endfunction

  task automatic wait_strobe(int d);
    do cycle(); while (!obs[d].period && !late());
  endtask

  task automatic wait_done(int d);
    do cycle(); while (!obs[d].done && !late());
  endtask

  task automatic reset_die(int d, int hold);
    cov.hit(mgmt[d].act.role == RolePrimary ? CovResetPrimary : CovResetSecondary);
    die_rst[d] = 1'b1;
    mgmt[d].reset();
    mgmt[d].socket_next = mgmt[d].socket_act;
    mgmt[d].socket_pend = mgmt[d].socket_act;
    run(hold);
    die_rst[d] = 1'b0;
  endtask

  // Bring a die to a role with capping on, the way management must
  task automatic bring_up(int d, int role);
    prepare_role(d, role);
    enable_after_strobe(d);
  endtask

  function automatic void prepare_role(int d, int role);
    mgmt[d].cap_en = 1'b0;
    program_defaults(d);
    write_role(d, role);
  endfunction

  task automatic enable_after_strobe(int d);
    run(2);
    wait_strobe(d);
    run(3);
    mgmt[d].cap_en = 1'b1;
  endtask

  task automatic bring_up_both(int role_a, int role_b);
    fork
      bring_up(DieA, role_a);
    join_none
    bring_up(DieB, role_b);
    wait fork;
  endtask

  // Reset both dies and join them with the given primary
  task automatic start_linked(int primary, int latency_min, int latency_max);
    mode = ModeLinked;
    pri = primary;
    sec = 1 - primary;
    safety.bind_dies(pchk[pri], schk[sec], alloc[pri], alloc[sec]);
    for (int d = 0; d < 2; d++) begin
      to_die[d].lat_min = latency_min;
      to_die[d].lat_max = latency_max;
      to_die[d].drop_per_mille = 0;
      ready_per_mille[d] = 1000;
      pchk[d].need_check = 1'b1;
      pchk[d].wrong_kind_ok = 1'b0;
      schk[d].wrong_kind_ok = 1'b0;
    end
    link_forced_down = 1'b0;
    die_rst[0] = 1'b1;
    die_rst[1] = 1'b1;
    mgmt[0].reset();
    mgmt[1].reset();
    run(3);
    die_rst[0] = 1'b0;
    die_rst[1] = 1'b0;
    if (primary == DieA) bring_up_both(RolePrimary, RoleSecondary);
    else bring_up_both(RoleSecondary, RolePrimary);
  endtask

  // One die against a scripted peer, the other held in reset
  task automatic start_script(int d, int role);
    mode = (d == DieA) ? ModeScriptA : ModeScriptB;
    for (int k = 0; k < 2; k++) begin
      script_rx[k] = '0;
      script_ready[k] = 1'b1;
      script_link[k] = 1'b0;
      pchk[k].need_check = 1'b0;
    end
    die_rst[0] = 1'b1;
    die_rst[1] = 1'b1;
    mgmt[0].reset();
    mgmt[1].reset();
    run(3);
    die_rst[d] = 1'b0;
    script_link[d] = 1'b1;
    bring_up(d, role);
  endtask

  task automatic send_report(int d, int tag, longint hold, longint guar, longint demand);
    script_rx[d].valid = 1'b1;
    script_rx[d].msg.kind = MsgReport;
    script_rx[d].msg.tag = d2d_tag_t'(tag);
    script_rx[d].msg.value = pwr_t'(hold);
    script_rx[d].msg.guar = pwr_t'(guar);
    script_rx[d].msg.demand = pwr_t'(demand);
    cycle();
  endtask

  task automatic send_grant(int d, int tag, longint value);
    script_rx[d].valid = 1'b1;
    script_rx[d].msg = '0;
    script_rx[d].msg.kind = MsgGrant;
    script_rx[d].msg.tag = d2d_tag_t'(tag);
    script_rx[d].msg.value = pwr_t'(value);
    cycle();
  endtask

  // Wait for the primary to hold no grant and a settled R, up to a limit
  task automatic settle(int limit);
    int n;
    n = 0;
    while (n < limit && !late() && !(pchk[pri].flag && !pchk[pri].out_v && !pchk[pri].raise &&
                                     pchk[pri].need_since < 0 && safety.s_capped)) begin
      cycle();
      n++;
    end
    run(2 * period_len[pri]);
  endtask

  function automatic void expect_true(bit condition, string what);
    tally.checks++;
    if (!condition) tally.fail(what);
  endfunction

  task automatic wait_grant(int d, int limit, output bit seen);
    longint grants;
    grants = pchk[d].grants;
    seen = 1'b0;
    for (int n = 0; n < limit && !seen; n++) begin
      cycle();
      seen = pchk[d].grants != grants;
    end
  endtask

  // Directed cases

  task automatic test_standalone();
    begin_test("standalone dies ignore the port and send nothing", 4);
    start_script(DieA, RoleStandalone);
    send_report(DieA, 1, 10 * Watt, 5 * Watt, 6 * Watt);
    send_grant(DieA, 2, 10 * Watt);
    run(200);
    expect_true(obs[DieA].die_limit == PwrOnes, "standalone die limit is not all ones");
    mode = ModeLinked;
    die_rst[DieB] = 1'b0;
    link_forced_down = 1'b0;
    run(period_len[DieB] + 100);
    link_forced_down = 1'b1;
    run(20);
    link_forced_down = 1'b0;
    run(100);
    end_test();
  endtask

  // S falls from 100 W to 60 W one cycle after a primary boundary, with R at 70 W and both
  // guaranteed claims at 25 W. The lower grant leaves at once and the secondary cuts.
  task automatic test_fall_after_boundary();
    longint fall;
    longint bound;
    bit     seen;
    begin_test("S falls one cycle after a primary boundary", 20);
    start_linked(DieA, 3, 8);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 25 * Watt, 30 * Watt);
    set_claims(sec, 25 * Watt, 75 * Watt);
    settle(6 * period_len[pri]);
    expect_true(pchk[pri].r == 70 * Watt, $sformatf("fall: R settled at %s, expected 70 W",
                                                     watts(pchk[pri].r)));
    wait_strobe(pri);
    plat_value[pri] = 60 * Watt;
    cycle();
    fall = now - 1;
    wait_grant(pri, SplitWindow, seen);
    expect_true(seen && pchk[pri].out_val == 30 * Watt,
                $sformatf("fall: no grant of 30 W within %0d cycles of the fall (grant %s)",
                          SplitWindow, watts(pchk[pri].out_val)));

    // Cut, report, then the primary's next boundary and publish
    bound = period_len[pri] + period_len[sec] + 2 * AllocMax + 2 * SplitWindow + 20;
    while (safety.fall_open && now - fall < bound && !late()) cycle();
    expect_true(!safety.fall_open, $sformatf("fall: window open %0d cycles after the fall",
                                             now - fall));
    wait_done(pri);
    expect_true(alloc[pri].limit_pub >= 25 * Watt,
                $sformatf("fall: primary limit %s below its guarantee after the fall",
                          watts(alloc[pri].limit_pub)));
    run(period_len[pri]);
    end_test();
  endtask

  // An uncapped secondary reports its draw bound, and link-down raises R to the peer
  // reservation
  task automatic test_uncapped_and_link_down();
    longint fall;
    begin_test("uncapped secondary and link-down", 40);
    start_linked(DieA, 3, 8);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(60 * Watt);
    mgmt[pri].pend_next.peer_reserve = pwr_t'(100 * Watt);
    set_claims(pri, 25 * Watt, 60 * Watt);
    set_claims(sec, 25 * Watt, 60 * Watt);
    wait_strobe(pri);
    settle(6 * period_len[pri]);
    expect_true(pchk[pri].r == 50 * Watt, $sformatf("uncapped: R settled at %s, expected 50 W",
                                                     watts(pchk[pri].r)));

    // Capping off on the secondary: its report raises R at once
    mgmt[sec].cap_en = 1'b0;
    fall = now;
    run(2 * SplitWindow);
    expect_true(pchk[pri].r >= 60 * Watt, $sformatf(
                "uncapped: R %s below the uncapped draw 60 W after the disable report",
                watts(pchk[pri].r)));
    while (safety.uncap_open && now - fall < period_len[pri] + AllocMax + 2 * SplitWindow &&
           !late())
      cycle();
    expect_true(!safety.uncap_open, "uncapped: window still open after one period");
    wait_done(pri);
    expect_true(alloc[pri].limit_pub <= 40 * Watt, $sformatf(
                "uncapped: primary limit %s with the secondary uncapped at 60 W of 100 W",
                watts(alloc[pri].limit_pub)));
    mgmt[sec].cap_en = 1'b1;
    settle(6 * period_len[pri]);

    // Link-down
    link_forced_down = 1'b1;
    cycle();
    cycle();
    expect_true(longint'(status[pri].reservation) >= 100 * Watt,
                "uncapped: R below the peer reservation after link-down");
    run(500);
    link_forced_down = 1'b0;
    settle(6 * period_len[pri]);

    // The secondary's reset: reports the uncapped draw until it caps again
    reset_die(sec, 5);
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(60 * Watt);
    bring_up(sec, RoleSecondary);
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(60 * Watt);
    settle(8 * period_len[pri]);
    end_test();
  endtask

  // No grant after a primary reset until a report, and a grant at or below R replaces an
  // outstanding lower one
  task automatic test_primary_reset_and_replace();
    bit     seen;
    longint grants;
    begin_test("primary reset and replacement of a lower grant", 12);
    start_script(DieA, RolePrimary);
    plat_value[DieA] = 100 * Watt;
    set_claims(DieA, 25 * Watt, 60 * Watt);
    grants = pchk[DieA].grants;
    run(2 * period_len[DieA]);
    expect_true(pchk[DieA].grants == grants && !pchk[DieA].flag, "replace: grant before any report");
    expect_true(obs[DieA].die_limit == 0, "replace: primary not at S minus the peer reserve");
    send_report(DieA, 2, 50 * Watt, 25 * Watt, 60 * Watt);
    run(SplitWindow);
    expect_true(pchk[DieA].r == 50 * Watt && pchk[DieA].flag, "replace: first report did not set R");
    expect_true(pchk[DieA].grants == grants, "replace: grant with the split at R");
    wait_done(DieA);
    run(10);

    // Lower grant, not acknowledged
    send_report(DieA, 2, 50 * Watt, 25 * Watt, 30 * Watt);
    wait_grant(DieA, SplitWindow, seen);
    expect_true(seen && pchk[DieA].out_val == 35 * Watt && pchk[DieA].out_tag == 3,
                $sformatf("replace: lower grant %s tag %0d, expected 35 W tag 3",
                          watts(pchk[DieA].out_val), pchk[DieA].out_tag));

    // A higher split at or below R replaces it at once
    send_report(DieA, 2, 50 * Watt, 25 * Watt, 45 * Watt);
    wait_grant(DieA, SplitWindow, seen);
    expect_true(seen && pchk[DieA].out_val == 45 * Watt,
                $sformatf("replace: grant %s did not replace the lower one with 45 W",
                          watts(pchk[DieA].out_val)));
    expect_true(pchk[DieA].r == 50 * Watt, "replace: R moved on a report that acknowledged nothing");
    send_report(DieA, pchk[DieA].out_tag, 45 * Watt, 25 * Watt, 45 * Watt);
    run(100);
    expect_true(!pchk[DieA].out_v && pchk[DieA].r == 45 * Watt, "replace: acknowledgement not taken");
    end_test();
  endtask

  // The secondary reports when its role becomes active and when its capping is enabled
  task automatic test_secondary_back();
    longint reports;
    longint active_at;
    begin_test("secondary back from standalone", 30);
    start_linked(DieA, 3, 8);
    plat_value[pri] = 80 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 20 * Watt, 50 * Watt);
    set_claims(sec, 20 * Watt, 50 * Watt);
    settle(6 * period_len[pri]);
    mgmt[sec].cap_en = 1'b0;
    run(20);
    write_role(sec, RoleStandalone);
    wait_strobe(sec);
    run(period_len[sec] / 2);

    // Role activation
    program_defaults(sec);
    write_role(sec, RoleSecondary);
    reports = schk[sec].reports;
    wait_strobe(sec);
    active_at = now;
    run(20);
    expect_true(schk[sec].reports > reports, $sformatf(
                "secondary back: no report within 20 cycles of the role activation at cycle %0d",
                active_at));

    // Capping enable
    reports = schk[sec].reports;
    mgmt[sec].cap_en = 1'b1;
    run(20);
    expect_true(schk[sec].reports > reports, "secondary back: no report at the capping enable");
    settle(6 * period_len[pri]);
    end_test();
  endtask

  // Split corners: weights 0, S = 0, guarantees above S
  task automatic test_split_corners();
    begin_test("weights 0, S = 0, guarantees above S", 60);
    start_linked(DieA, 3, 8);
    plat_value[pri] = 90 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 10 * Watt, 70 * Watt);
    set_claims(sec, 15 * Watt, 60 * Watt);
    mgmt[pri].pend_next.weight_primary = 8'd0;
    mgmt[pri].pend_next.weight_secondary = 8'd0;
    settle(6 * period_len[pri]);
    set_claims(sec, 15 * Watt, 15 * Watt);
    set_claims(pri, 10 * Watt, 10 * Watt);
    settle(6 * period_len[pri]);
    mgmt[pri].pend_next.weight_primary = 8'd3;
    mgmt[pri].pend_next.weight_secondary = 8'd0;
    set_claims(sec, 15 * Watt, 60 * Watt);
    settle(6 * period_len[pri]);
    mgmt[pri].pend_next.weight_primary = 8'd0;
    mgmt[pri].pend_next.weight_secondary = 8'd2;
    set_claims(pri, 10 * Watt, 70 * Watt);
    settle(6 * period_len[pri]);
    mgmt[pri].pend_next.weight_primary = 8'd1;
    mgmt[pri].pend_next.weight_secondary = 8'd3;
    settle(4 * period_len[pri]);

    // A secondary demanding less than its guarantee still shares what both demands leave
    note("secondary demand below its guarantee");
    mgmt[pri].pend_next.weight_primary = 8'd1;
    mgmt[pri].pend_next.weight_secondary = 8'd1;
    plat_value[pri] = 100 * Watt;
    set_claims(pri, 20 * Watt, 40 * Watt);
    set_claims(sec, 10 * Watt, 5 * Watt);
    settle(6 * period_len[pri]);
    expect_true(pchk[pri].r >= 34 * Watt && pchk[pri].r <= 36 * Watt, $sformatf(
                "demand below guarantee: R settled at %s, expected the split of 35 W",
                watts(pchk[pri].r)));

    // S = 0
    note("S = 0");
    plat_value[pri] = 0;
    settle(6 * period_len[pri]);
    expect_true(pchk[pri].r == 0 && alloc[pri].limit_pub == 0,
                $sformatf("S = 0: R %s, primary limit %s", watts(pchk[pri].r),
                          watts(alloc[pri].limit_pub)));

    // Guarantees above S
    note("guarantees above S");
    plat_value[pri] = 100 * Watt;
    set_claims(pri, 60 * Watt, 80 * Watt);
    set_claims(sec, 60 * Watt, 80 * Watt);
    settle(6 * period_len[pri]);
    expect_true(status[pri].oversub, "guarantees above S: oversubscription status not set");
    expect_true(cov.count(CovOversub) != 0, "guarantees above S: no oversubscription event");
    set_claims(pri, 20 * Watt, 30 * Watt);
    set_claims(sec, 20 * Watt, 30 * Watt);
    settle(6 * period_len[pri]);
    expect_true(!status[pri].oversub, "oversubscription status stays set with the claims fitting");
    end_test();
  endtask

  // Resets of either die alone: scripted with a message in the first cycle after the reset,
  // and linked in mid-traffic
  task automatic test_resets();
    bit     seen;
    longint reports;
    begin_test("resets of either die, in mid-traffic and with a message right after", 60);

    // Primary with a grant outstanding, a report during the reset and one right after it
    start_script(DieA, RolePrimary);
    plat_value[DieA] = 100 * Watt;
    set_claims(DieA, 20 * Watt, 40 * Watt);
    wait_done(DieA);
    send_report(DieA, 1, 50 * Watt, 10 * Watt, 20 * Watt);
    wait_grant(DieA, SplitWindow, seen);
    expect_true(seen, "reset: no grant before the primary's reset");
    cov.hit(CovResetPrimary);
    die_rst[DieA] = 1'b1;
    mgmt[DieA].reset();
    cycle();
    send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, 20 * Watt);
    run(3);
    die_rst[DieA] = 1'b0;
    send_report(DieA, 2, 30 * Watt, 10 * Watt, 20 * Watt);
    run(20);
    expect_true(!tx_req[DieA].valid && !status[DieA].peer_valid && !status[DieA].grant_outstanding,
                "reset: primary took a report in the first cycle after its reset");
    prepare_role(DieA, RolePrimary);
    mgmt[DieA].pend_next.peer_reserve = pwr_t'(30 * Watt);
    enable_after_strobe(DieA);
    wait_strobe(DieA);
    expect_true(obs[DieA].die_limit == 70 * Watt, $sformatf(
                "reset: die limit %s after the primary's reset, expected S - peer reserve = 70 W",
                watts(obs[DieA].die_limit)));
    send_report(DieA, 2, 20 * Watt, 10 * Watt, 60 * Watt);
    wait_grant(DieA, period_len[DieA] + AllocMax + SplitWindow, seen);
    expect_true(seen && pchk[DieA].out_tag == 3, $sformatf(
                "reset: first grant after the reset has tag %0d, expected 3", pchk[DieA].out_tag));

    // Secondary with a grant taken, a grant during the reset and one right after it
    start_script(DieB, RoleSecondary);
    plat_value[DieB] = 200 * Watt;
    set_claims(DieB, 10 * Watt, 30 * Watt);
    send_grant(DieB, 1, 60 * Watt);
    wait_done(DieB);
    run(10);
    cov.hit(CovResetSecondary);
    die_rst[DieB] = 1'b1;
    mgmt[DieB].reset();
    cycle();
    send_grant(DieB, 2, 40 * Watt);
    run(3);
    die_rst[DieB] = 1'b0;
    send_grant(DieB, 3, 20 * Watt);
    run(20);
    expect_true(!tx_req[DieB].valid && status[DieB].grant == 0 && status[DieB].grant_tag == 0,
                "reset: secondary took a grant in the first cycle after its reset");
    reports = schk[DieB].reports;
    prepare_role(DieB, RoleSecondary);
    mgmt[DieB].pend_next.uncapped_draw = pwr_t'(45 * Watt);
    enable_after_strobe(DieB);
    wait_done(DieB);
    run(50);
    expect_true(schk[DieB].latest_val == 0 && schk[DieB].reports > reports,
                "reset: secondary did not report after its reset");

    // Linked dies, each reset alone in mid-traffic
    start_linked(DieA, 5, 30);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 20 * Watt, 60 * Watt);
    set_claims(sec, 20 * Watt, 60 * Watt);
    settle(6 * period_len[pri]);
    set_claims(sec, 20 * Watt, 30 * Watt);
    wait_done(sec);
    while (!pchk[pri].out_v && !late()) cycle();
    reset_die(pri, 4);
    bring_up(pri, RolePrimary);
    settle(6 * period_len[pri]);
    set_claims(sec, 20 * Watt, 70 * Watt);
    wait_done(sec);
    run(20);
    reset_die(sec, 4);
    bring_up(sec, RoleSecondary);
    settle(6 * period_len[pri]);
    end_test();
  endtask

  // Protocol model counterexamples 1, 2, 6, 7 and 10: falls and capping changes against
  // allocations and raises
  task automatic test_model_falls();
    bit     seen;
    longint fall;
    begin_test("protocol model counterexamples 1, 2, 6, 7 and 10", 60);
    start_linked(DieA, 3, 12);
    plat_value[pri] = 120 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 20 * Watt, 40 * Watt);
    set_claims(sec, 20 * Watt, 40 * Watt);
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(70 * Watt);
    settle(6 * period_len[pri]);

    // 1: S falls while the primary's allocation runs; the next boundary reads the new S
    wait_strobe(pri);
    run(40);
    expect_true(alloc[pri].running, "case 1: primary allocation not running at the fall");
    plat_value[pri] = 90 * Watt;
    fall = now;
    wait_strobe(pri);
    expect_true(longint'(obs[pri].die_limit) <= 90 * Watt - pchk[pri].r, $sformatf(
                "case 1: boundary after the fall reads %s, above the new S - R",
                watts(obs[pri].die_limit)));
    settle(6 * period_len[pri]);

    // 2: capping disabled on the secondary while the primary's allocation runs
    wait_strobe(pri);
    run(30);
    mgmt[sec].cap_en = 1'b0;
    run(2 * SplitWindow);
    expect_true(pchk[pri].r >= 70 * Watt, "case 2: R below the uncapped draw after the disable");
    wait_strobe(pri);
    expect_true(longint'(obs[pri].die_limit) <= 120 * Watt - 70 * Watt, $sformatf(
                "case 2: boundary after the disable reads %s with the secondary uncapped at 70 W",
                watts(obs[pri].die_limit)));
    run(period_len[pri]);
    mgmt[sec].cap_en = 1'b1;
    settle(6 * period_len[pri]);

    // 6 and 7: a raise waits for a publish and S falls below it before the publish
    set_claims(sec, 20 * Watt, 90 * Watt);
    wait_done(sec);
    while (!pchk[pri].raise && !pchk[pri].out_v && !late()) cycle();
    expect_true(pchk[pri].raise, "case 6: no raise pending after the secondary's demand rose");
    run(20);
    plat_value[pri] = 60 * Watt;
    settle(8 * period_len[pri]);

    // 10: the raise stays pending until its grant leaves
    plat_value[pri] = 120 * Watt;
    wait_grant(pri, 2 * period_len[pri] + AllocMax + 2 * SplitWindow, seen);
    expect_true(seen, "case 10: raised split never granted");
    settle(6 * period_len[pri]);
    end_test();
  endtask

  // Protocol model counterexamples 3 and 9: a stale report after a capping disable, and a
  // lost report while capping is disabled
  task automatic test_model_reports();
    longint up_at;
    begin_test("protocol model counterexamples 3 and 9", 40);
    start_linked(DieA, 250, 300);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(70 * Watt);
    set_claims(pri, 10 * Watt, 20 * Watt);
    set_claims(sec, 10 * Watt, 20 * Watt);
    settle(6 * period_len[pri]);

    // 3: the publish report is still in flight when capping is disabled
    wait_done(sec);
    run(5);
    mgmt[sec].cap_en = 1'b0;
    run(700);
    expect_true(pchk[pri].r >= 70 * Watt, $sformatf(
                "case 3: R %s below the uncapped draw after the disable report", watts(pchk[pri].r)));
    run(2 * period_len[pri]);
    expect_true(pchk[pri].r >= 70 * Watt, "case 3: stale report left R below the uncapped draw");

    // 9: the link-up report is lost while capping is disabled; a boundary report follows
    for (int d = 0; d < 2; d++) begin
      to_die[d].lat_min = 3;
      to_die[d].lat_max = 8;
    end
    link_forced_down = 1'b1;
    run(50);
    drop_next[sec] = 1'b1;
    link_forced_down = 1'b0;
    up_at = now;
    while (!pchk[pri].flag && now - up_at < period_len[sec] + 100 && !late()) cycle();
    expect_true(pchk[pri].flag, $sformatf(
                "case 9: no peer claims %0d cycles after a lost link-up report", now - up_at));
    expect_true(cov.count(CovMsgLost) != 0, "case 9: the link-up report was not lost");
    mgmt[sec].cap_en = 1'b1;
    settle(6 * period_len[pri]);
    end_test();
  endtask

  // Protocol model counterexamples 11, 5, 8 and 4 against a scripted secondary
  task automatic test_model_scripted();
    bit     seen;
    int     t1;
    longint r_before;
    begin_test("protocol model counterexamples 4, 5, 8 and 11 on a scripted secondary", 40);
    start_script(DieA, RolePrimary);
    plat_value[DieA] = 100 * Watt;
    set_claims(DieA, 20 * Watt, 200 * Watt);
    mgmt[DieA].pend_next.grant_step = '0;
    wait_done(DieA);
    wait_done(DieA);

    // 11: an allocation reads R = 0, then a raise to 45 W waits for a publish
    send_report(DieA, 0, 0, 0, 0);
    run(SplitWindow);
    expect_true(pchk[DieA].flag && pchk[DieA].r == 0 && !pchk[DieA].out_v,
                "case 11: first report with a zero split did not leave R at 0");
    wait_strobe(DieA);
    wait_done(DieA);

    // Leave too little room for a cut, so that the raise waits for the boundary
    while (obs[DieA].remaining > CutGuard - SplitWindow - 100 && !late()) cycle();
    send_report(DieA, 0, 0, 10 * Watt, 50 * Watt);
    run(SplitWindow);
    expect_true(pchk[DieA].raise && pchk[DieA].r == 45 * Watt, $sformatf(
                "case 11: R %s, expected a raise to 45 W", watts(pchk[DieA].r)));
    expect_true(!pchk[DieA].out_v, "case 11: raising grant before a publish from the raised R");

    // 5: the boundary reads 45 W, then a report lowers R just before the publish
    wait_strobe(DieA);
    while (alloc[DieA].running && alloc[DieA].finish - now > 3 && !late()) cycle();
    send_report(DieA, 0, 5 * Watt, 10 * Watt, 50 * Watt);
    wait_grant(DieA, period_len[DieA] + AllocMax + SplitWindow, seen);
    expect_true(seen && pchk[DieA].out_val == 45 * Watt, $sformatf(
                "case 5: raised split never granted (grant %s)", watts(pchk[DieA].out_val)));
    send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, 50 * Watt);
    run(SplitWindow);
    expect_true(!pchk[DieA].out_v && pchk[DieA].r == 45 * Watt, "case 5: acknowledgement not taken");

    // 8: three lower grants through falls of S; the fourth would take the report's tag
    t1 = pchk[DieA].rtag;
    for (int k = 0; k < 3; k++) begin
      plat_value[DieA] = plat_value[DieA] - 8 * Watt;
      wait_grant(DieA, SplitWindow, seen);
      expect_true(seen && pchk[DieA].out_tag == (t1 + k + 1) % 4, $sformatf(
                  "case 8: lowering grant %0d not sent with tag %0d", k + 1, (t1 + k + 1) % 4));
      run(20);
    end
    plat_value[DieA] = plat_value[DieA] - 8 * Watt;
    wait_grant(DieA, 2 * SplitWindow, seen);
    expect_true(!seen, "case 8: fourth grant reused the tag of the latest report");

    // 4: a report naming an older grant with a lower holding leaves R where it is
    r_before = pchk[DieA].r;
    send_report(DieA, (t1 + 1) % 4, 0, 10 * Watt, 50 * Watt);
    run(3);
    expect_true(pchk[DieA].r == r_before && longint'(status[DieA].reservation) == r_before,
                "case 4: a report of an older grant lowered R");
    wait_grant(DieA, SplitWindow, seen);
    expect_true(seen && pchk[DieA].out_tag == t1,
                "case 8: held grant not sent after a report with another tag");
    send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, 50 * Watt);
    run(period_len[DieA]);
    end_test();
  endtask

  // Measure the cycles from a report to the grant it gives
  task automatic measure_split(output int latency);
    longint sent;
    bit     seen;
    send_report(DieA, pchk[DieA].out_v ? (pchk[DieA].out_tag + 3) % 4 : pchk[DieA].rtag,
                pchk[DieA].r, 10 * Watt, (pchk[DieA].out_val < 30 * Watt) ? 60 * Watt : 12 * Watt);
    sent = now - 1;
    wait_grant(DieA, SplitWindow, seen);
    latency = seen ? int'(pchk[DieA].grant_cycle - sent) : -1;
  endtask

  task automatic wait_resend(int d);
    do cycle(); while (!obs[d].evt.resend && !late());
  endtask

  // Collisions on the primary against a scripted secondary
  task automatic test_primary_collisions();
    int     latency;
    longint due;
    begin_test("primary collisions on a scripted secondary", 30);
    start_script(DieA, RolePrimary);
    plat_value[DieA] = 100 * Watt;
    set_claims(DieA, 20 * Watt, 40 * Watt);
    mgmt[DieA].pend_next.grant_step = '0;
    mgmt[DieA].pend_next.resend_interval = time_t'(400);
    mgmt[DieA].pend_next.silent_count = silent_count_t'(3);
    wait_done(DieA);
    send_report(DieA, 0, 60 * Watt, 10 * Watt, 20 * Watt);
    wait_done(DieA);
    run(SplitWindow);
    measure_split(latency);
    $display("directed: report to grant %0d cycles", latency);
    expect_true(latency > 0, "no grant after a report that changes the split");
    if (latency <= 0) begin
      end_test();
      return;
    end

    // Resends without reports reach the silent count
    run(4 * 400 + 50);
    expect_true(cov.count(CovSilent) != 0, "no silent-peer event after 4 resends");

    // An acknowledgement in the cycle of a resend drops it
    wait_resend(DieA);
    run(400 - 1);
    send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, 20 * Watt);
    expect_true(!obs[DieA].evt.resend && !pchk[DieA].out_v,
                "acknowledgement in the resend cycle did not drop the resend");
    run(50);
    expect_true(!obs[DieA].tx.valid, "grant offered after its acknowledgement");

    // Another report in the cycle of a resend lets it go out
    measure_split(latency);
    wait_resend(DieA);
    run(400 - 1);
    send_report(DieA, pchk[DieA].rtag, pchk[DieA].r, 10 * Watt, obs[DieA].rx.msg.demand);
    expect_true(obs[DieA].evt.resend, "report without acknowledgement dropped a due resend");
    run(10);

    // A new grant in the cycle of a resend restarts the timer
    wait_resend(DieA);
    due = now + 400 - 1;
    run(400 - latency - 1);
    plat_value[DieA] = plat_value[DieA] - 5 * Watt;
    while (now <= due + 2 && !late()) cycle();
    run(500);

    // A report in the cycle in which a split would queue its grant
    send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, 20 * Watt);
    run(SplitWindow);
    plat_value[DieA] = plat_value[DieA] - 5 * Watt;
    run(latency - 1);
    send_report(DieA, pchk[DieA].rtag, pchk[DieA].r, 10 * Watt, 22 * Watt);
    run(2 * SplitWindow);

    // A split finishing in the cycle of a primary publish
    while (!(alloc[DieA].running && !alloc[DieA].is_cut && alloc[DieA].finish - now > latency + 5)
           && !late())
      cycle();
    while (alloc[DieA].finish - now > latency && !late()) cycle();
    send_report(DieA, pchk[DieA].rtag, pchk[DieA].r, 10 * Watt, 35 * Watt);
    run(2 * SplitWindow);

    // Wrong kind, and messages with link-up low, are dropped
    pchk[DieA].wrong_kind_ok = 1'b1;
    send_grant(DieA, 1, 3 * Watt);
    pchk[DieA].wrong_kind_ok = 1'b0;
    script_link[DieA] = 1'b0;
    run(3);
    send_report(DieA, 1, 0, 0, 0);
    run(20);
    script_link[DieA] = 1'b1;
    run(SplitWindow);
    expect_true(!pchk[DieA].flag, "peer claims valid after link-down");
    send_report(DieA, 2, 40 * Watt, 10 * Watt, 20 * Watt);
    run(period_len[DieA]);
    end_test();
  endtask

  // Collisions on the secondary against a scripted primary
  task automatic test_secondary_collisions();
    longint cuts;
    longint reports;
    begin_test("secondary collisions on a scripted primary", 30);
    start_script(DieB, RoleSecondary);
    plat_value[DieB] = 200 * Watt;
    set_claims(DieB, 10 * Watt, 30 * Watt);
    send_grant(DieB, 1, 60 * Watt);
    wait_done(DieB);
    wait_done(DieB);

    // A lower grant in the cycle of a boundary is cut after the publish
    while (obs[DieB].remaining != 1 && !late()) cycle();
    cuts = schk[DieB].cuts;
    send_grant(DieB, 2, 40 * Watt);
    expect_true(obs[DieB].period, "grant not in the boundary cycle");
    wait_done(DieB);
    run(3);
    expect_true(schk[DieB].cuts == cuts + 1, "lower grant at a boundary not cut after the publish");
    run(1100);

    // A higher grant in the cycle of a boundary is taken at the next one
    while (obs[DieB].remaining != 1 && !late()) cycle();
    cuts = schk[DieB].cuts;
    send_grant(DieB, 3, 50 * Watt);
    wait_strobe(DieB);
    expect_true(schk[DieB].cuts == cuts, "higher grant cut");

    // A grant in the cycle of a publish, one report for both
    while (!(alloc[DieB].running && alloc[DieB].finish == now) && !late()) cycle();
    reports = schk[DieB].reports;
    send_grant(DieB, 0, 45 * Watt);
    expect_true(obs[DieB].done || obs[DieB].cut_done, "grant not in the publish cycle");
    run(30);
    expect_true(schk[DieB].reports == reports + 1, $sformatf(
                "%0d reports for a grant in the cycle of a publish", schk[DieB].reports - reports));
    run(1100);

    // A lower grant whose cut can first start with exactly 2,048 cycles left is cut then.
    // A cycle k cycles before the strobe has k cycles left, and a grant taken in cycle n can
    // start a cut in cycle n + 1 at the earliest.
    wait_room(DieB, CutGuard + 2, CutGuard + 2);
    cuts = schk[DieB].cuts;
    send_grant(DieB, 2, 42 * Watt);
    expect_true(obs[DieB].remaining == CutGuard + 1, "guard edge: grant not 2,049 cycles ahead");
    cycle();
    expect_true(obs[DieB].cut && obs[DieB].remaining == CutGuard && schk[DieB].cuts == cuts + 1,
                $sformatf("guard edge: no cut with exactly %0d cycles left", obs[DieB].remaining));
    while (alloc[DieB].running && !late()) cycle();
    expect_true(alloc[DieB].limit_pub == 42 * Watt, $sformatf(
                "guard edge: limit %s after the cut, expected 42 W", watts(alloc[DieB].limit_pub)));

    // Take a lower grant that could first be cut with 2,047 cycles left at the boundary
    wait_strobe(DieB);
    wait_done(DieB);
    wait_room(DieB, CutGuard + 1, CutGuard + 1);
    cuts = schk[DieB].cuts;
    send_grant(DieB, 3, 38 * Watt);
    cycle();
    expect_true(!obs[DieB].cut && obs[DieB].remaining == CutGuard - 1,
                "guard edge: cut with 2,047 cycles left");
    wait_strobe(DieB);
    expect_true(schk[DieB].cuts == cuts && obs[DieB].die_limit == 38 * Watt, $sformatf(
                "guard edge: %0d cuts, boundary reads %s, expected no cut and 38 W",
                schk[DieB].cuts - cuts, watts(obs[DieB].die_limit)));
    wait_done(DieB);

    // A lower grant too late in the period is taken by the boundary
    while (obs[DieB].remaining != CutGuard - 10 && !late()) cycle();
    cuts = schk[DieB].cuts;
    send_grant(DieB, 1, 30 * Watt);
    wait_strobe(DieB);
    expect_true(schk[DieB].cuts == cuts, "cut started with less than the guard left");

    // A repeated grant, and a higher grant cancelling a waiting cut
    wait_done(DieB);
    send_grant(DieB, 1, 30 * Watt);
    run(20);
    wait_strobe(DieB);
    run(3);
    send_grant(DieB, 2, 10 * Watt);
    send_grant(DieB, 3, 35 * Watt);
    wait_done(DieB);
    run(1200);

    // Wrong kind, and link-down during a cut
    schk[DieB].wrong_kind_ok = 1'b1;
    send_report(DieB, 1, 0, 0, 0);
    schk[DieB].wrong_kind_ok = 1'b0;
    wait_strobe(DieB);
    wait_done(DieB);
    send_grant(DieB, 0, 5 * Watt);
    while (!alloc[DieB].running && !late()) cycle();
    script_link[DieB] = 1'b0;
    while (alloc[DieB].running && !late()) cycle();
    run(30);
    script_link[DieB] = 1'b1;
    run(1200);

    // Capping off and on, with a grant while off
    mgmt[DieB].cap_en = 1'b0;
    run(100);
    send_grant(DieB, 1, 20 * Watt);
    wait_strobe(DieB);
    run(50);
    mgmt[DieB].cap_en = 1'b1;
    wait_done(DieB);
    wait_done(DieB);
    end_test();
  endtask

  // Link-down in each phase, on two linked dies
  task automatic test_link_phases();
    longint t;
    begin_test("link-down mid-transfer, during a cut and with a raise pending", 40);
    start_linked(DieA, 20, 40);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    set_claims(pri, 20 * Watt, 40 * Watt);
    set_claims(sec, 20 * Watt, 40 * Watt);
    settle(6 * period_len[pri]);

    note("grant held in the transmit buffer");
    ready_per_mille[pri] = 0;
    plat_value[pri] = 80 * Watt;
    while (!pchk[pri].out_v && !late()) cycle();
    run(5);
    link_forced_down = 1'b1;
    run(50);
    ready_per_mille[pri] = 1000;
    link_forced_down = 1'b0;
    settle(6 * period_len[pri]);

    note("grant in the adapter");
    plat_value[pri] = 70 * Watt;
    while (!pchk[pri].out_v && !late()) cycle();
    while (pchk[pri].tx_wait && !late()) cycle();
    run(5);
    link_forced_down = 1'b1;
    run(50);
    link_forced_down = 1'b0;
    settle(6 * period_len[pri]);

    // The link stays down past the publish of the cut
    note("cut running at a fall of S and at the link-down");
    // Skip the strobe cycle, which still shows the last period's publish and an idle allocator
    while (!(obs[sec].remaining > CutGuard + 1000 && obs[sec].cut_ok && !obs[sec].busy &&
             !obs[sec].period) && !late())
      cycle();
    plat_value[pri] = 60 * Watt;
    t = now;
    while (!(alloc[sec].running && alloc[sec].is_cut) && now - t < 1000 && !late()) cycle();
    expect_true(alloc[sec].running && alloc[sec].is_cut, "link phases: no cut after a fall of S");
    plat_value[pri] = 55 * Watt;
    run(10);
    link_forced_down = 1'b1;
    while (alloc[sec].running && !late()) cycle();
    run(20);
    link_forced_down = 1'b0;
    settle(6 * period_len[pri]);

    note("report waiting at the link-down");
    ready_per_mille[sec] = 0;
    wait_done(sec);
    run(3);
    link_forced_down = 1'b1;
    run(20);
    ready_per_mille[sec] = 1000;
    link_forced_down = 1'b0;
    settle(4 * period_len[pri]);

    note("raise pending");
    plat_value[pri] = 100 * Watt;
    set_claims(sec, 20 * Watt, 80 * Watt);
    while (!pchk[pri].raise && !late()) cycle();
    link_forced_down = 1'b1;
    run(100);
    link_forced_down = 1'b0;
    settle(6 * period_len[pri]);

    note("weight write in the cycle of a boundary");
    while (obs[pri].remaining != 1 && !late()) cycle();
    mgmt[pri].pend_next.weight_secondary = 8'd3;
    cycle();
    if (obs[pri].period) cov.hit(CovWeightWrite);
    settle(4 * period_len[pri]);
    end_test();
  endtask

  // Wait for the allocator to be idle after its boundary publish, with lo to hi cycles left
  task automatic wait_room(int d, int lo, int hi);
    while (!(!alloc[d].running && alloc[d].cut_ok && obs[d].remaining >= lo &&
             obs[d].remaining <= hi) && !late())
      cycle();
  endtask

  // Acknowledge the outstanding grant of the scripted secondary, then let the split settle
  task automatic ack_scripted(longint demand);
    if (pchk[DieA].out_v)
      send_report(DieA, pchk[DieA].out_tag, pchk[DieA].out_val, 10 * Watt, demand);
    run(SplitWindow);
  endtask

  // Acknowledge, then publish a boundary allocation that reads the settled R
  task automatic rest_scripted(longint demand);
    ack_scripted(demand);
    wait_strobe(DieA);
    wait_done(DieA);
  endtask

  // Cuts of the primary after a rise of R, on a scripted secondary and then on a linked one
  task automatic test_primary_cut();
    longint cuts;
    longint grants;
    longint rooms;
    longint start;
    longint strobe_at;
    longint latency;
    longint window;
    bit     seen;
    begin_test("cuts of the primary after a rise of R", 40);
    start_script(DieA, RolePrimary);
    plat_value[DieA] = 100 * Watt;
    set_claims(DieA, 20 * Watt, 40 * Watt);
    mgmt[DieA].pend_next.peer_reserve = pwr_t'(80 * Watt);
    wait_done(DieA);
    send_report(DieA, 0, 40 * Watt, 10 * Watt, 20 * Watt);
    wait_strobe(DieA);
    wait_done(DieA);
    run(SplitWindow);
    expect_true(pchk[DieA].r == 40 * Watt && !pchk[DieA].out_v,
                $sformatf("primary cut: R settled at %s, expected 40 W", watts(pchk[DieA].r)));

    // A rise while the boundary allocation runs is cut after its publish
    note("rise of R while a boundary allocation runs");
    wait_strobe(DieA);
    run(3);
    cuts = pchk[DieA].cuts;
    send_report(DieA, pchk[DieA].rtag, 50 * Watt, 10 * Watt, 20 * Watt);
    expect_true(alloc[DieA].running && pchk[DieA].cut_req,
                "primary cut: no request after R rose during the allocation");
    wait_done(DieA);
    start = obs[DieA].cycle;
    run(2);
    expect_true(pchk[DieA].cuts == cuts + 1 && pchk[DieA].cut_started - start <= 1, $sformatf(
                "primary cut: %0d cuts, the last in cycle %0d, for a publish in cycle %0d",
                pchk[DieA].cuts - cuts, pchk[DieA].cut_started, start));
    while (alloc[DieA].running && !late()) cycle();
    expect_true(alloc[DieA].limit_pub == 50 * Watt, $sformatf(
                "primary cut: limit %s after the cut, expected S 100 W - R 50 W",
                watts(alloc[DieA].limit_pub)));
    rest_scripted(20 * Watt);

    // A fall of R back to the R of the running allocation drops the request
    note("rise of R and fall back during a boundary allocation");
    wait_strobe(DieA);
    run(3);
    cuts = pchk[DieA].cuts;
    send_report(DieA, pchk[DieA].rtag, 50 * Watt, 10 * Watt, 40 * Watt);
    expect_true(pchk[DieA].cut_req, "primary cut: no request after R rose during the allocation");
    run(5);
    send_report(DieA, pchk[DieA].rtag, 40 * Watt, 10 * Watt, 20 * Watt);
    expect_true(alloc[DieA].running && !pchk[DieA].cut_req && pchk[DieA].r == 40 * Watt,
                "primary cut: request not dropped after R fell back");
    wait_done(DieA);
    run(2);
    expect_true(pchk[DieA].cuts == cuts, $sformatf(
                "primary cut: %0d cuts after R rose and fell back during the allocation",
                pchk[DieA].cuts - cuts));
    rest_scripted(20 * Watt);

    // With less than 2,048 cycles left the boundary takes the rise
    note("rise of R with too little room before the boundary");
    wait_room(DieA, CutGuard - 600, CutGuard - 500);
    cuts = pchk[DieA].cuts;
    rooms = cov.count(CovPriCutRoom);
    send_report(DieA, pchk[DieA].rtag, 50 * Watt, 10 * Watt, 20 * Watt);
    expect_true(pchk[DieA].cut_req, "primary cut: no request after R rose before the boundary");
    wait_strobe(DieA);
    expect_true(pchk[DieA].cuts == cuts, "primary cut: cut with less than 2,048 cycles left");
    expect_true(pchk[DieA].cut_dropped == obs[DieA].cycle && !pchk[DieA].cut_req &&
                cov.count(CovPriCutRoom) == rooms + 1,
                "primary cut: request not deferred for room and dropped at the boundary");
    expect_true(obs[DieA].die_limit == 50 * Watt, $sformatf(
                "primary cut: boundary after the rise reads %s, expected 50 W",
                watts(obs[DieA].die_limit)));
    wait_done(DieA);
    rest_scripted(20 * Watt);

    // A rise of R whose cut can first start with exactly 2,048 cycles left is cut then.
    // The report is taken in cycle n, so the request is seen from cycle n + 1.
    note("rise of R with exactly 2,048 cycles left");
    wait_room(DieA, CutGuard + 2, CutGuard + 2);
    cuts = pchk[DieA].cuts;
    send_report(DieA, pchk[DieA].rtag, 50 * Watt, 10 * Watt, 20 * Watt);
    expect_true(pchk[DieA].cut_req && obs[DieA].remaining == CutGuard + 1,
                "primary cut: no request 2,049 cycles before the boundary");
    cycle();
    expect_true(obs[DieA].cut && obs[DieA].remaining == CutGuard && pchk[DieA].cuts == cuts + 1,
                $sformatf("primary cut: no cut with exactly %0d cycles left", obs[DieA].remaining));
    while (alloc[DieA].running && !late()) cycle();
    expect_true(alloc[DieA].limit_pub == 50 * Watt, $sformatf(
                "primary cut: limit %s after the cut at the guard, expected 50 W",
                watts(alloc[DieA].limit_pub)));
    rest_scripted(20 * Watt);

    // Leave a rise that could first be cut with 2,047 cycles left to the boundary
    note("rise of R with 2,047 cycles left");
    wait_room(DieA, CutGuard + 1, CutGuard + 1);
    cuts = pchk[DieA].cuts;
    send_report(DieA, pchk[DieA].rtag, 50 * Watt, 10 * Watt, 20 * Watt);
    expect_true(pchk[DieA].cut_req, "primary cut: no request 2,048 cycles before the boundary");
    cycle();
    expect_true(!obs[DieA].cut && obs[DieA].remaining == CutGuard - 1,
                "primary cut: cut with 2,047 cycles left");
    wait_strobe(DieA);
    expect_true(pchk[DieA].cuts == cuts && pchk[DieA].cut_dropped == obs[DieA].cycle &&
                obs[DieA].die_limit == 50 * Watt, $sformatf(
                "primary cut: %0d cuts, boundary reads %s, expected no cut and 50 W",
                pchk[DieA].cuts - cuts, watts(obs[DieA].die_limit)));
    wait_done(DieA);
    rest_scripted(20 * Watt);

    // The cut publishes the raised R, so that the raising grant leaves before the boundary
    note("raise for a grant, sent after the cut");
    wait_room(DieA, CutGuard + SplitWindow + 200, max_period());
    strobe_at = obs[DieA].cycle + obs[DieA].remaining;
    cuts = pchk[DieA].cuts;
    grants = pchk[DieA].grants;
    send_report(DieA, pchk[DieA].rtag, 40 * Watt, 10 * Watt, 60 * Watt);
    wait_grant(DieA, CutGuard, seen);
    expect_true(seen && pchk[DieA].out_val == 60 * Watt && pchk[DieA].raises != 0, $sformatf(
                "primary cut: grant %s after the raise, expected 60 W", watts(pchk[DieA].out_val)));
    expect_true(pchk[DieA].cuts == cuts + 1 && pchk[DieA].cut_published < pchk[DieA].grant_cycle &&
                pchk[DieA].grant_cycle < strobe_at, $sformatf(
                "primary cut: grant in cycle %0d, cut published in cycle %0d, boundary in cycle %0d",
                pchk[DieA].grant_cycle, pchk[DieA].cut_published, strobe_at));
    ack_scripted(60 * Watt);
    send_report(DieA, pchk[DieA].rtag, 60 * Watt, 10 * Watt, 20 * Watt);
    run(SplitWindow);
    rest_scripted(20 * Watt);

    // Link-down raises R to the peer reservation of 80 W
    note("link-down raising R to the peer reservation");
    wait_room(DieA, CutGuard + 1200, max_period());
    strobe_at = obs[DieA].cycle + obs[DieA].remaining;
    cuts = pchk[DieA].cuts;
    script_link[DieA] = 1'b0;
    run(4);
    expect_true(pchk[DieA].r == 80 * Watt && pchk[DieA].cuts == cuts + 1,
                $sformatf("primary cut: R %s and %0d cuts after the link-down",
                          watts(pchk[DieA].r), pchk[DieA].cuts - cuts));
    while (alloc[DieA].running && !late()) cycle();
    expect_true(alloc[DieA].limit_pub == 20 * Watt && obs[DieA].cycle < strobe_at, $sformatf(
                "primary cut: limit %s in cycle %0d after the link-down, expected 20 W before cycle %0d",
                watts(alloc[DieA].limit_pub), obs[DieA].cycle, strobe_at));
    script_link[DieA] = 1'b1;
    run(10);
    send_report(DieA, pchk[DieA].rtag, 40 * Watt, 10 * Watt, 20 * Watt);
    run(period_len[DieA]);

    // Secondary capping disabled just after a primary boundary
    note("secondary capping disabled after a primary boundary");
    start_linked(DieA, 3, 8);
    plat_value[pri] = 100 * Watt;
    plat_value[sec] = 200 * Watt;
    mgmt[sec].pend_next.uncapped_draw = pwr_t'(70 * Watt);
    set_claims(pri, 20 * Watt, 40 * Watt);
    set_claims(sec, 20 * Watt, 40 * Watt);
    settle(6 * period_len[pri]);
    wait_strobe(pri);
    run(3);
    cuts = pchk[pri].cuts;
    mgmt[sec].cap_en = 1'b0;
    while (!safety.uncap_open && !late()) cycle();
    while (safety.uncap_open && !late()) cycle();
    latency = safety.heard_cycle - safety.uncap_cycle;
    window = obs[pri].cycle - safety.uncap_cycle;
    $display("directed: capping disabled after a boundary, report latency %0d, window %0d cycles, bound %0d",
             latency, window, latency + CutGuard + AllocMax);
    expect_true(pchk[pri].cuts > cuts && window <= latency + CutGuard + AllocMax, $sformatf(
                "primary cut: uncapped window of %0d cycles, %0d cuts", window,
                pchk[pri].cuts - cuts));
    expect_true(alloc[pri].limit_pub <= 30 * Watt, $sformatf(
                "primary cut: limit %s with the secondary uncapped at 70 W of 100 W",
                watts(alloc[pri].limit_pub)));
    mgmt[sec].cap_en = 1'b1;
    settle(6 * period_len[pri]);
    end_test();
  endtask

  // Random traffic

  function automatic bit rare(int per_100k);
    return $urandom_range(99999, 0) < per_100k;
  endfunction

  function automatic void random_claims(int d);
    longint s;
    longint guar;
    s = plat_value[pri];
    guar = pick(0, (chance(100) ? s : s / 2));
    set_claims(d, guar, chance(150) ? pick(0, guar) : pick(guar, guar + s));
  endfunction

  function automatic void random_env();
    for (int d = 0; d < 2; d++) begin
      case (mgmt_state[d])

        // Running
        0: begin
          if (obs[d].period && chance(claim_rate)) random_claims(d);
          if (rare(reset_rate)) begin
            cov.hit(d == pri ? CovResetPrimary : CovResetSecondary);
            die_rst[d] = 1'b1;
            mgmt[d].reset();
            mgmt_state[d] = 1;
            mgmt_at[d] = now + pick(1, 20);
            resets_done++;
            safety.disturb();
            pchk[pri].disturb();
          end else if (d == sec && rare(toggle_rate)) begin
            mgmt[d].cap_en = 1'b0;
            mgmt_state[d] = 4;
            mgmt_at[d] = now + pick(100, 2 * period_len[d]);
            toggles_done++;
            pchk[pri].disturb();
          end else if (d == sec && rare(toggle_rate / 4)) begin
            mgmt[d].cap_en = 1'b0;
            mgmt_state[d] = 5;
            mgmt_at[d] = now + pick(10, 100);
            toggles_done++;
            pchk[pri].disturb();
          end
        end

        // In reset
        1:
        if (now >= mgmt_at[d]) begin
          die_rst[d] = 1'b0;
          program_random(d);
          write_role(d, (d == pri) ? RolePrimary : RoleSecondary);
          mgmt_state[d] = 2;
        end

        // Role written, waiting for the boundary that activates it
        2:
        if (obs[d].period) begin
          mgmt_state[d] = 3;
          mgmt_at[d] = now + pick(2, 400);
        end

        // Capping enabled after the boundary
        3:
        if (now >= mgmt_at[d]) begin
          mgmt[d].cap_en = 1'b1;
          mgmt_state[d] = 0;
        end

        // Capping off for a while
        4:
        if (now >= mgmt_at[d]) begin
          mgmt[d].cap_en = 1'b1;
          mgmt_state[d] = 0;
        end

        // Back to standalone and to secondary again
        5:
        if (now >= mgmt_at[d]) begin
          write_role(d, RoleStandalone);
          mgmt_state[d] = 6;
        end
        6:
        if (obs[d].period) begin
          mgmt_at[d] = now + pick(10, period_len[d]);
          mgmt_state[d] = 7;
        end
        7:
        if (now >= mgmt_at[d]) begin
          write_role(d, RoleSecondary);
          mgmt_state[d] = 2;
        end
        default: mgmt_state[d] = 0;
      endcase
    end

    // Socket limit, platform limit and register writes
    if (rare(plat_rate)) begin
      plat_value[pri] = pick(s_lo, s_hi);
      if (chance(100)) plat_value[pri] = pick(0, s_lo);
    end
    if (rare(plat_rate / 4)) plat_value[sec] = pick(s_lo, 2 * s_hi);
    if (rare(socket_rate)) mgmt[pri].socket_next = pick(s_lo, 2 * s_hi);
    if (rare(write_rate)) begin
      mgmt[pri].pend_next.weight_primary = 8'(pick(0, 4));
      mgmt[pri].pend_next.weight_secondary = 8'(pick(chance(100) ? 0 : 1, 4));
    end
    if (rare(write_rate)) mgmt[pri].pend_next.grant_step = pwr_t'(pick(0, 3) * Watt);
    if (rare(write_rate)) mgmt[pri].pend_next.resend_interval = time_t'(pick(200, 3000));
    if (rare(write_rate)) mgmt[pri].pend_next.silent_count = silent_count_t'(pick(1, 6));
    if (rare(write_rate)) mgmt[sec].pend_next.uncapped_draw = pwr_t'(pick(0, 2 * s_hi));

    // Link-down episodes
    if (!link_forced_down && rare(down_rate)) begin
      link_forced_down = 1'b1;
      down_until = now + pick(1, chance(500) ? 50 : 3000);
      downs_done++;
      safety.disturb();
      pchk[pri].disturb();
    end else if (link_forced_down && now >= down_until) link_forced_down = 1'b0;
  endfunction

  function automatic void program_random(int d);
    program_defaults(d);
    mgmt[d].pend_next.peer_reserve = pwr_t'(chance(500) ? PwrOnes : 4 * s_hi);
    mgmt[d].pend_next.uncapped_draw = pwr_t'(pick(0, 2 * s_hi));
    mgmt[d].pend_next.grant_step = pwr_t'(pick(0, 2) * Watt);
    mgmt[d].pend_next.resend_interval = time_t'(pick(200, 3000));
    mgmt[d].pend_next.silent_count = silent_count_t'(pick(1, 6));
    mgmt[d].pend_next.weight_primary = 8'(pick(1, 4));
    mgmt[d].pend_next.weight_secondary = 8'(pick(1, 4));
  endfunction

  task automatic random_episode(int index);
    int periods;
    int primary;
    primary = (index % 3 == 2) ? DieB : DieA;
    s_lo = pick(20, 60) * Watt;
    s_hi = s_lo + pick(10, 120) * Watt;
    plat_value[0] = s_hi;
    plat_value[1] = s_hi;
    test_name = $sformatf("random episode %0d", index);
    deadline = now + 100 * longint'(max_period());
    start_linked(primary, 1, 1);
    for (int d = 0; d < 2; d++) begin
      to_die[d].lat_min = int'(pick(1, 20));
      to_die[d].lat_max = to_die[d].lat_min + int'(pick(0, 60));
      to_die[d].drop_per_mille = (index % 4 == 0) ? 0 : int'(pick(0, 80));
      ready_per_mille[d] = chance(500) ? 1000 : int'(pick(600, 1000));
      random_claims(d);
      program_random(d);
      mgmt_state[d] = 0;
    end
    claim_rate = int'(pick(100, 600));
    plat_rate = int'(pick(0, 8));
    socket_rate = int'(pick(0, 2));
    down_rate = (index % 4 == 1) ? 0 : int'(pick(1, 6));
    toggle_rate = int'(pick(0, 8));
    reset_rate = (index % 5 == 4) ? 3 : 0;
    write_rate = int'(pick(0, 10));
    periods = int'(pick(10, 16));
    $display("episode %0d: primary die %0d, S %0d to %0d W, latency %0d to %0d, drops %0d/1000, ready %0d/1000, periods %0d/%0d cycles",
             index, pri, s_lo / Watt, s_hi / Watt, to_die[sec].lat_min, to_die[sec].lat_max,
             to_die[sec].drop_per_mille, ready_per_mille[pri], period_len[pri], period_len[sec]);
    $fflush();
    run(2 * period_len[pri]);
    random_on = 1'b1;
    run(periods * period_len[pri]);
    random_on = 1'b0;
    link_forced_down = 1'b0;
    for (int d = 0; d < 2; d++) begin
      if (mgmt_state[d] != 0) begin
        if (die_rst[d]) die_rst[d] = 1'b0;
        bring_up(d, (d == pri) ? RolePrimary : RoleSecondary);
        mgmt_state[d] = 0;
      end
      to_die[d].drop_per_mille = 0;
    end
    settle(4 * period_len[pri]);
    tally.progress(index);
    $fflush();
  endtask

  initial begin
    int episodes;
    int seed;
    int holes;

    // Hold both dies in reset from time 0 with quiet inputs
    rst_n = '0;
    tick = '0;
    glob = '0;
    regs = '0;
    plat = '0;
    busy = '0;
    done = '0;
    cut_done = '0;
    claim_guar = '0;
    claim_total = '0;
    tx_rsp = '0;
    rx = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tally = new("d2d", 30);
    if ($value$plusargs("max_errors=%d", tally.max_errors)) $display("d2d: up to %0d errors shown", tally.max_errors);
    cov = new();
    for (int d = 0; d < 2; d++) begin
      alloc[d] = new($sformatf("die %0d allocator", d), tally);
      mgmt[d] = new();
      to_die[d] = new();
      pchk[d] = new($sformatf("die %0d primary", d), d, tally, cov);
      schk[d] = new($sformatf("die %0d secondary", d), d, tally, cov, alloc[d]);
      obs[d] = new();
      prev[d] = new();
      die_rst[d] = 1'b1;
      plat_value[d] = 100 * Watt;
      mgmt[d].socket_act = 400 * Watt;
      mgmt[d].socket_pend = 400 * Watt;
      mgmt[d].socket_next = 400 * Watt;
      window_len[d] = int'(pick(200, 300));
      period_wins[d] = int'(pick((4000 + window_len[d] - 1) / window_len[d], 8000 / window_len[d]));
      period_len[d] = window_len[d] * period_wins[d];
      phase[d] = int'(pick(0, period_len[d] - 1));
      script_rx[d] = '0;
      script_ready[d] = 1'b1;
      script_link[d] = 1'b0;
      drop_next[d] = 1'b0;
      mgmt_state[d] = 0;
    end
    safety = new(tally, cov);
    pri = DieA;
    sec = DieB;
    safety.bind_dies(pchk[pri], schk[sec], alloc[pri], alloc[sec]);
    safety.fall_bound = 3 * longint'(max_period()) + 4000;
    safety.uncap_bound = longint'(max_period()) + 2500;
    for (int d = 0; d < 2; d++)
      pchk[d].need_bound = 2 * longint'(period_len[0] + period_len[1]) + 3000;
    mode = ModeLinked;
    now = 0;
    since_reset = 0;
    link_forced_down = 1'b0;
    random_on = 1'b0;
    resets_done = 0;
    toggles_done = 0;
    downs_done = 0;
    test_name = "reset";
    deadline = 1000;
    max_cycles = 400 * longint'(max_period()) + 2000000;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    $display("d2d: seed %0d, periods %0d and %0d cycles", seed, period_len[0], period_len[1]);
    $fflush();

    // Reset values
    run(3);
    for (int d = 0; d < 2; d++) expect_true(!tx_req[d].valid, "tx valid in reset");

    test_standalone();
    test_fall_after_boundary();
    test_uncapped_and_link_down();
    test_primary_reset_and_replace();
    test_secondary_back();
    test_split_corners();
    test_resets();
    test_model_falls();
    test_model_reports();
    test_model_scripted();
    test_primary_collisions();
    test_secondary_collisions();
    test_link_phases();
    test_primary_cut();
    $display("directed: done at cycle %0d, %0d checks, %0d errors", now, tally.checks, tally.errors);
    $fflush();

    episodes = random_episodes(DefaultEpisodes);
    for (int e = 0; e < episodes; e++) random_episode(e);

    $display("random: %0d die resets, %0d capping changes, %0d link-down episodes", resets_done,
             toggles_done, downs_done);
    for (int d = 0; d < 2; d++)
      $display("die %0d: %0d grants (%0d exact, %0d within 1%% of S, %0d within bounds), %0d raises, %0d reports, %0d cuts taken, %0d ignored, worst split error %0.5f of S",
               d, pchk[d].grants, pchk[d].exact_grants, pchk[d].approx_grants,
               pchk[d].bound_grants, pchk[d].raises, schk[d].reports, alloc[d].cuts_taken,
               alloc[d].cuts_ignored, pchk[d].worst_err);
    for (int d = 0; d < 2; d++) $display("die %0d: %0d cuts as the primary", d, pchk[d].cuts);
    for (int d = 0; d < 2; d++)
      if (pchk[d].worst_text != "") $display("die %0d: worst split error for %s", d, pchk[d].worst_text);
    $display("safety: %0d rule checks, %0d reservation checks, %0d primary cut limits, %0d fall windows (longest %0d), %0d uncapped windows (longest %0d)",
             safety.rule_checks, safety.cover_checks, safety.cut_checks, safety.windows_fall,
             safety.longest_fall, safety.windows_uncap, safety.longest_uncap);
    holes = cov.report();
    tally.summary();
    tally.require(holes == 0, $sformatf("%0d cover points never reached", holes));
    tally.require(safety.rule_checks != 0, "safety rule never checked");
    tally.finish();
  end

endmodule
