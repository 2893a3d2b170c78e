// Test plan cover points

typedef enum int {
  CovDvfsRaise,
  CovDvfsLower,
  CovDvfsFloorBesideVoltage,
  CovDvfsTimeout,
  CovDvfsResync,
  CovDvfsRailRepair
} kpc_cov_dvfs_e;

typedef enum int {
  CovThermWarn,
  CovThermTrip,
  CovThermRange,
  CovThermStuck,
  CovThermProchot
} kpc_cov_therm_e;

typedef enum int {
  CovReqMgmt,
  CovReqPartInUse,
  CovReqPartIdle,
  CovReqRefused
} kpc_cov_req_e;

typedef enum int {
  CovIrqSet,
  CovIrqCleared,
  CovIrqSetAtClear
} kpc_cov_irq_e;

typedef enum int {
  CovCornerDroopVtrans,
  CovCornerModeInAlloc,
  CovCornerGuaranteeSum,
  CovCornerStuck,
  CovCornerProchotRaise
} kpc_cov_corner_e;

typedef enum int {
  CovMaskDispatch,
  CovMaskStretch,
  CovMaskDispatchStretch,
  CovMaskRatio
} kpc_cov_mask_e;

typedef enum int {
  CovPredRaise1To2,
  CovPredRaise1To3,
  CovPredRaise2To3
} kpc_cov_raise_e;

typedef enum int {
  CovPredReleaseEnabled,
  CovPredReleaseDisabled,
  CovPredReleaseEntryOff
} kpc_cov_release_e;

typedef enum int {
  CovPredEnableQuiet,
  CovPredEnableOver,
  CovPredDisableQuiet,
  CovPredDisableHeld,
  CovPredDisableOver
} kpc_cov_pred_en_e;

typedef enum int {
  CovShiftFastHigh,
  CovShiftSlowZero,
  CovShiftSlowHigh,
  CovShiftSlowNotAbove
} kpc_cov_shift_e;

typedef enum int {
  CovPredOverAtExpiry,
  CovPredMaskRestart,
  CovPredEntryBelowLevel,
  CovPredTableWriteHeld,
  CovPredRiseBelowLimit
} kpc_cov_pred_corner_e;

// Prediction models of the tests, defined with them
typedef class ind_pred_model;
typedef class ind_droop_model;

// Cover collector, fed the reference stream after the register mirror
class kpc_cover extends kpc_ref_model;
  kpc_reg_ref regs;
  kpc_droop_model droop;  // set by the tests that check the droop path
  ind_pred_model pred;    // set by the prediction tests
  ind_droop_model pred_droop;
  ind_droop_model release_model;  // set by the tests that check the release slot
  axi_access_t pending_acc[$];

  // Previous cycle
  kpc_snap_t prev;
  bit        have_prev = 1'b0;
  int unsigned rel = 0;
  bit        in_reset = 1'b1;

  // Sequencer view per domain, from the pins
  int unsigned ratio[MaxDomains];
  int unsigned vcode[MaxDomains];
  bit          synced[MaxDomains];
  bit          enable_seen[MaxDomains];
  int unsigned vr_age[MaxDomains];
  int unsigned cg_age[MaxDomains];
  bit          dvfs_en_prev = 1'b0;

  // Thermal view per sensor
  longint unsigned frozen_since[32];
  bit          stuck_seen[32];
  int unsigned prochot_low = 0;

  // Shadowed state at the last boundary
  int unsigned policy_prev = 0;
  int unsigned action_prev = 0;
  longint unsigned alloc_start = 0;
  bit          alloc_seen = 1'b0;

  // Interrupt clears awaiting a read
  bit [IrqCount-1:0] clear_pending = '0;

  // Locked ratio from the lock pins, and the mask starts of this cycle
  int unsigned locked[MaxDomains];
  bit          lock_before[MaxDomains];
  bit          mask_start[MaxCores];

  // Prediction view of the previous cycle
  int unsigned pred_level_prev[MaxDomains];
  bit          droop_prev[MaxDomains];
  bit          beside_prev[MaxDomains];
  bit          pred_en_prev = 1'b0;
  int          rise_peak[MaxDomains];
  bit          rise_over[MaxDomains];

  // Release slot view of the previous cycle
  int unsigned stagger_prev = 0;
  bit          wait_prev[MaxCores];

  covergroup cg_policy with function sample(int unsigned policy, int unsigned parts, bit changed);
    cp_policy: coverpoint policy {bins fair = {0}; bins strict = {1}; bins hard_cap = {2};}
    cp_parts: coverpoint parts {bins one = {1}; bins two = {2}; bins eight = {8};}
    cp_changed: coverpoint changed {bins held = {0}; bins changed = {1};}
    x_policy_parts_change: cross cp_policy, cp_parts, cp_changed;
  endgroup

  covergroup cg_action with function sample(int unsigned action);
    cp_action: coverpoint action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
  endgroup

  covergroup cg_action_change with function sample(int unsigned from_action, int unsigned to_action);
    cp_from: coverpoint from_action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
    cp_to: coverpoint to_action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
    x_change: cross cp_from, cp_to;
  endgroup

  covergroup cg_stretch with function sample(int unsigned level, bit released);
    cp_level: coverpoint level {bins level1 = {1}; bins level2 = {2}; bins level3 = {3};}
    cp_dir: coverpoint released {bins entered = {0}; bins released = {1};}
    x_level_dir: cross cp_level, cp_dir;
  endgroup

  covergroup cg_release with function sample(int unsigned position, bit staggered);
    cp_position: coverpoint position {bins position[] = {[0 : 3]};}
    cp_stagger: coverpoint staggered {bins stagger_off = {0}; bins stagger_on = {1};}
    x_position_stagger: cross cp_position, cp_stagger;
  endgroup

  covergroup cg_release_wait with function sample(int unsigned level, int unsigned waiting);
    cp_level: coverpoint level {bins level1 = {1}; bins level2 = {2}; bins level3 = {3};}
    cp_waiting: coverpoint waiting {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
  endgroup

  covergroup cg_prop with function sample(bit capped);
    cp_prop: coverpoint capped {bins uncapped = {0}; bins capped = {1};}
  endgroup

  covergroup cg_dvfs with function sample(kpc_cov_dvfs_e path);
    cp_path: coverpoint path {
      bins raise = {CovDvfsRaise};
      bins lower = {CovDvfsLower};
      bins floor_beside_voltage = {CovDvfsFloorBesideVoltage};
      bins timeout = {CovDvfsTimeout};
      bins resync = {CovDvfsResync};
      bins rail_repair = {CovDvfsRailRepair};
    }
  endgroup

  covergroup cg_therm with function sample(kpc_cov_therm_e event_kind, bit raising);
    cp_event: coverpoint event_kind {
      bins warn = {CovThermWarn};
      bins trip = {CovThermTrip};
      bins out_of_range = {CovThermRange};
      bins stuck = {CovThermStuck};
      bins prochot = {CovThermProchot};
    }
    cp_raising: coverpoint raising {bins steady = {0}; bins during_raise = {1};}
    x_event_raise: cross cp_event, cp_raising;
  endgroup

  covergroup cg_limit with function sample(int unsigned domain, bit sustained);
    cp_domain: coverpoint domain {bins dom[] = {[0 : 7]};}
    cp_kind: coverpoint sustained {bins peak = {0}; bins sustained = {1};}
    x_domain_kind: cross cp_domain, cp_kind;
  endgroup

  covergroup cg_axi with function sample(kpc_cov_req_e requester, bit write, bit slverr);
    cp_requester: coverpoint requester {
      bins mgmt = {CovReqMgmt};
      bins part_in_use = {CovReqPartInUse};
      bins part_idle = {CovReqPartIdle};
      bins refused_id = {CovReqRefused};
    }
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint slverr {bins okay = {0}; bins slverr = {1};}
    x_requester_dir_resp: cross cp_requester, cp_dir, cp_resp;
  endgroup

  covergroup cg_irq with function sample(int unsigned cause, kpc_cov_irq_e what);
    cp_cause: coverpoint cause {bins cause[] = {[0 : IrqCount - 1]};}
    cp_what: coverpoint what {
      bins set = {CovIrqSet};
      bins cleared = {CovIrqCleared};
      bins set_at_clear = {CovIrqSetAtClear};
    }
    x_cause_what: cross cp_cause, cp_what;
  endgroup

  covergroup cg_corner with function sample(kpc_cov_corner_e corner);
    cp_corner: coverpoint corner {
      bins droop_in_voltage_transition = {CovCornerDroopVtrans};
      bins mode_change_in_allocation = {CovCornerModeInAlloc};
      bins guarantees_sum_to_limit = {CovCornerGuaranteeSum};
      bins stuck_sensor = {CovCornerStuck};
      bins prochot_in_raise = {CovCornerProchotRaise};
    }
  endgroup

  covergroup cg_pred_entry with function sample(int unsigned level, int unsigned action, bit pins_low);
    cp_level: coverpoint level {bins level1 = {1}; bins level2 = {2}; bins level3 = {3};}
    cp_action: coverpoint action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
    cp_pins: coverpoint pins_low {bins lowered = {0}; bins already_low = {1};}
    x_level_action: cross cp_level, cp_action;
  endgroup

  covergroup cg_pred_level with function sample(int unsigned level, int unsigned action);
    cp_level: coverpoint level {bins level1 = {1}; bins level2 = {2}; bins level3 = {3};}
    cp_action: coverpoint action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
    x_level_action: cross cp_level, cp_action;
  endgroup

  covergroup cg_pred_raise with function sample(kpc_cov_raise_e step);
    cp_step: coverpoint step {
      bins level1_to_2 = {CovPredRaise1To2};
      bins level1_to_3 = {CovPredRaise1To3};
      bins level2_to_3 = {CovPredRaise2To3};
    }
  endgroup

  covergroup cg_pred_release with function sample(int unsigned from_level, int unsigned hold, bit paced,
                                                  kpc_cov_release_e state);
    cp_from: coverpoint from_level {bins level1 = {1}; bins level2 = {2}; bins level3 = {3};}
    cp_hold: coverpoint hold {bins zero = {0}; bins one = {1}; bins longer = {[2 : 65535]};}
    cp_paced: coverpoint paced {bins unpaced = {0}; bins paced = {1};}
    cp_state: coverpoint state {
      bins enabled = {CovPredReleaseEnabled};
      bins disabled = {CovPredReleaseDisabled};
      bins entry_off = {CovPredReleaseEntryOff};
    }
    x_from_paced: cross cp_from, cp_paced;
  endgroup

  covergroup cg_pred_enable with function sample(kpc_cov_pred_en_e change);
    cp_change: coverpoint change {
      bins enable_quiet = {CovPredEnableQuiet};
      bins enable_over = {CovPredEnableOver};
      bins disable_quiet = {CovPredDisableQuiet};
      bins disable_held = {CovPredDisableHeld};
      bins disable_over = {CovPredDisableOver};
    }
  endgroup

  covergroup cg_pred_beside with function sample(int unsigned action, bit prediction_later);
    cp_action: coverpoint action {bins stretch = {0}; bins throttle = {1}; bins both = {2};}
    cp_order: coverpoint prediction_later {bins droop_later = {0}; bins prediction_later = {1};}
  endgroup

  covergroup cg_pred_thr with function sample(int unsigned thr, int unsigned peak, bit over);
    cp_thr: coverpoint thr {
      bins zero = {0};
      bins reset_value = {78};
      bins other = {[1 : 77], [79 : 1022]};
      bins max = {1023};
    }
    cp_peak: coverpoint peak {bins low = {[1 : 4]}; bins middle = {[5 : 29]}; bins high = {[30 : 60]};}
    cp_over: coverpoint over {bins held_off = {0}; bins over = {1};}
    x_thr_over: cross cp_thr, cp_over;
    x_thr_peak: cross cp_thr, cp_peak;
  endgroup

  covergroup cg_pred_shift with function sample(int unsigned fast, int unsigned slow);
    cp_fast: coverpoint fast {bins zero = {0}; bins middle = {[1 : 3]}; bins four = {4};}
    cp_slow: coverpoint slow {bins one = {1}; bins middle = {[2 : 7]}; bins eight = {8};}
  endgroup

  covergroup cg_pred_refused with function sample(kpc_cov_shift_e rule, int unsigned bytes);
    cp_rule: coverpoint rule {
      bins fast_above_4 = {CovShiftFastHigh};
      bins slow_zero = {CovShiftSlowZero};
      bins slow_above_8 = {CovShiftSlowHigh};
      bins slow_not_above_fast = {CovShiftSlowNotAbove};
    }
    cp_bytes: coverpoint bytes {bins both = {3}; bins fast_only = {1}; bins slow_only = {2};}
  endgroup

  covergroup cg_pred_mask with function sample(kpc_cov_mask_e cause, bit masking);
    cp_cause: coverpoint cause {
      bins dispatch_rise = {CovMaskDispatch};
      bins stretch_fall = {CovMaskStretch};
      bins dispatch_rise_and_stretch_fall = {CovMaskDispatchStretch};
      bins ratio_rise = {CovMaskRatio};
    }
    cp_masking: coverpoint masking {bins off = {0}; bins on = {1};}
  endgroup

  covergroup cg_pred_corner with function sample(kpc_cov_pred_corner_e corner);
    cp_corner: coverpoint corner {
      bins over_at_hold_expiry = {CovPredOverAtExpiry};
      bins mask_restarted = {CovPredMaskRestart};
      bins entry_below_level = {CovPredEntryBelowLevel};
      bins table_write_held = {CovPredTableWriteHeld};
      bins rise_below_limit = {CovPredRiseBelowLimit};
    }
  endgroup

  function new(kpc_reg_ref regs);
    super.new("cover");
    this.regs = regs;
    cg_policy = new;
    cg_action = new;
    cg_action_change = new;
    cg_stretch = new;
    cg_release = new;
    cg_release_wait = new;
    cg_prop = new;
    cg_dvfs = new;
    cg_therm = new;
    cg_limit = new;
    cg_axi = new;
    cg_irq = new;
    cg_corner = new;
    cg_pred_entry = new;
    cg_pred_level = new;
    cg_pred_raise = new;
    cg_pred_release = new;
    cg_pred_enable = new;
    cg_pred_beside = new;
    cg_pred_thr = new;
    cg_pred_shift = new;
    cg_pred_refused = new;
    cg_pred_mask = new;
    cg_pred_corner = new;
    reset_state();
  endfunction

  function void reset_state();
    logic [31:0] mode;
    foreach (ratio[d]) begin
      ratio[d] = KpcDefaultCfg.BootRatio;
      vcode[d] = 255;
      synced[d] = 1'b0;
      enable_seen[d] = 1'b0;
      vr_age[d] = 0;
      cg_age[d] = 0;
    end
    dvfs_en_prev = 1'b0;
    prochot_low = 0;
    clear_pending = '0;
    alloc_seen = 1'b0;
    policy_prev = regs.get(RegMode) & 32'h3;
    action_prev = (regs.get(RegMode) >> 4) & 32'h3;
    foreach (locked[d]) begin
      locked[d] = KpcDefaultCfg.BootRatio;
      lock_before[d] = 1'b0;
      pred_level_prev[d] = 0;
      droop_prev[d] = 1'b0;
      beside_prev[d] = 1'b0;
      rise_peak[d] = 0;
      rise_over[d] = 1'b0;
    end
    foreach (mask_start[c]) mask_start[c] = 1'b0;
    foreach (wait_prev[c]) wait_prev[c] = 1'b0;
    stagger_prev = regs.get(RegReleaseStagger) & 32'hFFFF;
    mode = regs.get(RegMode);
    pred_en_prev = mode[ModePredEn];
  endfunction

  // Rail code the sequencer needs at a ratio
  function int unsigned need(int unsigned r);
    int unsigned v = regs.get(vf_addr(r)) + regs.get(RegVfGuard);
    return (v > 255) ? 255 : v;
  endfunction

  // A droop is in progress: a level above 0 in the droop model, else a stretch at the pins
  function bit droop_active(const ref kpc_snap_t s);
    if (droop != null) begin
      foreach (droop.lvl[c]) if (droop.lvl[c] > 0) return 1'b1;
      return 1'b0;
    end
    foreach (s.core_out[c]) if (s.core_out[c].stretch > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Some domain has a raise handshake open
  function bit raising(const ref kpc_snap_t s);
    foreach (ratio[d]) begin
      if (!synced[d]) continue;
      if (s.vr_req[d].req && s.vr_req[d].code > vcode[d]) return 1'b1;
      if (s.cg_req[d].req && s.cg_req[d].ratio > ratio[d]) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    in_reset = rel <= 2;
    if (in_reset) begin
      reset_state();
      have_prev = 1'b0;
      pending_acc.delete();
      return;
    end
    if (have_prev) begin
      sample_droop(s);
      sample_dvfs(s);
      sample_therm(s);
      sample_mask(s);
      if (pred != null) sample_pred(s);
    end
    sample_accesses(s);
    prev = s;
    have_prev = 1'b1;
  endfunction

  // Droop action, stretch levels and propagation
  function void sample_droop(const ref kpc_snap_t s);
    logic [31:0] ctrl = regs.get(RegCtrl);
    int unsigned action = (regs.get(RegMode) >> 4) & 32'h3;
    foreach (s.core_out[c]) begin
      int unsigned lvl = s.core_out[c].stretch;
      int unsigned lvl_prev = prev.core_out[c].stretch;
      if (lvl > lvl_prev) cg_stretch.sample(lvl, 1'b0);
      if (lvl < lvl_prev) begin
        cg_stretch.sample(lvl_prev, 1'b1);
        cg_release.sample(c % 4, stagger_prev != 0);
      end
    end
    stagger_prev = regs.get(RegReleaseStagger) & 32'hFFFF;

    // Waits for the release slot from the level model, which still holds the cycle before
    if (release_model != null) begin
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        int unsigned waiting = 0;
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) waiting += release_model.waiting[c];
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
          if (release_model.waiting[c] && !wait_prev[c]) cg_release_wait.sample(release_model.level[c], waiting);
          wait_prev[c] = release_model.waiting[c];
        end
      end
    end
    if (ctrl[CtrlDroopEn] && droop_active(s)) cg_action.sample(action);

    // Take a core that rose with the highest riser of its domain as propagated
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      int unsigned top = 0, risers = 0;
      int unsigned ceil = regs.get(dom_addr(d, DomPropCeil)) & 32'h3;
      bit at_top = 1'b0, at_ceil = 1'b0;
      for (int unsigned c = 4 * d; c < 4 * d + 4; c++)
        if (s.core_out[c].stretch > prev.core_out[c].stretch && s.core_out[c].stretch > top)
          top = s.core_out[c].stretch;
      for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
        if (s.core_out[c].stretch <= prev.core_out[c].stretch) continue;
        risers++;
        if (s.core_out[c].stretch == ceil && ceil < top) at_ceil = 1'b1;
      end
      if (risers < 2 || ceil == 0) continue;
      if (ceil < top && at_ceil) cg_prop.sample(1'b1);
      else if (ceil >= top) cg_prop.sample(1'b0);
    end

    // Droop in a domain with an open voltage handshake
    for (int unsigned d = 0; d < MaxDomains; d++)
      for (int unsigned c = 4 * d; c < 4 * d + 4; c++)
        if (s.core_out[c].stretch > prev.core_out[c].stretch && s.vr_req[d].req)
          cg_corner.sample(CovCornerDroopVtrans);
  endfunction

  // Sequencer paths from the handshake pins
  function void sample_dvfs(const ref kpc_snap_t s);
    logic [31:0] ctrl = regs.get(RegCtrl);
    bit dvfs_en = ctrl[CtrlDvfsEn];
    int unsigned timeout = regs.get(RegHsTimeout) & 32'hFFFF;
    if (dvfs_en && !dvfs_en_prev) foreach (enable_seen[d]) enable_seen[d] = 1'b1;
    dvfs_en_prev = dvfs_en;
    foreach (ratio[d]) begin
      bit vr_rise = s.vr_req[d].req && !prev.vr_req[d].req;
      bit cg_rise = s.cg_req[d].req && !prev.cg_req[d].req;

      // Launches
      if (cg_rise) begin
        if (!synced[d]) cg_dvfs.sample(CovDvfsResync);
        else if (s.cg_req[d].ratio > ratio[d]) cg_dvfs.sample(CovDvfsRaise);
        else if (s.cg_req[d].ratio < ratio[d]) cg_dvfs.sample(CovDvfsLower);
        if (s.vr_req[d].req) cg_dvfs.sample(CovDvfsFloorBesideVoltage);
      end
      if (vr_rise && enable_seen[d] && synced[d] && s.vr_req[d].code > vcode[d] &&
          s.vr_req[d].code == need(ratio[d]))
        cg_dvfs.sample(CovDvfsRailRepair);
      if (vr_rise || cg_rise) enable_seen[d] = 1'b0;

      // Handshake ages while a channel is open
      vr_age[d] = (s.vr_req[d].req || s.vr_rsp[d].ack) ? (vr_rise ? 0 : vr_age[d] + 1) : 0;
      cg_age[d] = (s.cg_req[d].req || s.cg_rsp[d].lock) ? (cg_rise ? 0 : cg_age[d] + 1) : 0;
      if (timeout != 0 && (vr_age[d] == timeout || cg_age[d] == timeout)) cg_dvfs.sample(CovDvfsTimeout);

      // Completions
      if (s.vr_req[d].req && s.vr_rsp[d].ack) vcode[d] = s.vr_req[d].code;
      if (s.cg_req[d].req && s.cg_rsp[d].lock) begin
        ratio[d] = s.cg_req[d].ratio;
        synced[d] = 1'b1;
      end
    end
  endfunction

  // Sensor events and PROCHOT, each against an open raise
  function void sample_therm(const ref kpc_snap_t s);
    bit up = raising(s);
    logic [31:0] range = regs.get(RegSensorRange);
    logic [31:0] stuck = regs.get(RegStuck);
    longint unsigned stuck_cycles = longint'(stuck[7:0]) * regs.win * regs.get(RegBucketWindows);
    for (int unsigned i = 0; i < 32; i++) begin
      logic [31:0] sreg = regs.get(sensor_addr(i));
      int unsigned x = s.sensor[i], x_prev = prev.sensor[i];
      bit in_range = x >= range[11:0] && x <= range[27:16];
      bit was_in_range = x_prev >= range[11:0] && x_prev <= range[27:16];
      if (sreg[31]) continue;
      if (x >= sreg[11:0] && x_prev < sreg[11:0]) cg_therm.sample(CovThermWarn, up);
      if (x >= sreg[27:16] && x_prev < sreg[27:16]) cg_therm.sample(CovThermTrip, up);
      if (!in_range && was_in_range) cg_therm.sample(CovThermRange, up);

      // Count a code frozen for the stuck time as a stuck sensor
      if (x != x_prev) begin
        frozen_since[i] = s.cycle;
        stuck_seen[i] = 1'b0;
      end else if (stuck[7:0] != 0 && !stuck_seen[i] && s.cycle - frozen_since[i] >= stuck_cycles) begin
        stuck_seen[i] = 1'b1;
        cg_therm.sample(CovThermStuck, up);
        cg_corner.sample(CovCornerStuck);
      end
    end
    prochot_low = s.prochot_n ? 0 : prochot_low + 1;
    if (prochot_low == 6) begin
      cg_therm.sample(CovThermProchot, up);
      if (up) cg_corner.sample(CovCornerProchotRaise);
    end
  endfunction

  // Mask starts from the pins: a limit rise used to the full, a stretch fall, a locked ratio rise
  function void sample_mask(const ref kpc_snap_t s);
    bit masking = (regs.get(RegPredMask) & 32'hFF) != 0;
    bit ratio_up[MaxDomains];

    // Locked ratio steps in the cycle after its lock rises
    foreach (locked[d]) begin
      int unsigned r = locked[d];
      if (prev.cg_rsp[d].lock && !lock_before[d]) r = prev.cg_req[d].ratio;
      ratio_up[d] = r > locked[d];
      locked[d] = r;
      lock_before[d] = prev.cg_rsp[d].lock;
      if (ratio_up[d]) cg_pred_mask.sample(CovMaskRatio, masking);
    end

    // Slot count of the cycle before against the old limit
    foreach (s.core_out[c]) begin
      int unsigned limit = s.core_out[c].dispatch;
      int unsigned limit_prev = prev.core_out[c].dispatch;
      bit rise = limit > limit_prev;
      bit by_limit = rise && prev.slots[c] == limit_prev;
      bit by_stretch = s.core_out[c].stretch < prev.core_out[c].stretch;
      mask_start[c] = by_limit || by_stretch || ratio_up[c/4];
      if (by_limit && by_stretch) cg_pred_mask.sample(CovMaskDispatchStretch, masking);
      else if (by_limit) cg_pred_mask.sample(CovMaskDispatch, masking);
      else if (by_stretch) cg_pred_mask.sample(CovMaskStretch, masking);
      if (rise && prev.slots[c] < limit_prev && !mask_start[c]) cg_pred_corner.sample(CovPredRiseBelowLimit);
    end
  endfunction

  // Predictor levels from the cycle model. The collector is added to the stream before the
  // test's models, so here they still hold their registers of this cycle.
  function void sample_pred(const ref kpc_snap_t s);
    logic [31:0] mode = regs.get(RegMode);
    logic [31:0] shift = regs.get(RegPredShift);
    logic [31:0] table_word = regs.get(RegPredDisp);
    int unsigned action = mode[5:4];
    bit en = mode[ModePredEn];
    bit paced = regs.get(RegRampInterval) != 0;
    bit any_over = 1'b0, any_held = 1'b0, any_held_over = 1'b0;

    foreach (pred_level_prev[d]) begin
      logic [31:0] word = regs.get(dom_addr(d, DomPred));
      int unsigned hold = word[15:0], thr = word[25:16], entry = word[29:28];
      int unsigned level = pred.level[d], level_prev = pred_level_prev[d];
      int rise = pred.rise[d];
      bit thr_hit = 16 * rise > int'(thr);
      bit over = en && entry != 0 && thr_hit;
      bit droop = 1'b0, beside;

      any_over |= over;
      any_held |= level > 0;
      any_held_over |= level > 0 && entry != 0 && thr_hit;

      // Entries, raises and release steps
      if (level > 0 && level_prev == 0) begin
        int unsigned limit = (table_word >> (4 * (level - 1))) & 32'hF;
        bit pins_low = 1'b1;
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) if (s.core_out[c].dispatch > limit) pins_low = 1'b0;
        cg_pred_entry.sample(level, action, pins_low);
        cg_pred_shift.sample(shift[2:0], shift[11:8]);
      end else if (level > level_prev) begin
        if (level_prev == 1 && level == 2) cg_pred_raise.sample(CovPredRaise1To2);
        else if (level_prev == 1) cg_pred_raise.sample(CovPredRaise1To3);
        else cg_pred_raise.sample(CovPredRaise2To3);
      end else if (level < level_prev) begin
        kpc_cov_release_e state = CovPredReleaseEnabled;
        if (!en) state = CovPredReleaseDisabled;
        else if (entry == 0) state = CovPredReleaseEntryOff;
        cg_pred_release.sample(level_prev, hold, paced, state);
      end
      if (level > 0 && level != level_prev) cg_pred_level.sample(level, action);

      // Collisions of the level rules
      if (over && level > 0 && pred.hold[d] + 1 >= ((hold == 0) ? 1 : hold)) cg_pred_corner.sample(CovPredOverAtExpiry);
      if (over && level > 0 && entry < level) cg_pred_corner.sample(CovPredEntryBelowLevel);
      for (int unsigned c = 4 * d; c < 4 * d + 4; c++)
        if (mask_start[c] && pred.mask[c] > 0) cg_pred_corner.sample(CovPredMaskRestart);

      // Prediction beside a droop of the same domain, from the droop model where there is one
      for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
        if (pred_droop != null && pred_droop.level[c] > 0) droop = 1'b1;
        if (pred_droop == null && s.core_out[c].stretch > 0) droop = 1'b1;
      end
      beside = droop && level > 0;
      if (beside && !beside_prev[d]) cg_pred_beside.sample(action, droop_prev[d] && level_prev == 0);
      beside_prev[d] = beside;
      droop_prev[d] = droop;

      // Rise episodes against the threshold, sampled at their end
      if (rise > 0) begin
        if (rise > rise_peak[d]) rise_peak[d] = rise;
        rise_over[d] |= thr_hit;
      end else if (rise_peak[d] > 0) begin
        cg_pred_thr.sample(thr, rise_peak[d], rise_over[d]);
        rise_peak[d] = 0;
        rise_over[d] = 1'b0;
      end
      pred_level_prev[d] = level;
    end

    // Enable changes at a period boundary, against the domains in that cycle
    if (en && !pred_en_prev) cg_pred_enable.sample(any_over ? CovPredEnableOver : CovPredEnableQuiet);
    if (!en && pred_en_prev) begin
      if (!any_held) cg_pred_enable.sample(CovPredDisableQuiet);
      if (any_held) cg_pred_enable.sample(CovPredDisableHeld);
      if (any_held_over) cg_pred_enable.sample(CovPredDisableOver);
    end
    pred_en_prev = en;
  endfunction

  // Refused shift pair from management, judged on the written bytes merged with the held value
  function void sample_shift_refused(axi_access_t acc);
    logic [31:0] merged = regs.get(RegPredShift);
    int unsigned bytes = {acc.strb[1], acc.strb[0]};
    int unsigned fast, slow;
    if (acc.strb[0]) merged[7:0] = acc.data[7:0];
    if (acc.strb[1]) merged[15:8] = acc.data[15:8];
    fast = merged[2:0];
    slow = merged[11:8];
    if (fast > 4) cg_pred_refused.sample(CovShiftFastHigh, bytes);
    if (slow == 0) cg_pred_refused.sample(CovShiftSlowZero, bytes);
    if (slow > 8) cg_pred_refused.sample(CovShiftSlowHigh, bytes);
    if (slow <= fast) cg_pred_refused.sample(CovShiftSlowNotAbove, bytes);
  endfunction

  // Prediction table written while a level is held
  virtual function void write_edge(axi_access_t acc);
    if (pred == null || {acc.addr[15:2], 2'b00} != RegPredDisp) return;
    foreach (pred.level_now[d])
      if (pred.level_now[d] > 0) begin
        cg_pred_corner.sample(CovPredTableWriteHeld);
        return;
      end
  endfunction

  // Sample the boundary after the mirror has loaded its active copies
  virtual function void clock_edge(const ref kpc_snap_t s);
    if (!in_reset) sample_boundary(s);
  endfunction

  // Shadowed registers loaded at a period boundary
  function void sample_boundary(const ref kpc_snap_t s);
    logic [31:0] mode = regs.get(RegMode);
    logic [31:0] ctrl = regs.get(RegCtrl);
    int unsigned policy = mode[1:0], action = mode[5:4], parts = mode[11:8];
    if (!regs.period_now) return;
    if (ctrl[CtrlCapEn]) begin
      longint unsigned sum = 0;
      longint unsigned limit = regs.get(RegSocketLimit);
      bit all_demand = 1'b1;
      cg_policy.sample(policy, parts, policy != policy_prev);
      alloc_start = s.cycle;
      alloc_seen = 1'b1;

      // Guarantees of the partitions in use against the socket limit
      if (s.plat_pwr_limit < limit) limit = s.plat_pwr_limit;
      for (int unsigned p = 0; p < parts && p < MaxParts; p++) begin
        sum += regs.get(part_addr(p, PartGuarantee));
        if (regs.get(part_addr(p, PartDemand)) == 0) all_demand = 1'b0;
      end
      if (all_demand && sum == limit) cg_corner.sample(CovCornerGuaranteeSum);
    end
    if (action != action_prev && ctrl[CtrlDroopEn] && droop_active(s)) cg_action_change.sample(action_prev, action);
    policy_prev = policy;
    action_prev = action;
  endfunction

  // AXI accesses, classified with the partitions in use when they change state
  function void sample_accesses(const ref kpc_snap_t s);
    while (pending_acc.size() > 0 && pending_acc[0].hs_cycle + 2 <= s.cycle) begin
      axi_access_t acc = pending_acc.pop_front();
      int unsigned parts = (regs.get(RegMode) >> 8) & 32'hF;
      logic [15:0] a = {acc.addr[15:2], 2'b00};
      kpc_cov_req_e req;
      bit slverr = acc.status == AxiSlverr;
      if (acc.status != AxiOkay && acc.status != AxiSlverr) continue;
      if (acc.user == RequesterMgmt) req = CovReqMgmt;
      else if (acc.user < MaxParts) req = (acc.user < parts) ? CovReqPartInUse : CovReqPartIdle;
      else req = CovReqRefused;
      cg_axi.sample(req, acc.write, slverr);

      // Mode write while the allocator runs
      if (acc.write && !slverr && a == RegMode && alloc_seen && acc.hs_cycle + 2 > alloc_start &&
          acc.hs_cycle + 2 <= alloc_start + 300)
        cg_corner.sample(CovCornerModeInAlloc);
      if (acc.write && slverr && a == RegPredShift && acc.user == RequesterMgmt) sample_shift_refused(acc);
      if (slverr) continue;

      // Interrupt status reads and clears
      if (acc.write && a == RegIrqStatus) begin
        for (int unsigned b = 0; b < IrqCount; b++)
          if (acc.data[b] && acc.strb[b/8]) clear_pending[b] = 1'b1;
      end
      if (!acc.write && a == RegIrqStatus) begin
        for (int unsigned b = 0; b < IrqCount; b++) begin
          if (acc.data[b]) cg_irq.sample(b, CovIrqSet);
          if (clear_pending[b]) cg_irq.sample(b, acc.data[b] ? CovIrqSetAtClear : CovIrqCleared);
        end
        clear_pending = '0;
      end

      // Peak and sustained limits seen in the domain flags
      if (!acc.write && a >= DomBase && a < DomBase + MaxDomains * DomStride &&
          (a - DomBase) % DomStride == DomFlags) begin
        int unsigned d = (a - DomBase) / DomStride;
        if (acc.data[0]) cg_limit.sample(d, 1'b0);
        if (acc.data[1]) cg_limit.sample(d, 1'b1);
      end
    end
  endfunction

  // Keep accesses sorted by their handshake cycle
  function void access(axi_access_t acc);
    int pos = pending_acc.size();
    while (pos > 0 && pending_acc[pos-1].hs_cycle > acc.hs_cycle) pos--;
    pending_acc.insert(pos, acc);
  endfunction
endclass

// Forwards every completed access to the cover collector
class kpc_cover_axi extends kpc_axi_observer;
  kpc_cover cov;

  function new(kpc_cover cov);
    super.new("cover_axi");
    this.cov = cov;
  endfunction

  virtual function void access_done(axi_access_t acc);
    cov.access(acc);
  endfunction
endclass
