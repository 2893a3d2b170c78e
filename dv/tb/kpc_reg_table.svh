// Register descriptions for access tests

typedef enum int {
  AccRW,
  AccRO,
  AccW1C
} reg_access_e;

typedef struct {
  string       name;
  logic [15:0] addr;
  reg_access_e access;
  logic [31:0] reset;
  logic [31:0] mask;      // implemented bits
  bit          shadow;
  int          page;      // partition page, -1 outside the pages
  bit          part_wr;   // writable by the page's own partition
  bit          live;      // read-only value that moves with activity
  bit          checked;   // write has a value check
} reg_desc_t;

class kpc_reg_table;
  reg_desc_t regs[$];

  function void add(string name, logic [15:0] addr, reg_access_e access, logic [31:0] reset,
                    logic [31:0] mask, bit shadow = 0, int page = -1, bit part_wr = 0, bit live = 0,
                    bit checked = 0);
    reg_desc_t r;
    r.name = name;
    r.addr = addr;
    r.access = access;
    r.reset = reset;
    r.mask = mask;
    r.shadow = shadow;
    r.page = page;
    r.part_wr = part_wr;
    r.live = live;
    r.checked = checked;
    regs.push_back(r);
  endfunction

  function new();
    // Global block
    add("ID", RegId, AccRO, KpcIdValue, '0);
    add("CTRL", RegCtrl, AccRW, 32'h0, 32'hF, 0, -1, 0, 0, 1);
    add("MODE", RegMode, AccRW, 32'h100, 32'h1F33, 1, -1, 0, 0, 1);
    add("STATUS", RegStatus, AccRO, 32'h20, '0, 0, -1, 0, 1);
    add("WINDOW_CYCLES", RegWindowCycles, AccRW, 400, 32'hFFFF, 1, -1, 0, 0, 1);
    add("PERIOD_WINDOWS", RegPeriodWindows, AccRW, 100, 32'hFFFF, 1, -1, 0, 0, 1);
    add("BUCKET_WINDOWS", RegBucketWindows, AccRW, 1000, 32'hFFFF, 1, -1, 0, 0, 1);
    add("PERIOD_RECIP", RegPeriodRecip, AccRO, 167772, '0);
    add("SOCKET_LIMIT", RegSocketLimit, AccRW, 32'hFFFFFF, 32'hFFFFFF, 1);
    add("KP", RegKp, AccRW, 0, 32'hFFFF, 1);
    add("KI", RegKi, AccRW, 0, 32'hFFFF, 1);
    add("GAIN_SHIFT", RegGainShift, AccRW, 0, 32'h1F, 1);
    add("RATIO_LIMITS", RegRatioLimits, AccRW, 32'h1408, 32'h3F3F);
    add("GUARD_MARGIN", RegGuardMargin, AccRW, 32'h400, 32'hFFFF);
    add("VF_GUARD", RegVfGuard, AccRW, 2, 32'hFF);
    add("HS_TIMEOUT", RegHsTimeout, AccRW, 4000, 32'hFFFF);
    add("DROOP_DISP", RegDroopDisp, AccRW, 32'h48CF, 32'hFFFF);
    add("RAMP_INTERVAL", RegRampInterval, AccRW, 100, 32'hFFFF);
    add("STAGGER_INTERVAL", RegStaggerInterval, AccRW, 100, 32'hFFFF);
    add("DISPATCH_LEVELS", RegDispatchLevels, AccRW, 32'h0404, 32'h0F0F, 0, -1, 0, 0, 1);
    add("IDLE_THR", RegIdleThr, AccRW, 32'h100, 32'hFFFF);
    add("WEIGHT_SHIFT", RegWeightShift, AccRW, 10, 32'h1F);
    add("HEADROOM", RegHeadroom, AccRW, 32, 32'hFF);
    add("THERM_HYST", RegThermHyst, AccRW, 16, 32'hFFF);
    add("SENSOR_RANGE", RegSensorRange, AccRW, 32'h0FFE0001, 32'h0FFF0FFF);
    add("STUCK", RegStuck, AccRW, 32'h08000010, 32'hFFFF00FF);
    add("PEAK_HYST", RegPeakHyst, AccRW, 32'h40, 32'hFFFF);
    add("SUST_WINDOW", RegSustWindow, AccRW, 16, 32'h7F, 0, -1, 0, 0, 1);
    add("IRQ_STATUS", RegIrqStatus, AccW1C, 0, 32'h1FFF, 0, -1, 0, 1);
    add("IRQ_EN", RegIrqEn, AccRW, 0, 32'h1FFF);
    add("SOCKET_PWR", RegSocketPwr, AccRO, 0, '0, 0, -1, 0, 1);
    add("SENSOR_WARN", RegSensorWarn, AccRO, 0, '0, 0, -1, 0, 1);
    add("SENSOR_TRIP", RegSensorTrip, AccRO, 0, '0, 0, -1, 0, 1);
    add("SENSOR_FAULT", RegSensorFault, AccRO, 0, '0, 0, -1, 0, 1);
    add("OVERRUN", RegOverrun, AccRO, 0, '0, 0, -1, 0, 1);
    add("PRED_SHIFT", RegPredShift, AccRW, 32'h0502, 32'h0F07, 0, -1, 0, 0, 1);
    add("PRED_MASK", RegPredMask, AccRW, 16, 32'hFF);
    add("PRED_DISP", RegPredDisp, AccRW, 32'h08AC, 32'h0FFF);
    add("RELEASE_STAGGER", RegReleaseStagger, AccRW, 64, 32'hFFFF);

    // Exchange registers. D2D_ROLE refuses the value 3 and every write while CTRL.CAP_EN is 1.
    add("D2D_ROLE", RegD2dRole, AccRW, 0, 32'h3, 1, -1, 0, 0, 1);
    add("D2D_WEIGHTS", RegD2dWeights, AccRW, 32'h0101, 32'hFFFF, 1);
    add("D2D_PEER_RESERVE", RegD2dPeerReserve, AccRW, 32'hFFFFFF, 32'hFFFFFF, 1);
    add("D2D_UNCAPPED_DRAW", RegD2dUncappedDraw, AccRW, 32'hFFFFFF, 32'hFFFFFF);
    add("D2D_GRANT_STEP", RegD2dGrantStep, AccRW, 1024, 32'hFFFFFF, 1);
    add("D2D_RESEND_INTERVAL", RegD2dResendInterval, AccRW, 4000, 32'hFFFF);
    add("D2D_SILENT_COUNT", RegD2dSilentCount, AccRW, 8, 32'hFF);
    add("D2D_RESERVATION", RegD2dReservation, AccRO, 0, '0, 0, -1, 0, 1);
    add("D2D_HOLDING", RegD2dHolding, AccRO, 0, '0, 0, -1, 0, 1);
    add("D2D_GRANT", RegD2dGrant, AccRO, 0, '0, 0, -1, 0, 1);
    add("D2D_PEER_GUARANTEE", RegD2dPeerGuarantee, AccRO, 0, '0, 0, -1, 0, 1);
    add("D2D_PEER_DEMAND", RegD2dPeerDemand, AccRO, 0, '0, 0, -1, 0, 1);
    add("D2D_STATUS", RegD2dStatus, AccRO, 0, '0, 0, -1, 0, 1);

    // Domain blocks
    for (int d = 0; d < MaxDomains; d++) begin
      add($sformatf("D%0d.HOLD_TIME", d), dom_addr(d, DomHoldTime), AccRW, 64, 32'hFFFF);
      add($sformatf("D%0d.PROP_CEIL", d), dom_addr(d, DomPropCeil), AccRW, 1, 32'h3);
      add($sformatf("D%0d.DROOP_THR", d), dom_addr(d, DomDroopThr), AccRW, 32'h0204080C, 32'h3F3F3F3F);
      add($sformatf("D%0d.THERM_RATIO", d), dom_addr(d, DomThermRatio), AccRW, 32'h0810, 32'h3F3F);
      add($sformatf("D%0d.PEAK_LIMIT", d), dom_addr(d, DomPeakLimit), AccRW, 32'hFFFF, 32'hFFFF);
      add($sformatf("D%0d.SUST_LIMIT", d), dom_addr(d, DomSustLimit), AccRW, 32'hFFFF, 32'hFFFF);
      add($sformatf("D%0d.CAP_MIN", d), dom_addr(d, DomCapMin), AccRW, 0, 32'hFFFFFF);
      add($sformatf("D%0d.CAP_MAX", d), dom_addr(d, DomCapMax), AccRW, 32'hFFFFFF, 32'hFFFFFF);
      add($sformatf("D%0d.STATE", d), dom_addr(d, DomState), AccRO, 32'hFF001414, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.REQ_RATIO", d), dom_addr(d, DomReqRatio), AccRO, 32'h14, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.FLAGS", d), dom_addr(d, DomFlags), AccRO, 0, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.CAP", d), dom_addr(d, DomCap), AccRO, 32'hFFFFFF, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.CURRENT", d), dom_addr(d, DomCurrent), AccRO, 0, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.POWER", d), dom_addr(d, DomPower), AccRO, 0, '0, 0, -1, 0, 1);
      add($sformatf("D%0d.BOOT_VCODE", d), dom_addr(d, DomBootVcode), AccRW, 60, 32'hFF);
      add($sformatf("D%0d.PRED", d), dom_addr(d, DomPred), AccRW, 32'h204E_0040, 32'h33FF_FFFF);
    end

    // Sensors and cores
    for (int s = 0; s < 32; s++)
      add($sformatf("SENSOR%0d", s), sensor_addr(s), AccRW, 32'h0E000C00, 32'h8FFF0FFF);
    for (int c = 0; c < MaxCores; c++) begin
      add($sformatf("CORE_MAP%0d", c), core_map_addr(c), AccRW, 0, 32'h7, 1);
      add($sformatf("CORE_EST%0d", c), 16'(CoreEstBase + 4 * c), AccRO, 0, '0, 0, -1, 0, 1);
      add($sformatf("CORE_BUDGET%0d", c), 16'(CoreBudgetBase + 4 * c), AccRO, 0, '0, 0, -1, 0, 1);
      add($sformatf("CORE_GUARD%0d", c), 16'(CoreGuardBase + 4 * c), AccRO, 32'hF, '0, 0, -1, 0, 1);
    end

    // Tables
    for (int e = 0; e < NumEventsFixed; e++)
      add($sformatf("WEIGHT%0d", e), weight_addr(e), AccRW, 0, 32'hFFF);
    for (int r = 0; r < NumRatios; r++)
      add($sformatf("VF_MIN%0d", r), vf_addr(r), AccRW, 32'(vf_reset(r)), 32'hFF, 0, -1, 0, 0, 1);
    for (int v = 0; v < LeakVPoints; v++)
      for (int t = 0; t < LeakTPoints; t++)
        add($sformatf("LEAK%0d_%0d", v, t), leak_addr(v, t), AccRW, 0, 32'hFFFF);
    for (int d = 0; d < MaxDomains; d++)
      for (int i = 0; i < BaselineEntries; i++)
        add($sformatf("BASELINE%0d_%0d", d, i), baseline_addr(d, i), AccRW, 0, 32'h3F);
    for (int i = 0; i < 128; i++)
      add($sformatf("COUNTER%0d", i), counter_addr(i), AccRO, 0, '0, 0, -1, 0, 1);

    // Partition pages
    for (int p = 0; p < MaxParts; p++) begin
      add($sformatf("P%0d.DEMAND", p), part_addr(p, PartDemand), AccRW, 0, 32'hFFFFFF, 1, p, 1);
      add($sformatf("P%0d.WEIGHT", p), part_addr(p, PartWeight), AccRW, 1, 32'hFF, 1, p, 1);
      add($sformatf("P%0d.GUARANTEE", p), part_addr(p, PartGuarantee), AccRW, 0, 32'hFFFFFF, 1, p);
      add($sformatf("P%0d.CAP", p), part_addr(p, PartCap), AccRW, 32'hFFFFFF, 32'hFFFFFF, 1, p);
      add($sformatf("P%0d.RANK", p), part_addr(p, PartRank), AccRW, p, 32'h7, 1, p);
      add($sformatf("P%0d.BUDGET", p), part_addr(p, PartBudget), AccRO, 0, '0, 0, p, 0, 1);
      add($sformatf("P%0d.AVG_PWR", p), part_addr(p, PartAvgPwr), AccRO, 0, '0, 0, p, 0, 1);
      add($sformatf("P%0d.RATIO", p), part_addr(p, PartRatio), AccRO, 32'h14, '0, 0, p, 0, 1);
      add($sformatf("P%0d.ENERGY_LO", p), part_addr(p, PartEnergyLo), AccRO, 0, '0, 0, p, 0, 1);
      add($sformatf("P%0d.ENERGY_HI", p), part_addr(p, PartEnergyHi), AccRO, 0, '0, 0, p, 0, 1);
    end
  endfunction

  // Index of a register by address, -1 when unmapped
  function int find(logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == {addr[15:2], 2'b00}) return i;
    return -1;
  endfunction
endclass
