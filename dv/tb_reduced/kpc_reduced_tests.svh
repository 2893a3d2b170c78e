// Layout top tests

// Wait until the handshake log of domain 0 holds a number of entries
task automatic wait_handshakes(int unsigned entries, int unsigned limit, string what);
  longint deadline = now() + limit;
  while (hs_log[0].size() < entries && now() < deadline) @(negedge clk);
  repeat (4) @(negedge clk);
  check(hs_log[0].size() == entries, $sformatf("%s: %0d handshakes logged in %0d cycles, expected %0d",
                                               what, hs_log[0].size(), limit, entries));
endtask

function automatic string log_text(int unsigned first, int unsigned last);
  string text = "";
  for (int unsigned i = first; i < last && i < hs_log[0].size(); i++)
    text = {text, (i == first) ? "" : " ", hs_log[0][i]};
  return text;
endfunction

// Check the sequencer state of domain 0 at rest on a ratio
task automatic expect_state(int unsigned ratio, string what);
  logic [31:0] state;
  logic [31:0] flags;
  reg_read(dom_addr(0, DomState), state);
  check_value($sformatf("%s, STATE(0) (ratio, ratio next, F_BUSY, VCODE = need(%0d))", what, ratio),
              {8'(vf_need(ratio)), 7'd0, 1'b0, 2'd0, 6'(ratio), 2'd0, 6'(ratio)}, state);
  check(state[31:24] >= vf_min(state[5:0]),
        $sformatf("%s: VCODE %0d below VF_MIN %0d of ratio %0d", what, state[31:24], vf_min(state[5:0]),
                  state[5:0]));
  reg_read(dom_addr(0, DomFlags), flags);
  check(!flags[FlagsTimeoutBit], $sformatf("%s: FLAGS(0).TIMEOUT set, FLAGS = 0x%0h", what, flags));
  note($sformatf("%s: STATE(0) = 0x%08h, handshakes %s", what, state, log_text(0, hs_log[0].size())));
endtask

// Handshakes of one step, in launch order, with V a voltage code and F a ratio
task automatic expect_step(int unsigned from, string expected, string what);
  check(log_text(from, hs_log[0].size()) == expected,
        $sformatf("%s: handshakes \"%s\", expected \"%s\"", what, log_text(from, hs_log[0].size()),
                  expected));
endtask

// Peers that acknowledge in the first cycle of the request
//
// HS_TIMEOUT 50 and DVFS_EN after reset. The domain resynchronizes (top
// code, boot ratio, need of the boot ratio), then follows the ceiling that
// the PI loops publish at each period strobe while capping is off, and a
// thermal warn that caps it at THERM_RATIO.CEIL (16).
task automatic ack_test();
  localparam int unsigned HsTimeout = 50;
  logic [31:0] data;
  longint strobe;
  int unsigned mark;
  int unsigned ceilings[3] = '{30, 12, 40};
  string expected;

  set_peers(0, 0);
  note("peers acknowledge and release in the cycle they see the request change");
  reg_set(RegHsTimeout, HsTimeout);
  reg_set(RegPeriodWindows, 10);
  expect_timebase_load(39_999, 400, 10);

  // Resynchronization
  reg_set(RegCtrl, bit_mask(CtrlDvfsEn));
  note("DVFS_EN set, resynchronization");
  wait_handshakes(3, 2_000, "resynchronization");
  expected = $sformatf("V%0d F20 V%0d", vf_need(63), vf_need(20));
  expect_step(0, expected, "resynchronization from reset, boot ratio 20");

  // The channels settle for HS_TIMEOUT cycles from cycle 0, so the top code
  // is decided in cycle 50 and requested in 51. The next launch follows in
  // r + 3: acknowledge seen in r, req low in r + 1, idle and decision in r + 2.
  foreach (hs_cycle[0][i])
    check_value($sformatf("cycle of request %0d of the resynchronization (%s)", i, hs_log[0][i]),
                HsTimeout + 1 + 3 * i, hs_cycle[0][i]);
  expect_state(20, "after resynchronization");
  reg_read(RegStatus, data);
  check(data[StatusDvfsActive],
        $sformatf("STATUS.DVFS_ACTIVE low after resynchronization, STATUS = 0x%02h", data));

  // Raise, lowering and raise through the published ceiling
  foreach (ceilings[i]) begin
    int unsigned ceiling = ceilings[i];
    int unsigned from = hs_log[0].size();
    int unsigned ratio_before = cg_peer[0].value;
    reg_set(RegRatioLimits, {18'd0, 6'(ceiling), 2'd0, 6'd8});
    strobe = next_period_strobe(now());
    note($sformatf("RATIO_LIMITS ceiling %0d, published at the period strobe in cycle %0d", ceiling, strobe));
    wait_cycle(strobe);
    wait_handshakes(from + 2, 500, $sformatf("ceiling %0d", ceiling));
    expected = (ceiling > ratio_before) ? $sformatf("V%0d F%0d", vf_need(ceiling), ceiling) :
        $sformatf("F%0d V%0d", ceiling, vf_need(ceiling));
    expect_step(from, expected, $sformatf("ratio %0d to ceiling %0d", ratio_before, ceiling));
    expect_state(ceiling, $sformatf("after ceiling %0d", ceiling));
  end

  // Thermal warn on sensor 0 caps the domain at 16, and its end restores 40
  mark = hs_log[0].size();
  sensor[0] = 12'hD00;
  note("sensor 0 at 0xD00, above its warn threshold 0xC00");
  wait_handshakes(mark + 2, 500, "thermal warn");
  expect_step(mark, $sformatf("F16 V%0d", vf_need(16)), "warn with ratio 40 and THERM_RATIO.CEIL 16");
  expect_state(16, "under the warn");
  mark = hs_log[0].size();
  sensor[0] = CoolCode;
  note("sensor 0 back at 0x300");
  wait_handshakes(mark + 2, 500, "end of the warn");
  expect_step(mark, $sformatf("V%0d F40", vf_need(40)), "end of the warn, request 40");
  expect_state(40, "after the warn");

  // Every handshake closed, none timed out
  check(!vr_req[0].req && !cg_req[0].req && !vr_rsp[0].ack && !cg_rsp[0].lock,
        "a request or acknowledge still high at the end");
  check_value("regulator handshakes completed", 7, vr_peer[0].done);
  check_value("clock handshakes completed", 6, cg_peer[0].done);
  reg_read(RegIrqStatus, data);
  check(!data[IrqTimeoutBit], $sformatf("IRQ_STATUS.TIMEOUT set, IRQ_STATUS = 0x%04h", data));
  note($sformatf("%0d rail checks against VF_MIN of the clock ratio", rail_checks));
  check(rail_checks > 10_000, "rail check did not run");
endtask

// Unmapped core with its guard flag set, partition 0 below its budget
//
// Expected PRATIO(0), from Budget allocation and PI loops and frequency map:
// core 0 names partition 6, which the one-partition build does not have, so
// it belongs to no partition. Its budget is 0, its average (about 3000, from
// deltas of 3000 with weight 64 and shift 6) is reserved as R_u, and its
// guard cap steps down because 3000 > 0 + GUARD_MARGIN 0. Core 1 alone forms
// partition 0. Its claim is 0 (no events, leakage table 0), so the floor
// phase grants 0 and the surplus phase grants the whole demand, 20480, which
// fits in B = 40960 - R_u. The single core takes the partition budget as
// its residue, so G[0] = 20480 and part_avg[0] = 0 in every period, e = 20480.
// Core 1 is never guarded (E 0 is not above B), domain 0 is neither held nor
// throttled, so H[0] = 0. With KP 0 there is no windup, and with KI 4096 and
// GAIN_SHIFT 12 each update adds D = e to the integrator, clamped at 65536.
// The ratio is 8 + floor((I * 32 + 32768) / 65536).
//
//   update  I      ratio
//   1       20480  18 (0x12)
//   2       40960  28 (0x1C)
//   3       61440  38 (0x26)
//   4..6    65536  40 (0x28)
task automatic guard_test();
  localparam int unsigned Updates = 6;
  localparam int unsigned Demand = 20 * 1024;
  localparam int unsigned SocketLimit = 40 * 1024;
  localparam int unsigned Ki = 4096;
  localparam int unsigned GainShift = 12;
  localparam int unsigned Floor = 8;
  localparam int unsigned Ceiling = 40;
  localparam int unsigned Delta = 3000;
  localparam int unsigned ReadOffset = 2400;
  longint integrator = 0;
  longint error_value = Demand;
  logic [31:0] data;
  logic [31:0] ratio;
  logic [31:0] previous = 0;
  longint strobe;
  string sequence_text = "";

  set_peers(4, 2);
  core_on = '{1'b1, 1'b1};
  core_offset = '{100, 100};
  core_delta = '{Delta, 0};

  note("timebase 1200 x 4, weight 64 >> 6, guard margin 0, KI 4096 >> 12, ratios 8 to 40");
  reg_set(RegWindowCycles, 1200);
  reg_set(RegPeriodWindows, 4);
  expect_timebase_load(39_999, 1200, 4);
  reg_set(weight_addr(0), 64);
  reg_set(RegWeightShift, 6);
  reg_set(RegIdleThr, 0);
  reg_set(RegGuardMargin, 0);
  reg_set(RegKp, 0);
  reg_set(RegKi, Ki);
  reg_set(RegGainShift, GainShift);
  reg_set(RegRatioLimits, {18'd0, 6'(Ceiling), 2'd0, 6'(Floor)});
  note("one partition, CORE_MAP(0) = 6, CORE_MAP(1) = 0, DEMAND(0) 20 W, SOCKET_LIMIT 40 W");
  reg_set(RegMode, 32'h100);
  reg_set(core_map_addr(0), 6);
  reg_set(core_map_addr(1), 0);
  reg_set(part_addr(0, PartDemand), Demand);
  reg_set(RegSocketLimit, SocketLimit);
  reg_set(RegCtrl, bit_mask(CtrlCapEn) | bit_mask(CtrlGuardEn));
  note("capping and the budget guard on");

  strobe = 39_999;
  for (int unsigned update = 1; update <= Updates; update++) begin
    longint step_value = (longint'(Ki) * error_value) >>> GainShift;
    longint expected_ratio;
    integrator = integrator + step_value;
    if (integrator > 65536) integrator = 65536;
    if (integrator < 0) integrator = 0;
    expected_ratio = Floor + (integrator * (Ceiling - Floor) + 32768) / 65536;

    wait_cycle(strobe + ReadOffset);
    reg_read(part_addr(0, PartRatio), ratio);
    note($sformatf("update %0d after the period strobe in cycle %0d: PRATIO(0) = 0x%02h, model I = %0d",
                   update, strobe, ratio, integrator));
    sequence_text = {sequence_text, $sformatf(" 0x%02h", ratio)};
    check_value($sformatf("PRATIO(0) after update %0d (error %0d, I %0d, H[0] = 0)", update, error_value,
                          integrator), expected_ratio, ratio);
    check(ratio > Floor && (update == 1 || ratio >= previous),
          $sformatf("PRATIO(0) 0x%02h after update %0d not rising above the floor 0x%02h%s", ratio, update,
                    Floor, (update == 1) ? "" : $sformatf(" from 0x%02h", previous)));
    previous = ratio;

    // Inputs of the loop after the first update
    if (update == 1) begin
      reg_expect(part_addr(0, PartBudget), Demand, "PART_BUDGET(0), the whole demand");
      reg_expect(part_addr(0, PartAvgPwr), 0, "AVG_PWR(0), core 1 without events");
      reg_expect(core_addr(CoreBudgetBase, 0), 0, "CORE_BUDGET(0) of the core in no partition");
      reg_expect(core_addr(CoreBudgetBase, 1), Demand, "CORE_BUDGET(1), the only core of partition 0");
      reg_expect(core_addr(CoreEstBase, 0), Delta, "CORE_EST(0), deltas of 3000 at weight 64 >> 6");
      reg_expect(core_addr(CoreGuardBase, 1), 15, "CORE_GUARD(1), never above its budget");
      reg_read(core_addr(CoreGuardBase, 0), data);
      check(data < 15, $sformatf("CORE_GUARD(0) = %0d, expected below 15 (estimate above budget 0)", data));
    end
    strobe += 1200 * 4;
  end
  note($sformatf("PRATIO(0) per update:%s", sequence_text));
endtask

// Check that the window strobes seen on the guard steps in a range are the predicted ones
function automatic void expect_windows(longint first, longint last, string what);
  string seen = "";
  string expected = "";
  for (longint c = first; c <= last; c++)
    if (is_window_strobe(c)) expected = {expected, $sformatf(" %0d", c)};
  foreach (guard_steps[i])
    if (guard_steps[i] - 2 >= first && guard_steps[i] - 2 <= last)
      seen = {seen, $sformatf(" %0d", guard_steps[i] - 2)};
  check(seen == expected, $sformatf("%s: window strobes at%s, expected at%s", what, seen, expected));
  note($sformatf("%s: window strobes at%s", what, seen));
endfunction

// Guard off and on again, so that its cap steps down from 15 at the next window strobes
task automatic restart_guard(longint cycle);
  longint start;
  wait_cycle(cycle);
  reg_write(RegCtrl, 0, start);
  repeat (20) @(negedge clk);
  reg_write(RegCtrl, bit_mask(CtrlGuardEn), start);
endtask

// Two timebase writes in a row, the second one's cycle 2 a given number of cycles before a period strobe
task automatic timebase_pair(longint strobe, int unsigned lead, int unsigned window, int unsigned period);
  note($sformatf("WINDOW_CYCLES %0d, cycle 2 in cycle %0d, then PERIOD_WINDOWS %0d, cycle 2 in cycle %0d",
                 window, strobe - lead - 5, period, strobe - lead));
  note($sformatf("second write %0d cycles before the period strobe in cycle %0d", lead, strobe));
  reg_write_at(strobe - lead - 7, RegWindowCycles, window);
  reg_write_at(strobe - lead - 2, RegPeriodWindows, period);
endtask

// Read STATUS with its AR handshake in a given cycle, so it is sampled in the next
task automatic expect_status(longint cycle, logic [31:0] expected, string what);
  logic [31:0] data;
  reg_read_at(cycle, RegStatus, data);
  note($sformatf("%s: STATUS = 0x%02h, sampled in cycle %0d", what, data, cycle + 1));
  check_value($sformatf("%s, STATUS sampled in cycle %0d", what, cycle + 1), expected, data);
endtask

// Timebase writes 27 and 28 cycles before a period strobe
//
// STATUS after a strobe shows PI_BUSY, because the PI loops publish the
// ceiling in the two cycles after every strobe while capping is off, and
// VF_OK for the reset V/F table. The lead of 27 comes first, so that each
// case starts from a timebase that loaded as specified.
task automatic timebase_test();
  localparam logic [31:0] StatusIdle = bit_mask(StatusVfOk);
  localparam logic [31:0] StatusPublish = bit_mask(StatusVfOk) | bit_mask(StatusPiBusy);
  longint strobe;

  set_peers(4, 2);
  core_on = '{1'b1, 1'b1};
  core_offset = '{100, 100};
  core_delta = '{3000, 0};
  reg_set(weight_addr(0), 64);
  reg_set(RegWeightShift, 6);
  reg_set(RegIdleThr, 0);
  reg_set(RegRampInterval, 0);
  reg_set(RegCtrl, bit_mask(CtrlGuardEn));
  note("budget guard on, core 0 above its budget of 0, so its dispatch pin steps down at each window strobe");
  wait_cycle(3_000);
  expect_windows(0, 2_999, "reset timebase 400 x 100");

  // Second write 27 cycles before the strobe: the group waits one period
  strobe = next_period_strobe(70_000);
  restart_guard(strobe - 900);
  timebase_pair(strobe, 27, 250, 20);
  expect_status(strobe - 10, StatusIdle | bit_mask(StatusTbPending), "lead 27, before the strobe");
  expect_status(strobe + 1, StatusPublish | bit_mask(StatusTbPending),
                "lead 27, after the strobe, group still pending");
  reg_expect(RegPeriodRecip, (1 << 24) / 100, "lead 27, PERIOD_RECIP still of PERIOD_WINDOWS 100");
  wait_cycle(strobe + 1_100);
  expect_windows(strobe - 450, strobe + 1_000, "lead 27, windows of 400 go on");

  strobe = next_period_strobe(strobe + 1);
  expect_timebase_load(strobe, 250, 20);
  restart_guard(strobe - 900);
  expect_status(strobe - 10, StatusIdle | bit_mask(StatusTbPending), "lead 27, before the next strobe");
  expect_status(strobe + 1, StatusPublish, "lead 27, after the next strobe, group loaded");
  reg_expect(RegPeriodRecip, (1 << 24) / 20, "lead 27, PERIOD_RECIP of PERIOD_WINDOWS 20");
  wait_cycle(strobe + 1_100);
  expect_windows(strobe - 450, strobe + 1_000, "lead 27, windows of 250 after the later strobe");

  // Second write 28 cycles before the strobe: the group loads at it
  strobe = next_period_strobe(strobe + 1);
  restart_guard(strobe - 650);
  timebase_pair(strobe, 28, 400, 12);
  expect_timebase_load(strobe, 400, 12);
  expect_status(strobe - 10, StatusIdle | bit_mask(StatusTbPending), "lead 28, before the strobe");
  expect_status(strobe + 1, StatusPublish, "lead 28, after the strobe, group loaded");
  reg_expect(RegPeriodRecip, (1 << 24) / 12, "lead 28, PERIOD_RECIP of PERIOD_WINDOWS 12");
  reg_expect(RegWindowCycles, 400, "lead 28, WINDOW_CYCLES");
  reg_expect(RegPeriodWindows, 12, "lead 28, PERIOD_WINDOWS");
  wait_cycle(strobe + 900);
  expect_windows(strobe - 300, strobe + 850, "lead 28, windows of 400 after the strobe");
endtask
