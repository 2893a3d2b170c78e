// Two-die test base

class kpc_tb2_test_base extends kpc_scoreboard;
  kpc_tb2_env env;
  longint unsigned period_cycles = 40_000;

  function new(kpc_tb2_env env, string name);
    super.new(name);
    this.env = env;
    env.boards.push_back(this);
  endfunction

  virtual task run();
    error("test has no body");
  endtask

  function void progress(string msg);
    $display("[%0t] cycle %0d %s: %s", $time, env.cycle, name, msg);
  endfunction

  // Write and check the response
  task automatic wr(int unsigned die, logic [15:0] addr, logic [31:0] data,
                    axi_status_e expect_status = AxiOkay, logic [3:0] user = RequesterMgmt);
    axi_status_e st;
    env.dies[die].axi.write(addr, data, st, 4'hF, user);
    check(st == expect_status, $sformatf("die %0d write 0x%04h = 0x%08h user %0d: %s, expected %s", die, addr, data,
                                         user, env.dies[die].axi.status_name(st),
                                         env.dies[die].axi.status_name(expect_status)));
  endtask

  task automatic rd(int unsigned die, logic [15:0] addr, output logic [31:0] data,
                    input axi_status_e expect_status = AxiOkay, input logic [3:0] user = RequesterMgmt);
    axi_status_e st;
    env.dies[die].axi.read(addr, data, st, user);
    check(st == expect_status, $sformatf("die %0d read 0x%04h user %0d: %s, expected %s", die, addr, user,
                                         env.dies[die].axi.status_name(st),
                                         env.dies[die].axi.status_name(expect_status)));
  endtask

  task automatic rd_check(int unsigned die, logic [15:0] addr, logic [31:0] expect_data, string what,
                          logic [31:0] mask = '1);
    logic [31:0] data;
    rd(die, addr, data);
    check((data & mask) == (expect_data & mask),
          $sformatf("die %0d %s: read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", die, what, addr, data,
                    expect_data, mask));
  endtask

  // Cycle of the die's next period strobe
  function longint unsigned next_strobe(int unsigned die);
    kpc_die_env d = env.dies[die];
    if (d.regs.strobe_seen) return d.regs.last_strobe + period_cycles;
    return d.release_cycle + period_cycles - 1;
  endfunction

  // Wait until a write to a shadowed register cannot meet the die's boundary
  task automatic wait_quiet(int unsigned die, int unsigned margin = 300);
    while (env.cycle + margin >= next_strobe(die) || (env.dies[die].regs.strobe_seen &&
           env.cycle < env.dies[die].regs.last_strobe + 8))
      @(env.sampled);
  endtask

  // Write a shadowed register away from the die's boundary
  task automatic wr_shadow(int unsigned die, logic [15:0] addr, logic [31:0] data,
                           axi_status_e expect_status = AxiOkay);
    wait_quiet(die);
    wr(die, addr, data, expect_status);
  endtask

  // Wait for the die's next period strobe, and return its cycle
  task automatic wait_boundary(int unsigned die, output longint unsigned at);
    int unsigned n = env.dies[die].regs.strobes;
    while (env.dies[die].regs.strobes == n) @(env.sampled);
    at = env.cycle;
  endtask

  task automatic wait_boundaries(int unsigned die, int unsigned count);
    longint unsigned at;
    repeat (count) wait_boundary(die, at);
  endtask

  // Reset both dies together and wait for both
  task automatic start();
    fork
      env.dies[0].reset_dut(5, 1'b0);
      env.dies[1].reset_dut(5, 1'b0);
    join
    env.dies[0].wait_release();
    env.dies[1].wait_release();
  endtask

  // Two partitions of four cores, with demands, guarantees and weights
  task automatic setup_parts(int unsigned die, longint demand[DieParts], longint guarantee[DieParts],
                             int unsigned weight[DieParts] = '{1, 1});
    wr(die, RegMode, 32'(DieParts) << 8);
    for (int unsigned c = 0; c < DieCores; c++) wr(die, core_map_addr(c), c / (DieCores / DieParts));
    for (int unsigned p = 0; p < DieParts; p++) begin
      wr(die, part_addr(p, PartDemand), 32'(demand[p]));
      wr(die, part_addr(p, PartGuarantee), 32'(guarantee[p]));
      wr(die, part_addr(p, PartWeight), weight[p]);
    end
  endtask

  // Set the demands of a die's partitions away from its boundary
  task automatic set_demands(int unsigned die, longint demand[DieParts]);
    wait_quiet(die, 600);
    for (int unsigned p = 0; p < DieParts; p++) wr(die, part_addr(p, PartDemand), 32'(demand[p]));
  endtask

  // Roles, die weights and the bounds of the exchange, written with capping off
  task automatic setup_exchange(longint socket, int unsigned weight_primary = 1, int unsigned weight_secondary = 1,
                                longint uncapped_draw = -1, longint peer_reserve = -1);
    wr(0, RegSocketLimit, 32'(socket));
    wr(1, RegSocketLimit, 32'(socket));
    wr(0, RegD2dRole, D2dRolePrimary);
    wr(1, RegD2dRole, D2dRoleSecondary);
    wr(0, RegD2dWeights, (weight_secondary << D2dWeightSecondary) | (weight_primary << D2dWeightPrimary));
    wr(1, RegD2dWeights, (weight_secondary << D2dWeightSecondary) | (weight_primary << D2dWeightPrimary));
    if (uncapped_draw >= 0) wr(1, RegD2dUncappedDraw, 32'(uncapped_draw));
    if (peer_reserve >= 0) wr(0, RegD2dPeerReserve, 32'(peer_reserve));
  endtask

  // Turn capping on or off on one die
  task automatic set_capping(int unsigned die, bit on);
    wr(die, RegCtrl, on ? (32'd1 << CtrlCapEn) : 32'd0);
  endtask

  // Reset both dies, program both and start the exchange after the first boundary
  task automatic bring_up(longint socket, longint demand0[DieParts], longint guar0[DieParts],
                          longint demand1[DieParts], longint guar1[DieParts], int unsigned weight_primary = 1,
                          int unsigned weight_secondary = 1, longint uncapped_draw = -1);
    longint unsigned at;
    progress("reset both dies");
    start();
    progress("program partitions, roles and the socket limit");
    setup_parts(0, demand0, guar0);
    setup_parts(1, demand1, guar1);
    setup_exchange(socket, weight_primary, weight_secondary, uncapped_draw);
    wait_boundary(0, at);
    wait_quiet(0);
    progress("roles active, capping on both dies");
    set_capping(0, 1'b1);
    set_capping(1, 1'b1);
  endtask

  static function longint w(real watts_value);
    return longint'(watts_value * 1024.0);
  endfunction
endclass
