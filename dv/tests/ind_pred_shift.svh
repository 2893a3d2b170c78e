// Prediction shifts at their extremes and a refused shift pair

`include "ind_pred_common.svh"

class ind_pred_shift extends ind_pred_base;
  function new(kpc_env env);
    super.new(env, "ind_pred_shift");
  endfunction

  // Steps on two domains under one shift pair
  task automatic steps(int unsigned n, string what);
    for (int k = 0; k < int'(n); k++) begin
      int unsigned d = $urandom_range(0, 5);
      int unsigned rise = $urandom_range(0, 3) * 10;
      load_step(4 * d, 4 * d + $urandom_range(1, 3), $urandom_range(0, 3), $urandom_range(12, 15), rise);
      env.wait_cycles($urandom_range(150, 400));
      load_step(4 * d, 4 * d + 3, env.core[4*d].demand, $urandom_range(0, 3), rise);
      env.wait_cycles($urandom_range(200, 400));
    end
    pred_progress(what);
  endtask

  virtual task run();
    logic [31:0] pairs[6] = '{32'h0100, 32'h0800, 32'h0804, 32'h0504, 32'h0201, 32'h0502};
    logic [31:0] refused[6] = '{32'h0005, 32'h0900, 32'h0000, 32'h0404, 32'h0807, 32'h0203};
    longint unsigned entries_before;
    pred_setup(1'b0, 1'b1, 2, 24, 31);

    foreach (pairs[i]) begin
      string what = $sformatf("FAST %0d SLOW %0d", pairs[i][2:0], pairs[i][11:8]);

      // New pair written while prediction is enabled and the averages are moving
      wr(RegPredShift, pairs[i]);
      rd_check(RegPredShift, pairs[i], what);
      steps(4, what);

      // A refused pair in the middle of a step changes nothing
      load_step(4, 7, 1, 15, 0);
      env.wait_cycles($urandom_range(1, 20));
      wr(RegPredShift, refused[i], AxiSlverr);
      wr(RegPredShift, {refused[i][31:8], 8'h07}, AxiSlverr, 4'b0001);

      // A SLOW byte alone is judged against the held FAST
      wr(RegPredShift, {20'h0, 4'(pairs[i][2:0]), 8'h00}, AxiSlverr, 4'b0010);
      rd_check(RegPredShift, pairs[i], $sformatf("%s after the refused pair 0x%04h", what, refused[i][15:0]));
      env.wait_cycles(200);
      load_step(4, 7, 15, 1, 0);
      env.wait_cycles(300);
    end
    env.flush();
    entries_before = pm.entries;

    // Shift written with the averages far from their settled values
    load_step(0, 3, 0, 15, 0);
    env.wait_cycles(20);
    wr(RegPredShift, 32'h0800);
    env.wait_cycles(300);
    load_step(0, 3, 15, 0, 0);
    env.wait_cycles(40);
    wr(RegPredShift, 32'h0804);
    env.wait_cycles(600);
    pred_progress("shifts changed in the middle of steps");

    check(pm.entries > entries_before, "no entry after the shift changes");
    pred_final(12, 200);
  endtask
endclass
