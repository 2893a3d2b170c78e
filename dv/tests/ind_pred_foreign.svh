// Writes to every prediction word from every requester but management, during load steps

`include "ind_pred_common.svh"

class ind_pred_foreign extends ind_pred_base;
  bit running = 1'b0;
  int unsigned refused_writes = 0, refused_reads = 0;

  function new(kpc_env env);
    super.new(env, "ind_pred_foreign");
  endfunction

  // Load steps on random domains until stopped
  task automatic step_gen();
    while (running) begin
      int unsigned d = $urandom_range(0, 5);
      load_step(4 * d, 4 * d + 3, $urandom_range(0, 3), $urandom_range(12, 15), $urandom_range(0, 20));
      env.wait_cycles($urandom_range(150, 300));
      load_step(4 * d, 4 * d + 3, env.core[4*d].demand, $urandom_range(0, 3), $urandom_range(0, 20));
      env.wait_cycles($urandom_range(200, 400));
    end
  endtask

  // Values that would change the pins at once if they were taken
  function logic [31:0] harmful(logic [15:0] addr);
    case (addr)
      RegMode: return 32'h0000_0120;
      RegPredShift: return 32'h0000_0100;
      RegPredMask: return 32'h0000_0000;
      RegPredDisp: return 32'h0000_0000;
      default: return pred_word(0, 0, 3);
    endcase
  endfunction

  virtual task run();
    logic [15:0] words[$] = '{RegMode, RegPredShift, RegPredMask, RegPredDisp};
    logic [31:0] expect_val[$];
    logic [31:0] v;
    for (int d = 0; d < int'(MaxDomains); d++) words.push_back(dom_addr(d, DomPred));
    ramp_interval = 2;
    pred_setup(1'b0, 1'b1, 2, 24, 31);

    // Known settings from management first
    wr(RegPredMask, 32'd24);
    wr(RegPredDisp, 32'h0000_079B);
    for (int d = 0; d < int'(MaxDomains); d++) wr(dom_addr(d, DomPred), pred_word(32 + 4 * d, 60 + 2 * d, 1 + d % 2));
    foreach (words[k]) begin
      rd(words[k], v);
      expect_val.push_back(v);
    end

    running = 1'b1;
    fork
      step_gen();
    join_none

    // Every word from every other requester, in random order, with strobes
    for (int round = 0; round < 2; round++) begin
      int order[$];
      for (int n = 0; n < words.size() * 15; n++) order.push_back(n);
      order.shuffle();
      foreach (order[i]) begin
        int unsigned k = order[i] / 15;
        int unsigned id = order[i] % 15;
        if (id >= RequesterMgmt) id++;
        wr(words[k], (round == 0) ? harmful(words[k]) : ~expect_val[k], AxiSlverr, (round == 0) ? 4'hF : 4'($urandom),
           4'(id));
        rd(words[k], v, AxiSlverr, 4'(id));
        check(v == 0, $sformatf("refused read of 0x%04h by %0d returned 0x%08h", words[k], id, v));
        refused_writes++;
        refused_reads++;
      end
      foreach (words[k]) rd_check(words[k], expect_val[k], $sformatf("word 0x%04h after foreign writes", words[k]));
      pred_progress($sformatf("foreign round %0d", round));
    end
    running = 1'b0;
    env.wait_cycles(800);
    env.flush();

    progress($sformatf("%0d refused writes and %0d refused reads on %0d words", refused_writes, refused_reads,
                       words.size()));
    pred_final(6, 200);
  endtask
endclass
