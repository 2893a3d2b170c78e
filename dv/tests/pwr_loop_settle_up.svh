// Closed loop after a load increase at the reset timebase

`include "pwr_loop_settle.svh"

class pwr_loop_settle_up extends pwr_loop_settle;
  function new(kpc_env env);
    super.new(env, "pwr_loop_settle_up");
  endfunction

  virtual task run();
    progress("reset and configure, reset timebase");
    pwr_start();
    loop_setup(0.6);
    progress("warm up for 6 periods");
    repeat (6) wait_publish();
    step_and_score(0.9, "load increase");
    pwr_summary();
  endtask
endclass
