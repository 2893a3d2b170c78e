// Sequencer targets under thermal warn, trip and PROCHOT against the reference

`include "pwr_common.svh"

class pwr_seq_targets extends pwr_test_base;
  int therm_ceil[MaxDomains];
  int therm_floor[MaxDomains];
  int pi_request = 30;
  int unsigned vf_guard = 2;

  function new(kpc_env env);
    super.new(env, "pwr_seq_targets");
  endfunction

  // Thermal ratio limits of each domain
  task automatic set_therm_ratio(int unsigned d, int ceil, int floor);
    therm_ceil[d]  = ceil;
    therm_floor[d] = floor;
    wr(dom_addr(d, DomThermRatio), 32'(ceil) | (32'(floor) << 8));
  endtask

  // Sensor codes of the four cores of a domain
  function void set_codes(int unsigned d, int code);
    for (int k = 0; k < 4; k++) env.therm[4*d+k].force_code = code;
  endfunction

  // Let the domains settle, then compare ratio, code and hold with the reference targets
  task automatic check_targets(string what, bit warn[MaxDomains], bit floor_req[MaxDomains]);
    env.wait_cycles(5000);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      int target = kpc_ref_seq::target(pi_request, warn[d], floor_req[d], therm_ceil[d], therm_floor[d]);
      int need = kpc_ref_seq::need(int'(vf_reset(target)), int'(vf_guard));
      check(int'(p.dom_state[d].ratio) == target && !p.dom_state[d].f_busy, $sformatf(
            "%s: domain %0d at ratio %0d (busy %0d), target %0d",
            what,
            d,
            p.dom_state[d].ratio,
            p.dom_state[d].f_busy,
            target
            ));
      check(int'(p.dom_state[d].vcode) == need, $sformatf(
            "%s: domain %0d code %0d, need of ratio %0d is %0d", what, d, p.dom_state[d].vcode, target, need));
      check(p.seq_dom_held[d] == (target < pi_request), $sformatf(
            "%s: domain %0d held %0d, target %0d request %0d", what, d, p.seq_dom_held[d], target, pi_request));
      check(p.dom_warn[d] == warn[d] && p.dom_floor[d] == floor_req[d], $sformatf(
            "%s: domain %0d warn/floor %0d/%0d, stimulus %0d/%0d",
            what,
            d,
            p.dom_warn[d],
            p.dom_floor[d],
            warn[d],
            floor_req[d]
            ));
    end
    progress($sformatf(
             "%s: domain ratios %0d %0d %0d %0d %0d %0d %0d %0d",
             what,
             p.dom_state[0].ratio,
             p.dom_state[1].ratio,
             p.dom_state[2].ratio,
             p.dom_state[3].ratio,
             p.dom_state[4].ratio,
             p.dom_state[5].ratio,
             p.dom_state[6].ratio,
             p.dom_state[7].ratio
             ));
  endtask

  virtual task run();
    bit warn[MaxDomains];
    bit floor_req[MaxDomains];
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    foreach (env.therm[s]) env.therm[s].force_code = 1500;
    for (int d = 0; d < int'(MaxDomains); d++) set_therm_ratio(d, 12 + d, 6 + d % 3);
    set_therm_ratio(4, 34, 7);
    pwr_wr(RegRatioLimits, 32'h0000_0008 | (32'(pi_request) << 8));
    set_ctrl(1'b0, 1'b1);
    wait_periods(2);

    foreach (warn[d]) begin
      warn[d] = 1'b0;
      floor_req[d] = 1'b0;
    end
    check_targets("no thermal limit", warn, floor_req);

    // Warn on 1 and 4 (ceiling above the request on 4), trip on 2, both on 3
    set_codes(1, 3200);
    set_codes(2, 3700);
    set_codes(3, 3700);
    set_codes(4, 3200);
    warn[1] = 1'b1;
    warn[2] = 1'b1;
    warn[3] = 1'b1;
    warn[4] = 1'b1;
    floor_req[2] = 1'b1;
    floor_req[3] = 1'b1;
    check_targets("warn and trip", warn, floor_req);

    // PROCHOT forces every domain to its floor
    env.platform.set_prochot(1'b1, 700);
    foreach (floor_req[d]) floor_req[d] = 1'b1;
    check_targets("PROCHOT", warn, floor_req);

    // Release everything
    env.platform.set_prochot(1'b0, 300);
    foreach (env.therm[s]) env.therm[s].force_code = 1500;
    foreach (warn[d]) begin
      warn[d] = 1'b0;
      floor_req[d] = 1'b0;
    end
    check_targets("released", warn, floor_req);
  endtask
endclass
