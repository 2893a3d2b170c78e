// Two-die environment

class kpc_tb2_env;
  kpc_die_env        dies[2];
  kpc_link_model     link;
  kpc_budget_monitor monitor;
  kpc_xchg_checker   xchg;
  kpc_report_checker reports;
  kpc_counter_log    counters;
  kpc_scoreboard     boards[$];
  event              sampled;   // triggered after every rising-edge sample
  longint unsigned   cycle = 0;

  function new(virtual kpc_tb_if vif0, virtual kpc_tb_if vif1, virtual kpc_die_probe_if probe0,
               virtual kpc_die_probe_if probe1);
    dies[0] = new(0, vif0, probe0);
    dies[1] = new(1, vif1, probe1);
    link = new(vif0, vif1);
    link.dies = dies;
    monitor = new(dies[0], dies[1], link);
    xchg = new(dies[0], dies[1], monitor);
    reports = new(dies[1]);
    counters = new(dies[0], dies[1], xchg);
    link.observers.push_back(xchg);
    link.observers.push_back(reports);
    boards.push_back(link);
    boards.push_back(monitor);
    boards.push_back(xchg);
    boards.push_back(reports);
  endfunction

  function void init_inputs();
    foreach (dies[i]) dies[i].init_inputs();
    link.init();
  endfunction

  // Main loop, sampling at the rising edge and driving at the falling edge
  task automatic run();
    @(negedge dies[0].vif.clk);
    foreach (dies[i]) dies[i].vif.rst_n = 1'b0;
    forever begin
      @(posedge dies[0].vif.clk);
      cycle = dies[0].vif.cycle;
      foreach (dies[i]) dies[i].sample();
      link.sample(cycle);
      monitor.sample(cycle);
      xchg.sample(cycle);
      reports.sample(cycle);
      counters.sample(cycle);
      foreach (dies[i]) ->dies[i].sampled;
      ->sampled;
      @(negedge dies[0].vif.clk);
      foreach (dies[i]) dies[i].step_models();
      link.drive(dies[0].vif.cycle);
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(sampled);
  endtask

  function int unsigned errors();
    int unsigned n = 0;
    foreach (dies[i]) n += dies[i].errors();
    foreach (boards[i]) n += boards[i].errors;
    return n;
  endfunction

  function void report();
    foreach (dies[i]) dies[i].report();
    foreach (boards[i]) if (boards[i].errors > 0 || boards[i].checks > 0) boards[i].report();
  endfunction
endclass
