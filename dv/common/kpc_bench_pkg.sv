// Testbench scaffolding

package kpc_bench_pkg;
  import kpc_pkg::*;

  // One domain of the given numbers of cores and partitions
  function automatic kpc_cfg_t domain_cfg(int unsigned cores, int unsigned parts = 1);
    kpc_cfg_t cfg;
    cfg = '{
        NumCores: cores,
        NumDomains: 1,
        CoresPerDomain: cores,
        NumParts: parts,
        NumEvents: 16,
        NumTaps: 63,
        NumSensors: 1,
        BootRatio: 20,
        WindowCycles: 400,
        PeriodWindows: 100,
        BucketWindows: 1000,
        DispatchReset: 15,
        RingDepth: 64
    };
    return cfg;
  endfunction

  // Read the number of random episodes from +episodes=, or take the default
  function automatic int random_episodes(int default_episodes);
    int episodes;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = default_episodes;
    $display("random: %0d episodes", episodes);
    return episodes;
  endfunction

  // Return how many rule counts are still zero
  function automatic int zero_counts(longint unsigned counts[$]);
    int n;
    n = 0;
    foreach (counts[i]) if (counts[i] == 0) n++;
    return n;
  endfunction

  // Count checks and errors, and give the verdict
  class bench_tally;
    string           unit;
    int              max_errors;
    int              errors;
    int              checks;
    longint unsigned cycles;

    function new(string unit, int max_errors = 20);
      this.unit = unit;
      this.max_errors = max_errors;
      errors = 0;
      checks = 0;
      cycles = 0;
    endfunction

    // Count an error and print the first ones
    function void fail(string what);
      errors++;
      if (errors <= max_errors) $display("ERROR cycle %0d: %s", cycles, what);
    endfunction

    function void expect_value(string what, int seen, int expected);
      checks++;
      if (seen != expected) fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
    endfunction

    // Count an error when a condition over the whole run does not hold
    function void require(bit condition, string what);
      if (!condition) begin
        $display("ERROR: %s", what);
        errors++;
      end
    endfunction

    function void progress(int episode);
      $display("episode %0d: %0d cycles, %0d checks, %0d errors", episode, cycles, checks, errors);
    endfunction

    function void summary();
      $display("%0d cycles, %0d checks, %0d errors", cycles, checks, errors);
    endfunction

    // Print the verdict and end the simulation
    function void finish();
      if (errors != 0) begin
        $display("TEST FAILED");
        $fatal(1, "%s: %0d errors", unit, errors);
      end
      $display("TEST PASSED");
      $finish;
    endfunction
  endclass

endpackage
