// Register test: reset values, access rules, strobes, shadows, timebase, firewall

class kpc_reg_test extends kpc_test_base;
  kpc_reg_table tbl;
  logic [31:0] expect_val[int];   // mirror of writable registers, by table index
  int unsigned latency_checked = 0;

  function new(kpc_env env);
    super.new(env, "kpc_reg_test");
    tbl = new();
  endfunction

  // Check the response latency of the last access
  function void check_latency(axi_access_t acc);
    int unsigned lat;
    if (acc.status != AxiOkay && acc.status != AxiSlverr) return;
    lat = int'(acc.resp_cycle - acc.hs_cycle);
    latency_checked++;
    if (acc.write) begin
      check(lat == 3, $sformatf("write 0x%04h: BVALID %0d cycles after the request, expected 3", acc.addr, lat));
    end else if (acc.addr >= CounterBase && acc.addr < CounterBase + 16'h200 && acc.status == AxiOkay) begin
      check(lat >= 5 && lat <= 7, $sformatf("counter read 0x%04h: RVALID after %0d cycles, expected 5 to 7",
                                            acc.addr, lat));
    end else if (!(acc.addr >= CounterBase && acc.addr < CounterBase + 16'h200)) begin
      check(lat == 2, $sformatf("read 0x%04h: RVALID %0d cycles after AR, expected 2", acc.addr, lat));
    end
  endfunction

  task automatic wr_l(logic [15:0] addr, logic [31:0] data, axi_status_e expect_status = AxiOkay,
                      logic [3:0] strb = 4'hF, logic [3:0] user = RequesterMgmt);
    wr(addr, data, expect_status, strb, user);
    check_latency(env.axi.last_write);
  endtask

  task automatic rd_l(logic [15:0] addr, output logic [31:0] data, input axi_status_e expect_status = AxiOkay,
                      input logic [3:0] user = RequesterMgmt);
    rd(addr, data, expect_status, user);
    check_latency(env.axi.last_read);
    if (expect_status == AxiSlverr)
      check(data == 0, $sformatf("refused read 0x%04h by %0d returned 0x%08h, expected 0", addr, user, data));
  endtask

  // Legal random value for registers with value checks
  function logic [31:0] legal_value(int i);
    reg_desc_t r = tbl.regs[i];
    logic [31:0] v = $urandom & r.mask;
    case (r.name)
      "MODE": v = {19'h0, 1'($urandom), 4'($urandom_range(1, 8)), 2'b0, 2'($urandom_range(0, 2)), 2'b0,
                   2'($urandom_range(0, 2))};
      "PRED_SHIFT": begin
        int unsigned fast = $urandom_range(0, 4);
        v = {20'h0, 4'($urandom_range(fast + 1, 8)), 5'h0, 3'(fast)};
      end
      "SUST_WINDOW": v = $urandom_range(1, 64);
      "DISPATCH_LEVELS": v[3:0] = 4'($urandom_range(1, 15));
      "D2D_ROLE": v = $urandom_range(D2dRoleStandalone, D2dRoleSecondary);
      default: if (r.name.substr(0, 5) == "VF_MIN") v = 0;
    endcase
    return v;
  endfunction

  function bit skip_generic(reg_desc_t r);
    return r.name == "CTRL" || r.name == "WINDOW_CYCLES" || r.name == "PERIOD_WINDOWS" ||
           r.name == "BUCKET_WINDOWS" || r.name.substr(0, 5) == "VF_MIN";
  endfunction

  // Reset value of every register
  task automatic check_reset_values();
    logic [31:0] data;
    progress($sformatf("reset values of %0d registers", tbl.regs.size()));
    foreach (tbl.regs[i]) begin
      rd_l(tbl.regs[i].addr, data);
      // Dispatch-below-15 counters run from reset while idle cores sit at the wake level
      if (tbl.regs[i].addr >= counter_addr(32) && tbl.regs[i].addr <= counter_addr(63)) begin
        check(data <= env.vif.cycle - env.release_cycle, $sformatf("%s reads %0d, more than the %0d cycles since reset",
                                                                   tbl.regs[i].name, data, env.vif.cycle - env.release_cycle));
        continue;
      end
      check(data == tbl.regs[i].reset, $sformatf("%s reset value 0x%08h, expected 0x%08h", tbl.regs[i].name,
                                                 data, tbl.regs[i].reset));
      if (tbl.regs[i].access != AccRO) expect_val[i] = tbl.regs[i].reset;
    end
  endtask

  // Unmapped addresses and ignored address bits
  task automatic check_unmapped();
    logic [15:0] addrs[$] = '{16'h009C, 16'h00D4, 16'h00FC, 16'h0180, 16'h01FC, 16'h0640, 16'h06FC,
                              16'h0E10, 16'h0FFC, 16'h1000, 16'h7FFC, 16'h8028, 16'h8FFC, 16'hF028,
                              16'hFFFC, 16'h4000};
    logic [31:0] data;
    progress("unmapped addresses");
    foreach (addrs[i]) begin
      check(tbl.find(addrs[i]) < 0, $sformatf("test list error, 0x%04h is mapped", addrs[i]));
      rd_l(addrs[i], data, AxiSlverr);
      wr_l(addrs[i], $urandom, AxiSlverr);
    end
    for (int b = 1; b < 4; b++) rd_check(16'(RegId + b), KpcIdValue, "ID with address bits 1:0 set");
    wr_l(16'(dom_addr(1, DomHoldTime) + 2), 32'h0000_0321);
    rd_check(dom_addr(1, DomHoldTime), 32'h321, "HOLD_TIME written with address bits 1:0 set");
    expect_val[tbl.find(dom_addr(1, DomHoldTime))] = 32'h321;
  endtask

  // Every writable register with full strobes, then random strobes
  task automatic check_rw();
    logic [31:0] data, v, bytes;
    int order[$];
    progress("read and write of every writable register");
    foreach (tbl.regs[i]) if (tbl.regs[i].access == AccRW && !skip_generic(tbl.regs[i])) order.push_back(i);
    order.shuffle();
    foreach (order[k]) begin
      int i = order[k];
      v = legal_value(i);
      wr_l(tbl.regs[i].addr, v | (~tbl.regs[i].mask & $urandom));
      expect_val[i] = v;
    end
    order.shuffle();
    foreach (order[k]) begin
      int i = order[k];
      rd_l(tbl.regs[i].addr, data);
      check(data == expect_val[i], $sformatf("%s read 0x%08h, expected 0x%08h", tbl.regs[i].name, data,
                                             expect_val[i]));
    end

    progress("byte strobes");
    for (int n = 0; n < 120; n++) begin
      int i = order[$urandom_range(0, order.size() - 1)];
      logic [3:0] strb = 4'($urandom);
      if (tbl.regs[i].checked) continue;
      v = $urandom;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      // A wake level of 0 is refused, which kpc_idle_wake checks
      if (tbl.regs[i].name == "DISPATCH_LEVELS" && (((expect_val[i] & ~bytes) | (v & bytes)) & 32'hF) == 0) continue;
      wr_l(tbl.regs[i].addr, v, AxiOkay, strb);
      expect_val[i] = ((expect_val[i] & ~bytes) | (v & bytes)) & tbl.regs[i].mask;
      rd_l(tbl.regs[i].addr, data);
      check(data == expect_val[i], $sformatf("%s after strobe %b: read 0x%08h, expected 0x%08h",
                                             tbl.regs[i].name, strb, data, expect_val[i]));
    end
  endtask

  // Read-only registers refuse writes and keep their value
  task automatic check_ro();
    logic [31:0] prior, after;
    progress("writes to read-only registers");
    foreach (tbl.regs[i]) begin
      if (tbl.regs[i].access != AccRO) continue;
      if (tbl.regs[i].addr >= CounterBase && tbl.regs[i].addr < CounterBase + 16'h200 && (i % 8) != 0) continue;
      rd_l(tbl.regs[i].addr, prior);
      wr_l(tbl.regs[i].addr, ~prior, AxiSlverr);
      rd_l(tbl.regs[i].addr, after);
      if (!tbl.regs[i].live)
        check(after == prior, $sformatf("%s changed from 0x%08h to 0x%08h by a refused write",
                                         tbl.regs[i].name, prior, after));
    end
  endtask

  // Value checks of the timebase, MODE and SUST_WINDOW
  task automatic check_value_rules();
    progress("value checks");
    wr_l(RegWindowCycles, 199, AxiSlverr);
    wr_l(RegWindowCycles, 0, AxiSlverr);
    wr_l(RegPeriodWindows, 9, AxiSlverr);
    rd_check(RegWindowCycles, 400, "WINDOW_CYCLES after refused writes");
    rd_check(RegPeriodWindows, 100, "PERIOD_WINDOWS after refused write");
    wr_l(RegPeriodWindows, 10);
    wr_l(RegWindowCycles, 399, AxiSlverr);
    wr_l(RegWindowCycles, 32'h0000_00C7, AxiOkay, 4'b0001);
    rd_check(RegWindowCycles, 32'h1C7, "WINDOW_CYCLES after low-byte write");
    wr_l(RegWindowCycles, 32'h0, AxiSlverr, 4'b0010);
    rd_check(RegWindowCycles, 32'h1C7, "WINDOW_CYCLES after refused high-byte write");
    wr_l(RegPeriodWindows, 32'h0000_0000, AxiSlverr, 4'b0001);
    wr_l(RegBucketWindows, 0, AxiSlverr);
    wr_l(RegBucketWindows, 32'hFFFF_0000, AxiSlverr, 4'b0011);
    rd_check(RegBucketWindows, 1000, "BUCKET_WINDOWS after refused writes");
    wr_l(RegBucketWindows, 32'h0, AxiOkay, 4'b0000);
    rd_check(RegBucketWindows, 1000, "BUCKET_WINDOWS after a write without strobes");

    wr_l(RegMode, 32'h0000_0100);
    wr_l(RegMode, 32'h0000_0103, AxiSlverr);
    wr_l(RegMode, 32'h0000_0130, AxiSlverr);
    wr_l(RegMode, 32'h0000_0000, AxiSlverr);
    wr_l(RegMode, 32'h0000_0900, AxiSlverr);
    wr_l(RegMode, 32'h0000_0F00, AxiSlverr);
    wr_l(RegMode, 32'h0000_0000, AxiSlverr, 4'b0010);
    rd_check(RegMode, 32'h100, "MODE after refused writes");
    wr_l(RegMode, 32'h0000_0822);
    rd_check(RegMode, 32'h822, "MODE");
    wr_l(RegMode, 32'h0000_0100);

    wr_l(RegSustWindow, 0, AxiSlverr);
    wr_l(RegSustWindow, 65, AxiSlverr);
    wr_l(RegSustWindow, 127, AxiSlverr);
    wr_l(RegSustWindow, 64);
    rd_check(RegSustWindow, 64, "SUST_WINDOW");
    wr_l(RegSustWindow, 1);
    rd_check(RegSustWindow, 1, "SUST_WINDOW");

    // Wake level 0 is refused, and a write is judged on the bytes it strobes
    wr_l(RegDispatchLevels, 32'h0000_0A00, AxiSlverr);
    rd_check(RegDispatchLevels, 32'h0404, "DISPATCH_LEVELS after a refused wake level of 0");
    wr_l(RegDispatchLevels, 32'h0000_0B00, AxiSlverr, 4'b0001);
    wr_l(RegDispatchLevels, 32'h0000_0BF0, AxiSlverr, 4'b0011);
    rd_check(RegDispatchLevels, 32'h0404, "DISPATCH_LEVELS after refused strobed writes");
    wr_l(RegDispatchLevels, 32'h0000_0A00, AxiOkay, 4'b0010);
    rd_check(RegDispatchLevels, 32'h0A04, "DISPATCH_LEVELS after a THROTTLE-only write");
    wr_l(RegDispatchLevels, 32'h0000_0001, AxiOkay, 4'b0001);
    rd_check(RegDispatchLevels, 32'h0A01, "DISPATCH_LEVELS with wake level 1");
    wr_l(RegDispatchLevels, 32'h0000_0404);
    rd_check(RegDispatchLevels, 32'h0404, "DISPATCH_LEVELS restored");
  endtask

  // Read the register while a write to it is in flight
  task automatic check_collisions();
    logic [15:0] addr = dom_addr(2, DomHoldTime);
    logic [31:0] old_val, new_val, data;
    axi_status_e st_w, st_r;
    progress("read and write of one register at once");
    for (int n = 0; n < 40; n++) begin
      rd(addr, old_val);
      new_val = 32'($urandom_range(0, 65535));
      fork
        env.axi.write(addr, new_val, st_w);
        begin
          env.wait_cycles($urandom_range(0, 6));
          env.axi.read(addr, data, st_r);
        end
      join
      if (env.axi.last_read.hs_cycle >= env.axi.last_write.hs_cycle + 2)
        check(data == new_val, $sformatf("read with AR in cycle %0d of the write returned 0x%0h, expected new 0x%0h",
                                         int'(env.axi.last_read.hs_cycle - env.axi.last_write.hs_cycle), data, new_val));
      else
        check(data == old_val, $sformatf("read with AR %0d cycles from the write returned 0x%0h, expected old 0x%0h",
                                         int'(env.axi.last_read.hs_cycle) - int'(env.axi.last_write.hs_cycle), data, old_val));
    end
  endtask

  // Shift pair refusals on the merged value, then management-only access to every prediction word
  task automatic check_pred_rules();
    logic [15:0] words[$] = '{RegPredShift, RegPredMask, RegPredDisp};
    logic [31:0] data;
    progress("prediction shift refusals");
    wr_l(RegPredShift, 32'h0000_0502);
    wr_l(RegPredShift, 32'h0000_0005, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0906, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0900, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0F00, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0000, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0303, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0204, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0104, AxiSlverr);
    wr_l(RegPredShift, 32'h0000_0807, AxiSlverr);
    rd_check(RegPredShift, 32'h0502, "PRED_SHIFT after refused pairs");
    wr_l(RegPredShift, 32'h0000_0005, AxiSlverr, 4'b0001);
    wr_l(RegPredShift, 32'h0000_0000, AxiSlverr, 4'b0010);
    wr_l(RegPredShift, 32'h0000_0200, AxiSlverr, 4'b0010);
    rd_check(RegPredShift, 32'h0502, "PRED_SHIFT after refused strobed writes");
    wr_l(RegPredShift, 32'hFFFF_FFF8, AxiOkay, 4'b0001);
    rd_check(RegPredShift, 32'h0500, "PRED_SHIFT after FAST 0 with reserved bits set");
    wr_l(RegPredShift, 32'h0000_F100, AxiOkay, 4'b0010);
    rd_check(RegPredShift, 32'h0100, "PRED_SHIFT after SLOW 1 with reserved bits set");
    wr_l(RegPredShift, 32'h0000_0001, AxiSlverr, 4'b0001);
    wr_l(RegPredShift, 32'h0000_0804);
    rd_check(RegPredShift, 32'h0804, "PRED_SHIFT at FAST 4 and SLOW 8");
    wr_l(RegPredShift, 32'h0000_0000, AxiOkay, 4'b0000);
    rd_check(RegPredShift, 32'h0804, "PRED_SHIFT after a write without strobes");
    wr_l(RegPredShift, 32'h0000_0305, AxiSlverr, 4'b0011);
    wr_l(RegPredShift, 32'h0000_0502);
    rd_check(RegPredShift, 32'h0502, "PRED_SHIFT restored");
    expect_val[tbl.find(RegPredShift)] = 32'h0502;

    progress("prediction words refused to every requester but management");
    for (int d = 0; d < MaxDomains; d++) words.push_back(dom_addr(d, DomPred));
    words.push_back(RegMode);
    foreach (words[k]) begin
      int i = tbl.find(words[k]);
      logic [31:0] prior;
      rd(words[k], prior);
      for (int id = 0; id < 16; id++) begin
        if (id == RequesterMgmt) continue;
        wr_l(words[k], ~prior, AxiSlverr, 4'hF, 4'(id));
        rd_l(words[k], data, AxiSlverr, 4'(id));
      end
      rd_check(words[k], prior, $sformatf("%s after writes by every other requester", tbl.regs[i].name));
      if (words[k] != RegMode)
        check(prior == expect_val[i], $sformatf("%s read 0x%08h, expected 0x%08h", tbl.regs[i].name, prior,
                                                expect_val[i]));
    end
  endtask

  // CTRL enables other than DVFS_EN
  task automatic check_ctrl_enables();
    logic [31:0] values[4] = '{32'h8, 32'hB, 32'h3, 32'h0};
    progress("CTRL droop, capping and guard enables");
    foreach (values[i]) begin
      wr_l(RegCtrl, values[i]);
      rd_check(RegCtrl, values[i], $sformatf("CTRL after writing 0x%0h", values[i]));
    end
  endtask

  // V/F table and DVFS enable rules
  task automatic check_dvfs_rules();
    logic [31:0] data;
    int unsigned waited = 0;
    progress("V/F table and DVFS enable");
    for (int r = NumRatios - 1; r >= 0; r--) wr_l(vf_addr(r), 32'(vf_reset(r)));
    rd_check(RegStatus, 32'h20, "STATUS.VF_OK with an increasing table", 32'h20);
    wr_l(vf_addr(10), 32'd255);
    env.wait_cycles(2);
    rd_check(RegStatus, 32'h0, "STATUS.VF_OK with a decreasing table", 32'h20);
    wr_l(RegCtrl, 32'h4, AxiSlverr);
    rd_check(RegCtrl, 32'h0, "CTRL after a refused DVFS enable");
    wr_l(vf_addr(10), 32'(vf_reset(10)));
    env.wait_cycles(2);
    rd_check(RegStatus, 32'h20, "STATUS.VF_OK restored", 32'h20);
    wr_l(RegCtrl, 32'h4);
    rd_check(RegCtrl, 32'h4, "CTRL with DVFS enabled");
    wr_l(vf_addr(5), 32'(vf_reset(5)), AxiSlverr);
    wr_l(RegCtrl, 32'h0);
    do begin
      rd(RegStatus, data);
      waited += 20;
      env.wait_cycles(20);
    end while (data[StatusDvfsActive] && waited < 20000);
    check(!data[StatusDvfsActive], "STATUS.DVFS_ACTIVE still 1 20,000 cycles after the disable");
    wr_l(vf_addr(5), 32'(vf_reset(5)));
  endtask

  // Timebase and MODE shadows across the first boundary
  task automatic check_shadows();
    longint unsigned boundary, sampled;
    logic [31:0] data;
    axi_status_e st;
    bit seen_new = 0;
    progress("shadowed registers across the first period boundary");
    boundary = env.release_cycle + 39999;
    check(env.vif.cycle + 600 < boundary, "register checks ran past the first boundary");

    // Pending timebase, read back at once
    wr_l(RegBucketWindows, 1000);
    wr_l(RegPeriodWindows, 20);
    wr_l(RegWindowCycles, 200);
    rd_check(RegWindowCycles, 200, "pending WINDOW_CYCLES");
    rd_check(RegPeriodWindows, 20, "pending PERIOD_WINDOWS");
    rd_check(RegPeriodRecip, 167772, "PERIOD_RECIP before the boundary");
    rd_check(RegStatus, 32'h40, "STATUS.TB_PENDING after a timebase write", 32'h40);
    wr_l(RegMode, 32'h0000_0400);
    rd_check(RegMode, 32'h400, "pending MODE.PARTS");
    rd(part_addr(2, PartDemand), data, AxiSlverr, 4'd2);

    // Poll PERIOD_RECIP across the boundary
    while (env.vif.cycle + 40 < boundary) env.wait_cycles(1);
    while (env.vif.cycle < boundary + 40) begin
      env.axi.read(RegPeriodRecip, data, st);
      sampled = env.axi.last_read.hs_cycle + 1;
      if (sampled <= boundary)
        check(data == 167772, $sformatf("PERIOD_RECIP sampled %0d cycles before the boundary read %0d, expected 167772",
                                        int'(boundary - sampled), data));
      else begin
        check(data == 838860, $sformatf("PERIOD_RECIP sampled %0d cycles after the boundary read %0d, expected 838860",
                                        int'(sampled - boundary), data));
        seen_new = 1;
      end
    end
    check(seen_new, "no read sampled after the boundary");
    rd_check(RegStatus, 32'h0, "STATUS.TB_PENDING after the boundary", 32'h40);
    rd_check(part_addr(2, PartDemand), expect_val[tbl.find(part_addr(2, PartDemand))],
             "partition 2 reads its DEMAND after PARTS 4 became active", '1, AxiOkay, 4'd2);
    rd(part_addr(4, PartDemand), data, AxiSlverr, 4'd4);

    // Next boundary with the new timebase
    boundary += 4000;
    wr_l(RegMode, 32'h0000_0200);
    while (env.vif.cycle + 4 < boundary) begin
      env.axi.read(part_addr(3, PartWeight), data, st, 4'd3);
      if (env.axi.last_read.hs_cycle + 3 < boundary)
        check(st == AxiOkay, $sformatf("partition 3 lost access %0d cycles before the boundary",
                                       int'(boundary - env.axi.last_read.hs_cycle)));
    end
    env.wait_cycles(8);
    rd(part_addr(3, PartWeight), data, AxiSlverr, 4'd3);
    rd(RegId, data, AxiSlverr, 4'd3);
    rd_check(RegId, KpcIdValue, "ID read by partition 1", '1, AxiOkay, 4'd1);
    progress($sformatf("second boundary expected at cycle %0d", boundary));
  endtask

  // Requester IDs with partitions 0 and 1 in use
  task automatic check_firewall();
    logic [31:0] data, prior;
    progress("requester IDs");
    for (int id = 9; id < 16; id++) begin
      for (int n = 0; n < 6; n++) begin
        int i = $urandom_range(0, tbl.regs.size() - 1);
        rd_l(tbl.regs[i].addr, data, AxiSlverr, 4'(id));
        if (tbl.regs[i].access == AccRW && !tbl.regs[i].live) begin
          rd(tbl.regs[i].addr, prior);
          wr_l(tbl.regs[i].addr, ~prior, AxiSlverr, 4'hF, 4'(id));
          rd_check(tbl.regs[i].addr, prior, $sformatf("%s after a write by ID %0d", tbl.regs[i].name, id));
        end
      end
      rd_l(RegId, data, AxiSlverr, 4'(id));
    end

    for (int p = 0; p < MaxParts; p++) begin
      bit in_use = p < 2;
      logic [3:0] id = 4'(p);
      rd_l(RegId, data, in_use ? AxiOkay : AxiSlverr, id);
      if (in_use) check(data == KpcIdValue, $sformatf("ID read by partition %0d returned 0x%08h", p, data));
      rd_l(RegCtrl, data, AxiSlverr, id);
      rd_l(dom_addr(0, DomHoldTime), data, AxiSlverr, id);
      rd_l(core_map_addr(p), data, AxiSlverr, id);
      foreach (tbl.regs[i]) begin
        if (tbl.regs[i].page != p) continue;
        rd_l(tbl.regs[i].addr, data, in_use ? AxiOkay : AxiSlverr, id);
        if (in_use && tbl.regs[i].access == AccRW)
          check(data == expect_val[i], $sformatf("%s read by its partition 0x%08h, expected 0x%08h",
                                                 tbl.regs[i].name, data, expect_val[i]));
        if (tbl.regs[i].access == AccRW) begin
          logic [31:0] v = (tbl.regs[i].name.substr(3, 8) == "WEIGHT") ? ($urandom & 32'hFF) : ($urandom & tbl.regs[i].mask);
          bit allowed = in_use && tbl.regs[i].part_wr;
          wr_l(tbl.regs[i].addr, v, allowed ? AxiOkay : AxiSlverr, 4'hF, id);
          if (allowed) expect_val[i] = v & tbl.regs[i].mask;
          rd_check(tbl.regs[i].addr, expect_val[i], $sformatf("%s after a write by partition %0d", tbl.regs[i].name, p));
        end else begin
          wr_l(tbl.regs[i].addr, $urandom, AxiSlverr, 4'hF, id);
        end
      end
      // Another partition's page
      for (int q = 0; q < MaxParts; q++) begin
        int i = tbl.find(part_addr(q, PartDemand));
        if (q == p) continue;
        rd_l(part_addr(q, PartDemand), data, AxiSlverr, id);
        wr_l(part_addr(q, PartDemand), $urandom, AxiSlverr, 4'hF, id);
        rd_check(part_addr(q, PartDemand), expect_val[i], $sformatf("P%0d.DEMAND after a write by partition %0d", q, p));
      end
      wr_l(dom_addr(0, DomHoldTime), $urandom, AxiSlverr, 4'hF, id);
      rd_check(dom_addr(0, DomHoldTime), expect_val[tbl.find(dom_addr(0, DomHoldTime))],
               $sformatf("HOLD_TIME after a write by partition %0d", p));
    end
  endtask

  // Release stagger: management only, 16 bits, honoured per byte
  task automatic check_release_stagger();
    int i = tbl.find(RegReleaseStagger);
    logic [31:0] data;
    progress("RELEASE_STAGGER refused to every requester but management");
    check(i >= 0, "RELEASE_STAGGER missing from the register table");
    rd_check(RegReleaseStagger, expect_val[i], "RELEASE_STAGGER before the foreign writes");
    for (int id = 0; id < 16; id++) begin
      if (id == RequesterMgmt) continue;
      wr_l(RegReleaseStagger, ~expect_val[i], AxiSlverr, 4'hF, 4'(id));
      wr_l(RegReleaseStagger, 32'h0000_0000, AxiSlverr, 4'b0001, 4'(id));
      rd_l(RegReleaseStagger, data, AxiSlverr, 4'(id));
      rd_check(RegReleaseStagger, expect_val[i], $sformatf("RELEASE_STAGGER after writes by ID %0d", id));
    end

    progress("RELEASE_STAGGER written by management");
    wr_l(RegReleaseStagger, 32'hFFFF_1234);
    rd_check(RegReleaseStagger, 32'h1234, "RELEASE_STAGGER with reserved bits written");
    wr_l(RegReleaseStagger, 32'h0000_00A7, AxiOkay, 4'b0001);
    rd_check(RegReleaseStagger, 32'h12A7, "RELEASE_STAGGER after a low-byte write");
    wr_l(RegReleaseStagger, 32'h0000_C500, AxiOkay, 4'b0010);
    rd_check(RegReleaseStagger, 32'hC5A7, "RELEASE_STAGGER after a high-byte write");
    wr_l(RegReleaseStagger, 32'h5A5A_0000, AxiOkay, 4'b1100);
    rd_check(RegReleaseStagger, 32'hC5A7, "RELEASE_STAGGER after a write to reserved bytes only");
    wr_l(RegReleaseStagger, 32'h0, AxiOkay, 4'b0000);
    rd_check(RegReleaseStagger, 32'hC5A7, "RELEASE_STAGGER after a write without strobes");
    wr_l(RegReleaseStagger, 32'h0);
    rd_check(RegReleaseStagger, 32'h0, "RELEASE_STAGGER at 0");

    // Foreign writes against a management value other than the reset value
    for (int id = 0; id < 16; id++) begin
      if (id == RequesterMgmt) continue;
      wr_l(RegReleaseStagger, 32'h0000_FFFF, AxiSlverr, 4'hF, 4'(id));
    end
    rd_check(RegReleaseStagger, 32'h0, "RELEASE_STAGGER at 0 after writes by every other requester");
    wr_l(RegReleaseStagger, 32'd64);
    rd_check(RegReleaseStagger, 32'd64, "RELEASE_STAGGER restored");
    expect_val[i] = 32'd64;
  endtask

  // First period boundary after the current cycle, from the register mirror's timebase
  function longint unsigned next_boundary();
    longint unsigned period = longint'(env.reg_ref.win) * longint'(env.reg_ref.per);
    longint unsigned b = env.reg_ref.last_period_cycle;
    while (b <= env.vif.cycle) b += period;
    return b;
  endfunction

  // Interrupt status bit 8 through a core mapped to a partition not in use.
  // The map error is produced by the allocator, so capping is enabled here.
  task automatic check_w1c();
    int unsigned settle = 2100;
    longint unsigned boundary;
    progress("IRQ_STATUS write-one-to-clear");
    wr_l(RegCtrl, 32'h2);
    for (int c = 0; c < MaxCores; c++) wr_l(core_map_addr(c), 32'd0);
    wr_l(RegIrqEn, 32'h100);
    check(env.reg_ref.periods > 0, "no period boundary seen before the interrupt check");
    boundary = next_boundary();
    progress($sformatf("core map with every core in partition 0 active from the boundary at cycle %0d", boundary));
    while (env.vif.cycle < boundary + settle) env.wait_cycles(1);
    boundary = next_boundary();
    wr_l(RegIrqStatus, 32'h3FF);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS bit 8 cleared with every core in partition 0", 32'h100);
    check(env.vif.irq == 1'b0, "interrupt high with IRQ_STATUS bit 8 clear");
    wr_l(core_map_addr(5), 32'd6);
    rd_check(core_map_addr(5), 32'd6, "pending CORE_MAP");
    check(next_boundary() == boundary, "CORE_MAP write of core 5 ran past the boundary it was meant for");
    env.wait_cycles(2);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS bit 8 before the map becomes active", 32'h100);
    check(env.vif.irq == 1'b0, "interrupt high before the map becomes active");
    while (env.vif.cycle < boundary + settle) env.wait_cycles(1);
    rd_check(RegIrqStatus, 32'h100, "IRQ_STATUS bit 8 with core 5 in a partition not in use", 32'h100);
    check(env.vif.irq == 1'b1, "interrupt low with IRQ_STATUS bit 8 set and enabled");
    wr_l(RegIrqStatus, 32'h100);
    rd_check(RegIrqStatus, 32'h100, "IRQ_STATUS bit 8 cleared while its cause is present", 32'h100);
    wr_l(core_map_addr(5), 32'd1);
    boundary = next_boundary();
    while (env.vif.cycle < boundary + settle) env.wait_cycles(1);
    rd_check(RegIrqStatus, 32'h100, "IRQ_STATUS bit 8 holds after the cause ends", 32'h100);
    wr_l(RegIrqStatus, 32'h0FF);
    rd_check(RegIrqStatus, 32'h100, "IRQ_STATUS bit 8 after writing 0 to it", 32'h100);
    wr_l(RegIrqStatus, 32'h100);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS bit 8 after the clear", 32'h100);
    env.wait_cycles(2);
    check(env.vif.irq == 1'b0, "interrupt high after the status was cleared");
    wr_l(RegIrqEn, 32'h0);
    wr_l(RegCtrl, 32'h0);
  endtask

  virtual task run();
    foreach (env.core[c]) env.core[c].evt_en = 1'b0;
    progress("reset");
    start();
    check_reset_values();
    check_unmapped();
    check_value_rules();
    check_rw();
    check_ro();
    check_collisions();
    check_shadows();
    check_firewall();
    check_pred_rules();
    check_release_stagger();
    check_ctrl_enables();
    check_dvfs_rules();
    check_w1c();
    progress($sformatf("%0d response latencies checked", latency_checked));
  endtask
endclass
