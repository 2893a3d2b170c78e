// Allocation time from the period strobe at the reset timebase

`include "pwr_common.svh"

class pwr_alloc_latency extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "pwr_alloc_latency");
  endfunction

  virtual task run();
    progress("reset and configure, reset timebase");
    pwr_start();
    program_weights();
    foreach (env.core[c]) begin
      env.core[c].set_activity(real'(c % 7 + 3) / 10.0);
      pwr_wr(core_map_addr(c), c % 8);
    end
    pwr_wr(RegSocketLimit, 100 * 1024);
    for (int q = 0; q < 8; q++) pwr_wr(part_addr(q, PartWeight), q + 1);
    set_ctrl(1'b1, 1'b0);

    for (int policy = 0; policy < 3; policy++) begin
      for (int oversub = 0; oversub < 2; oversub++) begin
        longint unsigned prior_worst = worst_alloc_cycles;
        worst_alloc_cycles = 0;
        pwr_wr(RegMode, 32'h0000_0800 | policy);
        // Floor claims above the limit, or floor inside it and every surplus claim unmet
        for (int q = 0; q < 8; q++) begin
          pwr_wr(part_addr(q, PartGuarantee), 32'((oversub ? 20 : 5) * 1024 + 37 * q));
          pwr_wr(part_addr(q, PartDemand), 32'((40 + 3 * q) * 1024));
          pwr_wr(part_addr(q, PartCap), 32'((30 + q) * 1024));
        end
        wait_alloc();
        wait_alloc();
        progress($sformatf(
                 "policy %0d, floor %s the limit: allocation %0d cycles from the strobe",
                 policy,
                 oversub ? "above" : "inside",
                 worst_alloc_cycles
                 ));
        check(worst_alloc_cycles <= 1061, $sformatf(
              "allocation took %0d cycles, above the stated 1,061", worst_alloc_cycles));
        if (prior_worst > worst_alloc_cycles) worst_alloc_cycles = prior_worst;
      end
    end
    pwr_summary();
  endtask
endclass
