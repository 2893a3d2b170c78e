// Guarantees summing exactly to the limit with every partition demanding

`include "pwr_common.svh"

class pwr_alloc_guarantee_sum extends pwr_test_base;
  longint guarantee_lsb[MaxParts];

  function new(kpc_env env);
    super.new(env, "pwr_alloc_guarantee_sum");
  endfunction

  virtual task run();
    longint limit = 0;
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    foreach (env.core[c]) begin
      env.core[c].set_activity(1.0);
      pwr_wr(core_map_addr(c), c % 8);
    end

    // Uneven guarantees whose sum is the limit to the LSB
    foreach (guarantee_lsb[q]) begin
      guarantee_lsb[q] = longint'($urandom_range(3 * 1024, 25 * 1024));
      limit += guarantee_lsb[q];
    end
    pwr_wr(RegSocketLimit, 32'(limit));
    for (int q = 0; q < 8; q++) begin
      pwr_wr(part_addr(q, PartGuarantee), 32'(guarantee_lsb[q]));
      pwr_wr(part_addr(q, PartWeight), q + 1);
      pwr_wr(part_addr(q, PartCap), 32'(guarantee_lsb[q] + 5 * 1024));
    end
    set_ctrl(1'b1, 1'b0);

    for (int policy = 0; policy < 3; policy++) begin
      for (int round = 0; round < 2; round++) begin
        logic [31:0] mode = '0;
        mode[1:0]  = 2'(policy);
        mode[11:8] = 8;
        pwr_wr(RegMode, mode);
        // Every demand at or above its guarantee, some far above
        for (int q = 0; q < 8; q++)
        pwr_wr(part_addr(q, PartDemand), 32'(guarantee_lsb[q] + ((round == 0) ? 0 : $urandom_range(0, 60 * 1024))));
        wait_alloc();
        wait_alloc();
        for (int q = 0; q < 8; q++)
        check(last_part_budget[q] == guarantee_lsb[q], $sformatf(
              "policy %0d round %0d: partition %0d budget %0d, guarantee %0d",
              policy,
              round,
              q,
              last_part_budget[q],
              guarantee_lsb[q]
              ));
        check(p.socket_oversub == 1'b0, "socket_oversub set with guarantees summing exactly to the limit");
        progress($sformatf("policy %0d round %0d: every partition at its guarantee, L %0d", policy, round, limit));
      end
    end
    pwr_summary();
  endtask
endclass
