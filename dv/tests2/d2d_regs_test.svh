// Exchange registers: foreign writes from every requester, role writes with capping on

class d2d_foreign_test extends kpc_tb2_test_base;
  int unsigned refused = 0;
  int unsigned changed = 0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_foreign_test");
  endfunction

  // Read every exchange word through management
  task automatic read_all(int unsigned die, output logic [31:0] values[MapD2dWords]);
    for (int unsigned k = 0; k < MapD2dWords; k++) rd(die, RegD2dRole + 16'(4 * k), values[k]);
  endtask

  virtual task run();
    logic [31:0] prior[MapD2dWords];
    logic [31:0] after[MapD2dWords];
    logic [31:0] data;
    axi_status_e st;

    // Keep the exchange still: link down, capping off
    env.link.up_enable = 1'b0;
    progress("reset both dies");
    start();

    progress("program distinctive values into the writable exchange registers, both partitions in use");
    for (int unsigned die = 0; die < 2; die++) begin
      wr(die, RegMode, 32'(DieParts) << 8);
      wr(die, RegD2dRole, (die == 0) ? D2dRolePrimary : D2dRoleSecondary);
      wr(die, RegD2dWeights, 32'h0000_0503);
      wr(die, RegD2dPeerReserve, 32'h0001_2345);
      wr(die, RegD2dUncappedDraw, 32'h0000_6789);
      wr(die, RegD2dGrantStep, 32'h0000_0800);
      wr(die, RegD2dResendInterval, 32'h0000_1234);
      wr(die, RegD2dSilentCount, 32'h0000_0011);
    end

    for (int unsigned die = 0; die < 2; die++) begin
      read_all(die, prior);
      progress($sformatf("die %0d: write every exchange word from every requester but management", die));
      for (int unsigned k = 0; k < MapD2dWords; k++) begin
        logic [15:0] addr = RegD2dRole + 16'(4 * k);
        for (int unsigned user = 0; user < 16; user++) begin
          if (user == RequesterMgmt) continue;
          env.dies[die].axi.write(addr, ~prior[k], st, 4'hF, 4'(user));
          check(st == AxiSlverr, $sformatf("die %0d write 0x%04h from requester %0d: %s, expected SLVERR", die, addr, user,
                                           env.dies[die].axi.status_name(st)));
          if (st == AxiSlverr) refused++;
          env.dies[die].axi.read(addr, data, st, 4'(user));
          check(st == AxiSlverr && data == 0, $sformatf("die %0d read 0x%04h from requester %0d: %s data 0x%08h, expected SLVERR and 0",
                                                        die, addr, user, env.dies[die].axi.status_name(st), data));
        end
        read_all(die, after);
        foreach (after[j]) begin
          checks++;
          if (after[j] != prior[j]) begin
            changed++;
            error($sformatf("die %0d: word 0x%04h changed from 0x%08h to 0x%08h after foreign writes to 0x%04h", die,
                            RegD2dRole + 16'(4 * j), prior[j], after[j], addr));
          end
        end
      end

      progress($sformatf("die %0d: management writes to the read-only exchange words", die));
      for (int unsigned k = MapD2dRwWords; k < MapD2dWords; k++) begin
        logic [15:0] addr = RegD2dRole + 16'(4 * k);
        wr(die, addr, 32'hFFFF_FFFF, AxiSlverr);
      end
      read_all(die, after);
      foreach (after[j]) check(after[j] == prior[j], $sformatf("die %0d: word 0x%04h changed from 0x%08h to 0x%08h after writes to the read-only words",
                                                                die, RegD2dRole + 16'(4 * j), prior[j], after[j]));
      progress($sformatf("die %0d: writable words read back as written, read-only words 0 with the exchange still", die));
      check(prior[0] == ((die == 0) ? D2dRolePrimary : D2dRoleSecondary), $sformatf("die %0d role reads 0x%08h", die, prior[0]));
      check(prior[1] == 32'h0503 && prior[2] == 32'h1_2345 && prior[3] == 32'h6789 && prior[4] == 32'h800 &&
            prior[5] == 32'h1234 && prior[6] == 32'h11, $sformatf("die %0d writable words read back wrong", die));
    end
    $display("FIGURE foreign writes: %0d of %0d refused with SLVERR (target all), %0d words changed (target 0)", refused,
             2 * MapD2dWords * 15, changed);
  endtask
endclass

class d2d_role_write_test extends kpc_tb2_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_role_write_test");
  endfunction

  virtual task run();
    logic [31:0] data;
    longint unsigned at;

    env.link.up_enable = 1'b0;
    progress("reset both dies");
    start();

    for (int unsigned die = 0; die < 2; die++) begin
      int unsigned role = (die == 0) ? D2dRolePrimary : D2dRoleSecondary;
      int unsigned other = (die == 0) ? D2dRoleSecondary : D2dRolePrimary;
      progress($sformatf("die %0d: role written with capping off, then a role of 3", die));
      wr(die, RegD2dRole, role);
      rd_check(die, RegD2dRole, role, "role after a write with capping off");
      wr(die, RegD2dRole, 3, AxiSlverr);
      rd_check(die, RegD2dRole, role, "role after a write of 3");
      wr(die, RegCtrl, 32'd1 << CtrlCapEn, AxiSlverr);
      rd_check(die, RegCtrl, 0, "CTRL after capping on between a role write and its boundary");
    end

    wait_boundary(0, at);
    env.wait_cycles(4);
    for (int unsigned die = 0; die < 2; die++) begin
      int unsigned role = (die == 0) ? D2dRolePrimary : D2dRoleSecondary;
      int unsigned other = (die == 0) ? D2dRoleSecondary : D2dRolePrimary;
      rd_check(die, RegD2dStatus, role << D2dStatusRole, "role in force after the boundary", 32'h3 << D2dStatusRole);
      if (die == 0) rd_check(die, RegD2dReservation, 32'hFF_FFFF, "R after the primary role became active");
      progress($sformatf("die %0d: capping on, every role written", die));
      set_capping(die, 1'b1);
      wr(die, RegD2dRole, other, AxiSlverr);
      wr(die, RegD2dRole, D2dRoleStandalone, AxiSlverr);
      wr(die, RegD2dRole, role, AxiSlverr);
      wr(die, RegD2dRole, 3, AxiSlverr);
      rd_check(die, RegD2dRole, role, "role after writes with capping on");
    end

    wait_boundary(0, at);
    env.wait_cycles(4);
    for (int unsigned die = 0; die < 2; die++) begin
      int unsigned role = (die == 0) ? D2dRolePrimary : D2dRoleSecondary;
      rd_check(die, RegD2dStatus, role << D2dStatusRole, "role in force after a boundary with capping on",
               32'h3 << D2dStatusRole);
      progress($sformatf("die %0d: capping off, role back to standalone", die));
      set_capping(die, 1'b0);
      wr(die, RegD2dRole, D2dRoleStandalone);
      rd_check(die, RegD2dRole, D2dRoleStandalone, "role after a write with capping off again");
    end
    wait_boundary(0, at);
    env.wait_cycles(4);
    for (int unsigned die = 0; die < 2; die++)
      rd_check(die, RegD2dStatus, D2dRoleStandalone << D2dStatusRole, "role in force after the last boundary",
               32'h3 << D2dStatusRole);

    // Check that the former primary reads its exchange state as after reset
    for (logic [15:0] a = RegD2dReservation; a <= RegD2dStatus; a += 4)
      rd_check(0, a, 0, "exchange state after leaving the primary role");
    $display("FIGURE role writes: %0d checks, %0d errors (every role write with capping on refused with SLVERR and no change)",
             checks, errors);
  endtask
endclass
