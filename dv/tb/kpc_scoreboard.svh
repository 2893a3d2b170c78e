// Scoreboard base with error counting

class kpc_scoreboard;
  string name;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_printed = 100;

  function new(string name);
    int unsigned n;
    this.name = name;
    if ($value$plusargs("MAX_PRINT=%d", n)) max_printed = n;
  endfunction

  // Record one failed check
  function void error(string msg);
    errors++;
    if (errors <= max_printed) $display("[%0t] %s: ERROR %s", $time, name, msg);
    else if (errors == max_printed + 1) $display("[%0t] %s: further errors not printed", $time, name);
  endfunction

  // Count a check and record it if it fails
  function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  function void info(string msg);
    $display("[%0t] %s: %s", $time, name, msg);
  endfunction

  // Report at the end of the test
  virtual function void report();
    $display("%s: %0d checks, %0d errors", name, checks, errors);
  endfunction
endclass
