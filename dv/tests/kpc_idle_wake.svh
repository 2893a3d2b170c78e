// Wake from idle at a low wake level, and the wake-level write check

class kpc_idle_wake extends kpc_test_base;
  localparam int unsigned Core = 0;
  localparam int unsigned Wake = 2;
  localparam int unsigned Throttle = 4;
  localparam int unsigned IdleThr = 512;  // 0.5 W
  localparam int unsigned RampInterval = 100;
  localparam int unsigned StaggerInterval = 100;
  localparam real ThreadW = 3.0;  // at 15 slots

  function new(kpc_env env);
    super.new(env, "kpc_idle_wake");
  endfunction

  // Next strobe of the core, seen at the pins
  task automatic wait_strobe();
    do @(posedge env.vif.clk); while (env.vif.core_in[Core].evt_valid !== 1'b1);
  endtask

  virtual task run();
    longint unsigned t_stall_end, t_low = 0, t_full = 0;
    int unsigned bound;
    int unsigned lowest = 15;
    logic [31:0] v;

    progress("reset, event 0 carries the dynamic power, wake level 2, idle threshold 0.5 W");
    start();
    wr(weight_addr(0), 1024);
    for (int e = 1; e < int'(NumEventsFixed); e++) wr(weight_addr(e), 0);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, IdleThr);
    wr(RegRampInterval, RampInterval);
    wr(RegStaggerInterval, StaggerInterval);
    foreach (env.core[c]) env.core[c].set_direct(ThreadW, env.evt_window);

    // Wake at the reset wake level first, then lower it with the thread running
    env.wait_cycles(4 * env.evt_window);
    wr(RegDispatchLevels, (Throttle << 8) | Wake);
    env.wait_cycles(2 * env.evt_window);
    check(env.vif.core_out[Core].dispatch == 15, $sformatf(
          "core %0d dispatch %0d with its thread running, expected 15", Core, env.vif.core_out[Core].dispatch));

    // One window of memory stall
    progress($sformatf("core %0d stalls on memory for one window", Core));
    wait_strobe();
    env.core[Core].set_direct(0.0, env.evt_window);
    env.wait_cycles(env.evt_window - 3);
    env.core[Core].set_direct(ThreadW, env.evt_window);
    t_stall_end = env.vif.cycle;

    // The stall window marks the core idle, then its thread must bring it back
    bound = 2 * env.evt_window + 12 + StaggerInterval + (15 - Wake) * RampInterval + 16;
    while (env.vif.cycle - t_stall_end < bound + 2 * env.evt_window) begin
      int unsigned d;
      @(posedge env.vif.clk);
      d = env.vif.core_out[Core].dispatch;
      if (d < lowest) lowest = d;
      if (t_low == 0 && d == Wake) t_low = env.vif.cycle;
      if (t_low != 0 && t_full == 0 && d == 15) t_full = env.vif.cycle;
    end
    progress($sformatf(
             "lowest dispatch %0d, at the wake level from cycle %0d, back at 15 %0d cycles after the stall (bound %0d)",
             lowest,
             t_low,
             (t_full == 0) ? -1 : int'(t_full - t_stall_end),
             bound
             ));
    check(t_low != 0, $sformatf("case not reproduced: core %0d never at the wake level %0d after the stall", Core, Wake));
    check(t_full != 0 && t_full - t_stall_end <= bound, $sformatf(
          "core %0d not back at 15 slots within %0d cycles of the stall (%0d)",
          Core,
          bound,
          (t_full == 0) ? -1 : int'(t_full - t_stall_end)
          ));

    // It stays awake with its thread running
    env.wait_cycles(3 * env.evt_window);
    check(env.vif.core_out[Core].dispatch == 15, $sformatf(
          "core %0d dispatch %0d three windows after the wake", Core, env.vif.core_out[Core].dispatch));

    // A wake level of 0 is refused and changes nothing
    progress("wake level 0 written with a new throttle level, whole word and low byte");
    wr(RegDispatchLevels, (9 << 8) | 0, AxiSlverr);
    rd_check(RegDispatchLevels, (Throttle << 8) | Wake, "DISPATCH_LEVELS after a refused wake level 0");
    wr(RegDispatchLevels, 32'h0, AxiSlverr, 4'b0001);
    rd_check(RegDispatchLevels, (Throttle << 8) | Wake, "DISPATCH_LEVELS after a refused low-byte write of 0");

    // A throttle-only byte write keeps the wake level and is accepted
    wr(RegDispatchLevels, (Throttle << 8) | Wake);
    wr(RegDispatchLevels, 32'h0000_0500, AxiOkay, 4'b0010);
    rd(RegDispatchLevels, v);
    check(v[3:0] == Wake && v[11:8] == 5, $sformatf("DISPATCH_LEVELS 0x%08h after a throttle byte write", v));
    env.wait_cycles(200);
  endtask
endclass
