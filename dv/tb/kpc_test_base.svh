// Test base

class kpc_test_base extends kpc_scoreboard;
  kpc_env env;

  function new(kpc_env env, string name = "test");
    super.new(name);
    this.env = env;
    env.boards.push_back(this);
  endfunction

  // Body of the test
  virtual task run();
    error("test has no body");
  endtask

  // Write and check the response
  task automatic wr(logic [15:0] addr, logic [31:0] data, axi_status_e expect_status = AxiOkay,
                    logic [3:0] strb = 4'hF, logic [3:0] user = RequesterMgmt);
    axi_status_e st;
    env.axi.write(addr, data, st, strb, user);
    check(st == expect_status, $sformatf("write 0x%04h = 0x%08h strb %h user %0d: %s, expected %s", addr,
                                         data, strb, user, env.axi.status_name(st),
                                         env.axi.status_name(expect_status)));
  endtask

  // Read and check the response, return the data
  task automatic rd(logic [15:0] addr, output logic [31:0] data, input axi_status_e expect_status = AxiOkay,
                    input logic [3:0] user = RequesterMgmt);
    axi_status_e st;
    env.axi.read(addr, data, st, user);
    check(st == expect_status, $sformatf("read 0x%04h user %0d: %s, expected %s", addr, user,
                                         env.axi.status_name(st), env.axi.status_name(expect_status)));
  endtask

  // Read and compare under a mask
  task automatic rd_check(logic [15:0] addr, logic [31:0] expect_data, string what,
                          logic [31:0] mask = '1, axi_status_e expect_status = AxiOkay,
                          logic [3:0] user = RequesterMgmt);
    logic [31:0] data;
    rd(addr, data, expect_status, user);
    check((data & mask) == (expect_data & mask),
          $sformatf("%s: read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr, data,
                    expect_data, mask));
  endtask

  // Standard start: reset with random timing and wait for the block
  task automatic start(int unsigned reset_cycles = 5);
    env.reset_dut(reset_cycles, 1'b0);
    env.wait_release();
  endtask

  // Shorten the timebase (window 200 cycles, period 20 windows)
  task automatic short_timebase(int unsigned window = 200, int unsigned period = 20);
    wr(RegPeriodWindows, period);
    wr(RegWindowCycles, window);
    env.evt_window = window;
  endtask

  function void progress(string msg);
    $display("[%0t] cycle %0d %s: %s", $time, env.vif.cycle, name, msg);
  endfunction
endclass
