// Register read path

module kpc_cfg_read
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type cnt_req_t = kpc_pkg::cnt_req_t,
    parameter type cnt_rsp_t = kpc_pkg::cnt_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Read request in cycle 1
    input  logic                             rd_valid_i,
    input  map_decode_t                      rd_dec_i,
    input  logic                             rd_allowed_i,
    output logic                             rd_done_o,
    output logic                             rd_err_o,
    output map_data_t                        rd_data_o,
    // Register values, pending copies of the shadowed ones
    input  glob_regs_t                       glob_i,
    input  time_t                            release_stagger_i,
    input  dom_regs_t   [Cfg.NumDomains-1:0] dom_i,
    input  vcode_t      [Cfg.NumDomains-1:0] dom_boot_vcode_i,
    input  part_regs_t  [  Cfg.NumParts-1:0] part_i,
    input  part_idx_t   [  Cfg.NumCores-1:0] core_map_i,
    input  recip_t                           recip_i,
    input  logic                             tb_pending_i,
    input  logic                             vf_ok_i,
    // Exchange registers, pending copies of the shadowed ones, and exchange state
    input  d2d_regs_t                        d2d_i,
    input  d2d_status_t                      d2d_status_i,
    // Table words at the read index
    input  map_data_t                        rd_sensor_i,
    input  map_data_t                        rd_weight_i,
    input  map_data_t                        rd_vf_i,
    input  map_data_t                        rd_leak_i,
    input  map_data_t                        rd_base_i,
    // Telemetry access
    output cnt_req_t                         cnt_req_o,
    input  cnt_rsp_t                         cnt_rsp_i,
    input  energy_t     [  Cfg.NumParts-1:0] energy_i,
    input  irq_vec_t                         irq_status_i,
    // Sequencer status
    input  dom_state_t  [Cfg.NumDomains-1:0] dom_state_i,
    input  logic                             dvfs_active_i,
    input  logic        [Cfg.NumDomains-1:0] timeout_i,
    // Allocator status
    input  logic                             alloc_busy_i,
    input  pwr_t        [  Cfg.NumParts-1:0] part_budget_i,
    input  pwr_core_t   [  Cfg.NumCores-1:0] core_budget_i,
    input  logic                             socket_oversub_i,
    input  logic        [Cfg.NumDomains-1:0] dom_oversub_i,
    // PI status
    input  logic                             pi_busy_i,
    input  ratio_t      [  Cfg.NumParts-1:0] part_ratio_i,
    input  ratio_t      [Cfg.NumDomains-1:0] dom_ratio_i,
    input  disp_t       [  Cfg.NumCores-1:0] guard_cap_i,
    // Estimation status
    input  pwr_t        [  Cfg.NumParts-1:0] part_avg_i,
    input  pwr_core_t   [  Cfg.NumCores-1:0] core_est_i,
    input  pwr_t                             socket_pwr_i,
    input  logic        [  Cfg.NumCores-1:0] overrun_i,
    // Current limit status
    input  logic        [Cfg.NumDomains-1:0] peak_thr_i,
    input  logic        [Cfg.NumDomains-1:0] sust_active_i,
    input  pwr_t        [Cfg.NumDomains-1:0] dom_cap_i,
    input  cur_t        [Cfg.NumDomains-1:0] dom_cur_i,
    input  pwr_t        [Cfg.NumDomains-1:0] dom_pwr_i,
    // Thermal status
    input  logic        [Cfg.NumSensors-1:0] warn_i,
    input  logic        [Cfg.NumSensors-1:0] trip_i,
    input  logic        [Cfg.NumSensors-1:0] fault_i,
    input  logic                             prochot_i,
    // Droop status
    input  logic        [Cfg.NumDomains-1:0] dom_stretch_i
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned DataW = AxiDataW;
  localparam int unsigned GlobSlots = 2 ** MapWordW;
  localparam int unsigned BlockSlots = 32'(MapDomStride) / MapWordBytes;
  localparam int unsigned CoreGroups = 2 ** MapCoreGroupW;
  localparam int unsigned BlockWordW = $clog2(BlockSlots);
  localparam int unsigned CoreIndexW = $clog2(32'(MapCoreStride) / MapWordBytes);
  localparam int unsigned CntTimeoutW = 4;

  logic [NP-1:0][EnergyW-DataW-1:0] energy_hi_q;

  // Place a field at bit lsb of a register word
  function automatic map_data_t place(input map_data_t value, input int unsigned lsb);
    return value << lsb;
  endfunction

  // Read views of every register, padded to whole index ranges so that reads
  // select by array index rather than through a chain of compares
  logic [ GlobSlots-1:0][     DataW-1:0]            glob_view;
  logic [MaxDomains-1:0][BlockSlots-1:0][DataW-1:0] dom_view;
  logic [  MaxParts-1:0][BlockSlots-1:0][DataW-1:0] page_view;
  logic [CoreGroups-1:0][  MaxCores-1:0][DataW-1:0] core_view;

  always_comb begin
    glob_view = '0;
    glob_view[GwId] = MapIdValue;
    glob_view[GwCtrl] = place(32'(glob_i.droop_en), CtrlDroopEnLsb) |
        place(32'(glob_i.cap_en), CtrlCapEnLsb) | place(32'(glob_i.dvfs_en), CtrlDvfsEnLsb) |
        place(32'(glob_i.guard_en), CtrlGuardEnLsb);
    glob_view[GwMode] = place(32'(glob_i.policy), ModePolicyLsb) |
        place(32'(glob_i.action), ModeActionLsb) | place(32'(glob_i.parts_in_use), ModePartsLsb) |
        place(32'(glob_i.pred_en), ModePredEnLsb);
    glob_view[GwStatus] = place(32'(alloc_busy_i), StatusAllocBusyLsb) |
        place(32'(pi_busy_i), StatusPiBusyLsb) | place(32'(dvfs_active_i), StatusDvfsActiveLsb) |
        place(32'(prochot_i), StatusProchotLsb) | place(32'(socket_oversub_i), StatusOversubLsb) |
        place(32'(vf_ok_i), StatusVfOkLsb) | place(32'(tb_pending_i), StatusTbPendingLsb);
    glob_view[GwWindow] = 32'(glob_i.window_cycles);
    glob_view[GwPeriod] = 32'(glob_i.period_windows);
    glob_view[GwBucket] = 32'(glob_i.bucket_windows);
    glob_view[GwRecip] = 32'(recip_i);
    glob_view[GwSocketLimit] = 32'(glob_i.socket_limit);
    glob_view[GwKp] = 32'(glob_i.kp);
    glob_view[GwKi] = 32'(glob_i.ki);
    glob_view[GwGainShift] = 32'(glob_i.gain_shift);
    glob_view[GwRatioLimits] = place(32'(glob_i.floor_ratio), RatioFloorLsb) |
        place(32'(glob_i.ceil_ratio), RatioCeilLsb);
    glob_view[GwGuardMargin] = 32'(glob_i.guard_margin);
    glob_view[GwVfGuard] = 32'(glob_i.vf_guard);
    glob_view[GwHsTimeout] = 32'(glob_i.hs_timeout);
    glob_view[GwDroopDisp] = 32'(glob_i.droop_disp);
    glob_view[GwRampInterval] = 32'(glob_i.ramp_interval);
    glob_view[GwStaggerInterval] = 32'(glob_i.stagger_interval);
    glob_view[GwDispatchLevels] = place(32'(glob_i.wake_level), DispatchWakeLsb) |
        place(32'(glob_i.throttle_level), DispatchThrottleLsb);
    glob_view[GwIdleThr] = 32'(glob_i.idle_thr);
    glob_view[GwWeightShift] = 32'(glob_i.weight_shift);
    glob_view[GwHeadroom] = 32'(glob_i.headroom);
    glob_view[GwThermHyst] = 32'(glob_i.therm_hyst);
    glob_view[GwSensorRange] = place(32'(glob_i.sensor_min), SensorRangeMinLsb) |
        place(32'(glob_i.sensor_max), SensorRangeMaxLsb);
    glob_view[GwStuck] = place(32'(glob_i.stuck_buckets), StuckBucketsLsb) |
        place(32'(glob_i.stuck_delta), StuckDeltaLsb);
    glob_view[GwPeakHyst] = 32'(glob_i.peak_hyst);
    glob_view[GwSustWindow] = 32'(glob_i.sust_window);
    glob_view[GwIrqStatus] = 32'(irq_status_i);
    glob_view[GwIrqEn] = 32'(glob_i.irq_en);
    glob_view[GwSocketPwr] = 32'(socket_pwr_i);
    glob_view[GwWarn] = 32'(warn_i);
    glob_view[GwTrip] = 32'(trip_i);
    glob_view[GwFault] = 32'(fault_i);
    glob_view[GwOverrun] = 32'(overrun_i);
    glob_view[GwPredShift] = place(32'(glob_i.pred_fast_shift), PredFastLsb) |
        place(32'(glob_i.pred_slow_shift), PredSlowLsb);
    glob_view[GwPredMask] = 32'(glob_i.pred_mask);
    for (int l = 0; l < PredLevels; l++) begin
      glob_view[GwPredDisp] |= place(32'(glob_i.pred_disp[l]), l * PredDispStride);
    end
    glob_view[GwReleaseStagger] = 32'(release_stagger_i);
    glob_view[GwD2dRole] = 32'(d2d_i.role);
    glob_view[GwD2dWeights] = place(32'(d2d_i.weight_primary), D2dWeightPrimaryLsb) |
        place(32'(d2d_i.weight_secondary), D2dWeightSecondaryLsb);
    glob_view[GwD2dPeerReserve] = 32'(d2d_i.peer_reserve);
    glob_view[GwD2dUncappedDraw] = 32'(d2d_i.uncapped_draw);
    glob_view[GwD2dGrantStep] = 32'(d2d_i.grant_step);
    glob_view[GwD2dResendInterval] = 32'(d2d_i.resend_interval);
    glob_view[GwD2dSilentCount] = 32'(d2d_i.silent_count);
    glob_view[GwD2dReservation] = 32'(d2d_status_i.reservation);
    glob_view[GwD2dHolding] = 32'(d2d_status_i.holding);
    glob_view[GwD2dGrant] = place(32'(d2d_status_i.grant), D2dGrantValueLsb) |
        place(32'(d2d_status_i.grant_tag), D2dGrantTagLsb) |
        place(32'(d2d_status_i.grant_outstanding), D2dGrantOutstandingLsb);
    glob_view[GwD2dPeerGuarantee] = 32'(d2d_status_i.peer_guar);
    glob_view[GwD2dPeerDemand] = 32'(d2d_status_i.peer_demand);
    glob_view[GwD2dStatus] = place(32'(d2d_status_i.role), D2dStatusRoleLsb) |
        place(32'(d2d_status_i.link_up), D2dStatusLinkUpLsb) |
        place(32'(d2d_status_i.peer_valid), D2dStatusPeerValidLsb) |
        place(32'(d2d_status_i.grant_outstanding), D2dStatusOutstandingLsb) |
        place(32'(d2d_status_i.oversub), D2dStatusOversubLsb);
  end

  always_comb begin
    dom_view = '0;
    for (int d = 0; d < ND; d++) begin
      dom_view[d][DwHoldTime] = 32'(dom_i[d].hold_time);
      dom_view[d][DwPropCeil] = 32'(dom_i[d].prop_ceil);
      dom_view[d][DwDroopThr] = place(32'(dom_i[d].droop_hyst), DroopHystLsb);
      for (int l = 0; l < NumLevels - 1; l++) begin
        dom_view[d][DwDroopThr] |= place(32'(dom_i[d].droop_thr[l]), l * DroopThrStride);
      end
      dom_view[d][DwThermRatio] = place(32'(dom_i[d].therm_ceil), ThermCeilLsb) |
          place(32'(dom_i[d].therm_floor), ThermFloorLsb);
      dom_view[d][DwPeakLimit] = 32'(dom_i[d].peak_limit);
      dom_view[d][DwSustLimit] = 32'(dom_i[d].sust_limit);
      dom_view[d][DwCapMin] = 32'(dom_i[d].cap_min);
      dom_view[d][DwCapMax] = 32'(dom_i[d].cap_max);
      dom_view[d][DwState] = place(32'(dom_state_i[d].ratio), StateRatioLsb) |
          place(32'(dom_state_i[d].ratio_next), StateRatioNextLsb) |
          place(32'(dom_state_i[d].f_busy), StateFBusyLsb) |
          place(32'(dom_state_i[d].vcode), StateVcodeLsb);
      dom_view[d][DwReqRatio] = 32'(dom_ratio_i[d]);
      dom_view[d][DwFlags] = place(32'(peak_thr_i[d]), FlagsPeakThrLsb) | place(
          32'(sust_active_i[d]), FlagsSustActiveLsb) | place(32'(timeout_i[d]), FlagsTimeoutLsb) |
          place(32'(dom_oversub_i[d]), FlagsOversubLsb) |
          place(32'(dom_stretch_i[d]), FlagsStretchLsb);
      dom_view[d][DwCap] = 32'(dom_cap_i[d]);
      dom_view[d][DwCurrent] = 32'(dom_cur_i[d]);
      dom_view[d][DwPower] = 32'(dom_pwr_i[d]);
      dom_view[d][DwBootVcode] = 32'(dom_boot_vcode_i[d]);
      dom_view[d][DwPred] = place(32'(dom_i[d].pred_hold), PredHoldLsb) |
          place(32'(dom_i[d].pred_thr), PredThrLsb) | place(32'(dom_i[d].pred_entry), PredEntryLsb);
    end
  end

  always_comb begin
    core_view = '0;
    for (int c = 0; c < NC; c++) begin
      core_view[CgMap][c] = 32'(core_map_i[c]);
      core_view[CgEst][c] = 32'(core_est_i[c]);
      core_view[CgBudget][c] = 32'(core_budget_i[c]);
      core_view[CgGuard][c] = 32'(guard_cap_i[c]);
    end
  end

  always_comb begin
    page_view = '0;
    for (int p = 0; p < NP; p++) begin
      page_view[p][PwDemand] = 32'(part_i[p].demand);
      page_view[p][PwWeight] = 32'(part_i[p].weight);
      page_view[p][PwGuarantee] = 32'(part_i[p].guarantee);
      page_view[p][PwCap] = 32'(part_i[p].cap);
      page_view[p][PwRank] = 32'(part_i[p].rank);
      page_view[p][PwBudget] = 32'(part_budget_i[p]);
      page_view[p][PwAvgPwr] = 32'(part_avg_i[p]);
      page_view[p][PwRatio] = 32'(part_ratio_i[p]);
      page_view[p][PwEnergyLo] = energy_i[p][DataW-1:0];
      page_view[p][PwEnergyHi] = 32'(energy_hi_q[p]);
    end
  end

  // Read registers in the cycle after AR
  logic                       rd_ok;
  logic     [      DataW-1:0] rd_word;
  logic                       cnt_wait_q;
  logic     [CntTimeoutW-1:0] cnt_timer_q;
  cnt_req_t                   cnt_req_q;

  assign rd_ok = rd_allowed_i;

  // Keep lint quiet on the flags already folded into rd_allowed_i
  logic unused_dec_flags;
  assign unused_dec_flags = ^{rd_dec_i.hit, rd_dec_i.writable};

  always_comb begin
    rd_word = '0;
    unique case (rd_dec_i.block)
      BlkGlob: rd_word = glob_view[rd_dec_i.word];
      BlkSensor: rd_word = rd_sensor_i;
      BlkDom: rd_word = dom_view[rd_dec_i.unit][rd_dec_i.word[BlockWordW-1:0]];
      BlkCore:
      rd_word = core_view[rd_dec_i.unit[MapCoreGroupW-1:0]][rd_dec_i.index[CoreIndexW-1:0]];
      BlkWeight: rd_word = rd_weight_i;
      BlkVf: rd_word = rd_vf_i;
      BlkLeak: rd_word = rd_leak_i;
      BlkBase: rd_word = rd_base_i;
      BlkPage: rd_word = page_view[rd_dec_i.unit][rd_dec_i.word[BlockWordW-1:0]];
      default: rd_word = '0;
    endcase
  end

  // Latch the energy high word on a low-word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_hi_q <= '0;
    end else if (rd_valid_i && rd_ok && rd_dec_i.block == BlkPage && rd_dec_i.word == PwEnergyLo) begin
      for (int p = 0; p < NP; p++) begin
        if (32'(rd_dec_i.unit) == p) begin
          energy_hi_q[p] <= energy_i[p][EnergyW-1:DataW];
        end
      end
    end
  end

  // Fetch telemetry counters through the counter port
  logic cnt_start;
  logic cnt_timeout;

  assign cnt_start   = rd_valid_i && rd_ok && (rd_dec_i.block == BlkCnt);
  assign cnt_timeout = cnt_wait_q && (cnt_timer_q == '1) && !cnt_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_req_q   <= '0;
      cnt_wait_q  <= 1'b0;
      cnt_timer_q <= '0;
    end else begin
      cnt_req_q.valid <= cnt_start;
      if (cnt_start) begin
        cnt_req_q.index <= rd_dec_i.index[CounterIdxW-1:0];
        cnt_wait_q      <= 1'b1;
        cnt_timer_q     <= '0;
      end else if (cnt_wait_q) begin
        cnt_timer_q <= cnt_timer_q + 1'b1;
        if (cnt_rsp_i.valid || cnt_timeout) begin
          cnt_wait_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (cnt_wait_q) begin
      rd_done_o = cnt_rsp_i.valid || cnt_timeout;
      rd_err_o  = !cnt_rsp_i.valid;
      rd_data_o = cnt_rsp_i.data;
    end else begin
      rd_done_o = rd_valid_i && !cnt_start;
      rd_err_o  = !rd_ok;
      rd_data_o = rd_word;
    end
  end

  assign cnt_req_o = cnt_req_q;

  // Assertions
`ifndef SYNTHESIS
  a_counter_request_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_req_q.valid |=> !cnt_req_q.valid);
  a_counter_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_wait_q && cnt_timer_q == '1 |=> !cnt_wait_q);
  a_no_request_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_wait_q |-> !cnt_start);
`endif

endmodule
