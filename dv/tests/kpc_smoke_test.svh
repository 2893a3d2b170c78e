// Smoke test: reset, identification, a scratch register

class kpc_smoke_test extends kpc_test_base;
  function new(kpc_env env);
    super.new(env, "kpc_smoke_test");
  endfunction

  virtual task run();
    logic [31:0] data;
    progress("reset");
    start();
    progress("read ID");
    rd_check(RegId, KpcIdValue, "ID");
    progress("write and read HOLD_TIME of domain 0");
    wr(dom_addr(0, DomHoldTime), 32'h1234);
    rd_check(dom_addr(0, DomHoldTime), 32'h1234, "HOLD_TIME");
    env.wait_cycles(500);
    progress("done");
  endtask
endclass
