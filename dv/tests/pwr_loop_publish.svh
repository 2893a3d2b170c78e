// Ratios published as one set, no transition from a half-updated set

`include "pwr_common.svh"

class pwr_loop_publish extends pwr_test_base;
  int last_target[MaxDomains];
  int prev_target[MaxDomains];
  longint unsigned publish_cycle = 0;
  bit cg_req_prev[MaxDomains];
  int unsigned requests[MaxDomains];
  bit counting = 1'b0;

  function new(kpc_env env);
    super.new(env, "pwr_loop_publish");
  endfunction

  virtual function void on_publish(longint unsigned t);
    foreach (last_target[d]) begin
      prev_target[d] = last_target[d];
      last_target[d] = p.dom_ratio[d];
    end
    publish_cycle = t;
  endfunction

  // Every clock request goes to the last published target, or the one before for a decision in the publish cycle
  virtual function void on_cycle(longint unsigned t);
    foreach (cg_req_prev[d]) begin
      bit req = env.vif.cg_req[d].req;
      if (req && !cg_req_prev[d] && counting) begin
        requests[d]++;
        check(
            int'(env.vif.cg_req[d].ratio) == last_target[d] ||
              (t <= publish_cycle + 1 && int'(env.vif.cg_req[d].ratio) == prev_target[d]),
            $sformatf(
            "cycle %0d: domain %0d clock request to ratio %0d, last published target %0d",
            t,
            d,
            env.vif.cg_req[d].ratio,
            last_target[d]
            ));
      end
      cg_req_prev[d] = req;
    end
  endfunction

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegRatioLimits, 32'h0000_1E0C);
    pwr_wr(RegSocketLimit, 120 * 1024);
    pwr_wr(RegMode, 32'h0000_0800);
    // Proportional only, so a budget swap moves a ratio from floor to ceiling in one update
    pwr_wr(RegKp, 256);
    pwr_wr(RegKi, 0);
    pwr_wr(RegIdleThr, 0);
    // Domain 0 is shared by partitions 0 (cores 0, 1) and 5 (cores 2, 3)
    foreach (env.core[c]) begin
      int unsigned part = (c < 2) ? 0 : ((c < 4) ? 5 : c / 4);
      env.core[c].set_activity(0.7);
      pwr_wr(core_map_addr(c), part);
    end
    for (int q = 0; q < 8; q++) set_part(q, 10.0, 10.0);
    set_part(0, 40.0, 40.0);
    set_part(5, 0.5, 0.5);
    set_ctrl(1'b1, 1'b1);
    repeat (4) wait_publish();
    counting = 1'b1;

    for (int round = 0; round < 8; round++) begin
      bit high0 = (round % 2 == 1);
      set_part(0, high0 ? 40.0 : 0.5, high0 ? 40.0 : 0.5);
      set_part(5, high0 ? 0.5 : 40.0, high0 ? 0.5 : 40.0);
      wait_alloc();
      wait_publish();
      wait_publish();
      progress($sformatf(
               "round %0d: partition ratios 0/5 = %0d/%0d, domain 0 ratio %0d, clock requests on domain 0 so far %0d",
               round,
               p.part_ratio[0],
               p.part_ratio[5],
               p.dom_ratio[0],
               requests[0]
               ));
      check(p.dom_ratio[0] == 6'd30, $sformatf(
            "round %0d: domain 0 requests %0d, the larger partition ratio is the ceiling 30", round, p.dom_ratio[0]));
    end
    check(requests[0] == 0, $sformatf(
          "domain 0 started %0d clock transitions while its largest request stayed at the ceiling", requests[0]));
    pwr_summary();
  endtask
endclass
