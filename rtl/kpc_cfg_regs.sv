// Register banks, shadows and timebase

module kpc_cfg_regs
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Write request in cycle 1, commit in cycle 2
    input  logic                             wr_valid_i,
    input  map_decode_t                      wr_dec_i,
    input  logic                             wr_allowed_i,
    input  map_data_t                        wr_data_i,
    input  map_strb_t                        wr_strb_i,
    output logic                             wr_done_o,
    output logic                             wr_err_o,
    output logic                             wr_commit_o,
    // Table state the value checks use
    input  logic                             vf_ok_i,
    input  logic                             dvfs_active_i,
    // Timebase
    output tick_t                            tick_o,
    output recip_t                           recip_o,
    output logic                             tb_pending_o,
    // Pending copies, as reads return them
    output glob_regs_t                       glob_pend_o,
    output part_regs_t  [  Cfg.NumParts-1:0] part_pend_o,
    output part_idx_t   [  Cfg.NumCores-1:0] core_map_pend_o,
    output d2d_regs_t                        d2d_pend_o,
    // Values the units use
    output glob_regs_t                       glob_o,
    output time_t                            release_stagger_o,
    output dom_regs_t   [Cfg.NumDomains-1:0] dom_o,
    output vcode_t      [Cfg.NumDomains-1:0] boot_vcode_o,
    output part_regs_t  [  Cfg.NumParts-1:0] part_o,
    output part_idx_t   [  Cfg.NumCores-1:0] core_map_o,
    output d2d_regs_t                        d2d_o,
    output part_count_t                      act_parts_o,
    output irq_vec_t                         irq_clear_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned ByteW = 8;

  typedef logic [NumLevels-1:0][DispW-1:0] droop_disp_t;

  // Register reset values
  localparam glob_regs_t GlobReset = '{
      droop_en: 1'b0,
      cap_en: 1'b0,
      dvfs_en: 1'b0,
      guard_en: 1'b0,
      policy: PolicyFair,
      action: ActionStretch,
      parts_in_use: 4'd1,
      window_cycles: TimeW'(Cfg.WindowCycles),
      period_windows: TimeW'(Cfg.PeriodWindows),
      bucket_windows: TimeW'(Cfg.BucketWindows),
      socket_limit: '1,
      kp: '0,
      ki: '0,
      gain_shift: '0,
      floor_ratio: 6'd8,
      ceil_ratio: ratio_t'(Cfg.BootRatio),
      guard_margin: 16'h0400,
      vf_guard: 8'd2,
      hs_timeout: 16'd4000,
      droop_disp: 16'h48CF,
      ramp_interval: 16'd100,
      stagger_interval: 16'd100,
      wake_level: 4'd4,
      throttle_level: 4'd4,
      idle_thr: 16'h0100,
      weight_shift: 5'd10,
      headroom: 8'd32,
      therm_hyst: 12'd16,
      sensor_min: 12'h001,
      sensor_max: 12'hFFE,
      stuck_buckets: 8'd16,
      stuck_delta: 16'h0800,
      peak_hyst: 16'h0040,
      sust_window: 7'd16,
      irq_en: '0,
      pred_en: 1'b0,
      pred_fast_shift: 3'd2,
      pred_slow_shift: 4'd5,
      pred_mask: 8'd16,
      pred_disp: {4'd8, 4'd10, 4'd12}
  };

  localparam dom_regs_t DomReset = '{
      hold_time: 16'd64,
      prop_ceil: 2'd1,
      droop_thr: {6'd4, 6'd8, 6'd12},
      droop_hyst: 6'd2,
      therm_ceil: 6'd16,
      therm_floor: 6'd8,
      peak_limit: '1,
      sust_limit: '1,
      cap_min: '0,
      cap_max: '1,
      pred_hold: 16'd64,
      pred_thr: 10'd78,
      pred_entry: 2'd2
  };

  // Boot rail voltage, the lowest code of the reset V/F table
  localparam vcode_t BootVcodeReset = vcode_t'(VfResetBase);

  // Release stagger. It sits outside glob_regs_t, so that the units taking the
  // struct keep their netlists.
  localparam time_t ReleaseStaggerReset = 16'd64;

  localparam d2d_regs_t D2dReset = '{
      role: RoleStandalone,
      weight_primary: 8'd1,
      weight_secondary: 8'd1,
      peer_reserve: '1,
      uncapped_draw: '1,
      grant_step: 24'd1024,
      resend_interval: 16'd4000,
      silent_count: 8'd8
  };

  function automatic part_regs_t part_reset(input part_idx_t index);
    return '{demand: '0, weight: 8'd1, guarantee: '0, cap: '1, rank: index};
  endfunction

  // Register storage; shadowed fields of glob_q are the pending copies
  glob_regs_t           glob_q;
  time_t                release_stagger_q;
  policy_e              act_policy_q;
  action_e              act_action_q;
  logic                 act_pred_en_q;
  part_count_t          act_parts_q;
  pwr_t                 act_socket_limit_q;
  gain_t                act_kp_q;
  gain_t                act_ki_q;
  shift_t               act_gain_shift_q;
  dom_regs_t   [ND-1:0] dom_q;
  vcode_t      [ND-1:0] boot_vcode_q;
  part_regs_t  [NP-1:0] part_q;
  part_regs_t  [NP-1:0] part_act_q;
  part_idx_t   [NC-1:0] core_map_q;
  part_idx_t   [NC-1:0] core_map_act_q;
  d2d_regs_t            d2d_q;
  role_e                act_role_q;
  die_weight_t          act_weight_primary_q;
  die_weight_t          act_weight_secondary_q;
  pwr_t                 act_peer_reserve_q;
  pwr_t                 act_grant_step_q;
  irq_vec_t             irq_clear_q;
  logic                 wr_exec_q;
  logic                 wr_err;
  logic                 wr_commit;

  // Timebase
  time_t                act_window;
  time_t                act_period;
  time_t                act_bucket;
  recip_t               recip;
  logic                 tb_pending;
  logic                 tb_write;
  tick_t                tick;

  kpc_cfg_timebase #(
      .Cfg(Cfg)
  ) u_timebase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (tb_write),
      .pend_window_i(glob_q.window_cycles),
      .pend_period_i(glob_q.period_windows),
      .pend_bucket_i(glob_q.bucket_windows),
      .act_window_o (act_window),
      .act_period_o (act_period),
      .act_bucket_o (act_bucket),
      .recip_o      (recip),
      .pending_o    (tb_pending),
      .tick_o       (tick)
  );

  // Keep lint quiet on the flags already folded into wr_allowed_i
  logic unused_dec_flags;
  assign unused_dec_flags = ^{wr_dec_i.hit, wr_dec_i.writable};

  // Merge the strobed bytes of the write into a field placed at bit lsb. Each
  // byte is a mux on its strobe, which synthesis folds into the flop enables.
  function automatic map_data_t field(input map_data_t old, input int unsigned lsb);
    map_data_t placed;
    map_data_t merged;
    placed = old << lsb;
    for (int b = 0; b < MapWordBytes; b++) begin
      merged[b*ByteW+:ByteW] = wr_strb_i[b] ? wr_data_i[b*ByteW+:ByteW] : placed[b*ByteW+:ByteW];
    end
    return merged >> lsb;
  endfunction

  // Shortest window of each period below PeriodFull windows. From PeriodFull
  // windows on, any window of MinWindowCycles or more gives a long enough period.
  localparam int unsigned PeriodFull =
      (MinPeriodCycles + 32'(MinWindowCycles) - 1) / 32'(MinWindowCycles);
  localparam int unsigned PeriodFullW = $clog2(PeriodFull);

  typedef time_t [PeriodFull-1:0] window_table_t;

  function automatic window_table_t min_window_table();
    window_table_t table_out;
    // Period 0 is refused on its own
    table_out[0] = '1;
    for (int p = 1; p < PeriodFull; p++) begin
      table_out[p] = time_t'((MinPeriodCycles + p - 1) / p);
    end
    return table_out;
  endfunction

  localparam window_table_t MinWindowFor = min_window_table();

  time_t        window_new;
  time_t        period_new;
  logic         period_long;
  logic         period_long_q;

  // Merge the strobed bytes into the fields that the value checks look at
  logic         dvfs_en_new;
  logic         cap_en_new;
  policy_e      policy_new;
  action_e      action_new;
  part_count_t  parts_new;
  time_t        bucket_new;
  sust_window_t sust_new;
  disp_t        wake_new;
  pred_fast_t   pred_fast_new;
  pred_slow_t   pred_slow_new;
  role_e        role_new;

  assign dvfs_en_new = 1'(field(32'(glob_q.dvfs_en), CtrlDvfsEnLsb));
  assign cap_en_new = 1'(field(32'(glob_q.cap_en), CtrlCapEnLsb));
  assign policy_new = policy_e'(field(32'(glob_q.policy), ModePolicyLsb));
  assign action_new = action_e'(field(32'(glob_q.action), ModeActionLsb));
  assign parts_new = part_count_t'(field(32'(glob_q.parts_in_use), ModePartsLsb));
  assign bucket_new = time_t'(field(32'(glob_q.bucket_windows), 0));
  assign sust_new = sust_window_t'(field(32'(glob_q.sust_window), 0));
  assign wake_new = disp_t'(field(32'(glob_q.wake_level), DispatchWakeLsb));
  assign pred_fast_new = pred_fast_t'(field(32'(glob_q.pred_fast_shift), PredFastLsb));
  assign pred_slow_new = pred_slow_t'(field(32'(glob_q.pred_slow_shift), PredSlowLsb));
  assign role_new = role_e'(field(32'(d2d_q.role), 0));

  // Check the timebase candidate a cycle ahead of the commit. The pending
  // window is never below MinWindowCycles, so a period write needs no window check.
  assign window_new = (wr_dec_i.block == BlkGlob && wr_dec_i.word == GwWindow) ? time_t'(field(
      32'(glob_q.window_cycles), 0
  )) : glob_q.window_cycles;
  assign period_new = (wr_dec_i.block == BlkGlob && wr_dec_i.word == GwPeriod) ? time_t'(field(
      32'(glob_q.period_windows), 0
  )) : glob_q.period_windows;

  assign period_long = (32'(period_new) >= PeriodFull) ||
      ((period_new != '0) && (window_new >= MinWindowFor[period_new[PeriodFullW-1:0]]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_exec_q     <= 1'b0;
      period_long_q <= 1'b0;
    end else begin
      wr_exec_q <= wr_valid_i;
      if (wr_valid_i) begin
        period_long_q <= period_long;
      end
    end
  end

  // Check the write in its commit cycle
  logic value_err;

  always_comb begin
    value_err = 1'b0;
    if (wr_dec_i.block == BlkGlob) begin
      unique case (wr_dec_i.word)
        // Refuse capping while a role change waits for its boundary, so that a
        // role always comes into force with capping disabled
        GwCtrl: value_err = (dvfs_en_new && !vf_ok_i) || (cap_en_new && (d2d_q.role != act_role_q));
        GwMode:
        value_err = !(policy_new inside {PolicyFair, PolicyStrict, PolicyHardCap}) ||
            !(action_new inside {ActionStretch, ActionThrottle, ActionBoth}) ||
            (parts_new == '0) || (32'(parts_new) > NP);
        GwWindow: value_err = (window_new < MinWindowCycles) || !period_long_q;
        GwPeriod: value_err = !period_long_q;
        GwBucket: value_err = bucket_new == '0;
        GwSustWindow: value_err = (sust_new == '0) || (32'(sust_new) > SustWindowMax);
        GwDispatchLevels: value_err = wake_new == '0;
        GwPredShift:
        value_err = (32'(pred_fast_new) > PredFastMax) || (pred_slow_new == '0) ||
            (32'(pred_slow_new) > PredSlowMax) || (32'(pred_slow_new) <= 32'(pred_fast_new));
        GwD2dRole:
        value_err = glob_q.cap_en || !(role_new inside {RoleStandalone, RolePrimary, RoleSecondary});
        default: value_err = 1'b0;
      endcase
    end else if (wr_dec_i.block == BlkVf) begin
      value_err = glob_q.dvfs_en || dvfs_active_i;
    end
  end

  assign wr_err = !wr_allowed_i || value_err;
  assign wr_commit = wr_exec_q && !wr_err;
  assign tb_write  = wr_commit && (wr_dec_i.block == BlkGlob) &&
      (wr_dec_i.word inside {GwWindow, GwPeriod, GwBucket});

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glob_q <= GlobReset;
    end else if (wr_commit && wr_dec_i.block == BlkGlob) begin
      unique case (wr_dec_i.word)
        GwCtrl: begin
          glob_q.droop_en <= 1'(field(32'(glob_q.droop_en), CtrlDroopEnLsb));
          glob_q.cap_en   <= 1'(field(32'(glob_q.cap_en), CtrlCapEnLsb));
          glob_q.dvfs_en  <= 1'(field(32'(glob_q.dvfs_en), CtrlDvfsEnLsb));
          glob_q.guard_en <= 1'(field(32'(glob_q.guard_en), CtrlGuardEnLsb));
        end
        GwMode: begin
          glob_q.policy       <= policy_new;
          glob_q.action       <= action_new;
          glob_q.parts_in_use <= parts_new;
          glob_q.pred_en      <= 1'(field(32'(glob_q.pred_en), ModePredEnLsb));
        end
        GwWindow: glob_q.window_cycles <= window_new;
        GwPeriod: glob_q.period_windows <= period_new;
        GwBucket: glob_q.bucket_windows <= bucket_new;
        GwSocketLimit: glob_q.socket_limit <= pwr_t'(field(32'(glob_q.socket_limit), 0));
        GwKp: glob_q.kp <= gain_t'(field(32'(glob_q.kp), 0));
        GwKi: glob_q.ki <= gain_t'(field(32'(glob_q.ki), 0));
        GwGainShift: glob_q.gain_shift <= shift_t'(field(32'(glob_q.gain_shift), 0));
        GwRatioLimits: begin
          glob_q.floor_ratio <= ratio_t'(field(32'(glob_q.floor_ratio), RatioFloorLsb));
          glob_q.ceil_ratio  <= ratio_t'(field(32'(glob_q.ceil_ratio), RatioCeilLsb));
        end
        GwGuardMargin: glob_q.guard_margin <= pwr_core_t'(field(32'(glob_q.guard_margin), 0));
        GwVfGuard: glob_q.vf_guard <= vcode_t'(field(32'(glob_q.vf_guard), 0));
        GwHsTimeout: glob_q.hs_timeout <= time_t'(field(32'(glob_q.hs_timeout), 0));
        GwDroopDisp: glob_q.droop_disp <= droop_disp_t'(field(32'(glob_q.droop_disp), 0));
        GwRampInterval: glob_q.ramp_interval <= time_t'(field(32'(glob_q.ramp_interval), 0));
        GwStaggerInterval:
        glob_q.stagger_interval <= time_t'(field(32'(glob_q.stagger_interval), 0));
        GwDispatchLevels: begin
          glob_q.wake_level     <= wake_new;
          glob_q.throttle_level <= disp_t'(field(32'(glob_q.throttle_level), DispatchThrottleLsb));
        end
        GwIdleThr: glob_q.idle_thr <= pwr_core_t'(field(32'(glob_q.idle_thr), 0));
        GwWeightShift: glob_q.weight_shift <= shift_t'(field(32'(glob_q.weight_shift), 0));
        GwHeadroom: glob_q.headroom <= headroom_t'(field(32'(glob_q.headroom), 0));
        GwThermHyst: glob_q.therm_hyst <= temp_t'(field(32'(glob_q.therm_hyst), 0));
        GwSensorRange: begin
          glob_q.sensor_min <= temp_t'(field(32'(glob_q.sensor_min), SensorRangeMinLsb));
          glob_q.sensor_max <= temp_t'(field(32'(glob_q.sensor_max), SensorRangeMaxLsb));
        end
        GwStuck: begin
          glob_q.stuck_buckets <= bucket_count_t'(field(
              32'(glob_q.stuck_buckets), StuckBucketsLsb
          ));
          glob_q.stuck_delta <= pwr_core_t'(field(32'(glob_q.stuck_delta), StuckDeltaLsb));
        end
        GwPeakHyst: glob_q.peak_hyst <= cur_t'(field(32'(glob_q.peak_hyst), 0));
        GwSustWindow: glob_q.sust_window <= sust_new;
        GwIrqEn: glob_q.irq_en <= irq_vec_t'(field(32'(glob_q.irq_en), 0));
        GwPredShift: begin
          glob_q.pred_fast_shift <= pred_fast_new;
          glob_q.pred_slow_shift <= pred_slow_new;
        end
        GwPredMask: glob_q.pred_mask <= pred_mask_t'(field(32'(glob_q.pred_mask), 0));
        GwPredDisp: begin
          for (int l = 0; l < PredLevels; l++) begin
            glob_q.pred_disp[l] <= disp_t'(field(32'(glob_q.pred_disp[l]), l * PredDispStride));
          end
        end
        default: ;
      endcase
    end
  end

  // Release stagger, not shadowed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_stagger_q <= ReleaseStaggerReset;
    end else if (wr_commit && wr_dec_i.block == BlkGlob && wr_dec_i.word == GwReleaseStagger) begin
      release_stagger_q <= time_t'(field(32'(release_stagger_q), 0));
    end
  end

  assign release_stagger_o = release_stagger_q;

  // Exchange registers, pending copies of the shadowed ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2d_q <= D2dReset;
    end else if (wr_commit && wr_dec_i.block == BlkGlob) begin
      unique case (wr_dec_i.word)
        GwD2dRole: d2d_q.role <= role_new;
        GwD2dWeights: begin
          d2d_q.weight_primary <= die_weight_t'(field(
              32'(d2d_q.weight_primary), D2dWeightPrimaryLsb
          ));
          d2d_q.weight_secondary <= die_weight_t'(field(
              32'(d2d_q.weight_secondary), D2dWeightSecondaryLsb
          ));
        end
        GwD2dPeerReserve: d2d_q.peer_reserve <= pwr_t'(field(32'(d2d_q.peer_reserve), 0));
        GwD2dUncappedDraw: d2d_q.uncapped_draw <= pwr_t'(field(32'(d2d_q.uncapped_draw), 0));
        GwD2dGrantStep: d2d_q.grant_step <= pwr_t'(field(32'(d2d_q.grant_step), 0));
        GwD2dResendInterval: d2d_q.resend_interval <= time_t'(field(32'(d2d_q.resend_interval), 0));
        GwD2dSilentCount: d2d_q.silent_count <= silent_count_t'(field(32'(d2d_q.silent_count), 0));
        default: ;
      endcase
    end
  end

  // Clear interrupt status one cycle after the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_clear_q <= '0;
    end else if (wr_commit && wr_dec_i.block == BlkGlob && wr_dec_i.word == GwIrqStatus) begin
      irq_clear_q <= irq_vec_t'(field('0, 0));
    end else begin
      irq_clear_q <= '0;
    end
  end

  // Domain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < ND; d++) begin
        dom_q[d]        <= DomReset;
        boot_vcode_q[d] <= BootVcodeReset;
      end
    end else if (wr_commit && wr_dec_i.block == BlkDom) begin
      for (int d = 0; d < ND; d++) begin
        if (32'(wr_dec_i.unit) == d) begin
          unique case (wr_dec_i.word)
            DwHoldTime: dom_q[d].hold_time <= time_t'(field(32'(dom_q[d].hold_time), 0));
            DwPropCeil: dom_q[d].prop_ceil <= level_t'(field(32'(dom_q[d].prop_ceil), 0));
            DwDroopThr: begin
              for (int l = 0; l < NumLevels - 1; l++) begin
                dom_q[d].droop_thr[l] <=
                    count_t'(field(32'(dom_q[d].droop_thr[l]), l * DroopThrStride));
              end
              dom_q[d].droop_hyst <= count_t'(field(32'(dom_q[d].droop_hyst), DroopHystLsb));
            end
            DwThermRatio: begin
              dom_q[d].therm_ceil  <= ratio_t'(field(32'(dom_q[d].therm_ceil), ThermCeilLsb));
              dom_q[d].therm_floor <= ratio_t'(field(32'(dom_q[d].therm_floor), ThermFloorLsb));
            end
            DwPeakLimit: dom_q[d].peak_limit <= cur_t'(field(32'(dom_q[d].peak_limit), 0));
            DwSustLimit: dom_q[d].sust_limit <= cur_t'(field(32'(dom_q[d].sust_limit), 0));
            DwCapMin: dom_q[d].cap_min <= pwr_t'(field(32'(dom_q[d].cap_min), 0));
            DwCapMax: dom_q[d].cap_max <= pwr_t'(field(32'(dom_q[d].cap_max), 0));
            DwBootVcode: boot_vcode_q[d] <= vcode_t'(field(32'(boot_vcode_q[d]), 0));
            DwPred: begin
              dom_q[d].pred_hold  <= time_t'(field(32'(dom_q[d].pred_hold), PredHoldLsb));
              dom_q[d].pred_thr   <= pred_thr_t'(field(32'(dom_q[d].pred_thr), PredThrLsb));
              dom_q[d].pred_entry <= level_t'(field(32'(dom_q[d].pred_entry), PredEntryLsb));
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Shadowed registers: pending copies take writes, active copies load at the period strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NP; p++) begin
        part_q[p] <= part_reset(part_idx_t'(p));
      end
    end else if (wr_commit && wr_dec_i.block == BlkPage) begin
      for (int p = 0; p < NP; p++) begin
        if (32'(wr_dec_i.unit) == p) begin
          unique case (wr_dec_i.word)
            PwDemand: part_q[p].demand <= pwr_t'(field(32'(part_q[p].demand), 0));
            PwWeight: part_q[p].weight <= part_weight_t'(field(32'(part_q[p].weight), 0));
            PwGuarantee: part_q[p].guarantee <= pwr_t'(field(32'(part_q[p].guarantee), 0));
            PwCap: part_q[p].cap <= pwr_t'(field(32'(part_q[p].cap), 0));
            PwRank: part_q[p].rank <= part_idx_t'(field(32'(part_q[p].rank), 0));
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_map_q <= '0;
    end else if (wr_commit && wr_dec_i.block == BlkCore) begin
      for (int c = 0; c < NC; c++) begin
        if (32'(wr_dec_i.index) == c) begin
          core_map_q[c] <= part_idx_t'(field(32'(core_map_q[c]), 0));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_policy_q       <= GlobReset.policy;
      act_action_q       <= GlobReset.action;
      act_pred_en_q      <= GlobReset.pred_en;
      act_parts_q        <= GlobReset.parts_in_use;
      act_socket_limit_q <= GlobReset.socket_limit;
      act_kp_q           <= GlobReset.kp;
      act_ki_q           <= GlobReset.ki;
      act_gain_shift_q   <= GlobReset.gain_shift;
      for (int p = 0; p < NP; p++) begin
        part_act_q[p] <= part_reset(part_idx_t'(p));
      end
      core_map_act_q         <= '0;
      act_role_q             <= D2dReset.role;
      act_weight_primary_q   <= D2dReset.weight_primary;
      act_weight_secondary_q <= D2dReset.weight_secondary;
      act_peer_reserve_q     <= D2dReset.peer_reserve;
      act_grant_step_q       <= D2dReset.grant_step;
    end else if (tick.period) begin
      act_policy_q           <= glob_q.policy;
      act_action_q           <= glob_q.action;
      act_pred_en_q          <= glob_q.pred_en;
      act_parts_q            <= glob_q.parts_in_use;
      act_socket_limit_q     <= glob_q.socket_limit;
      act_kp_q               <= glob_q.kp;
      act_ki_q               <= glob_q.ki;
      act_gain_shift_q       <= glob_q.gain_shift;
      part_act_q             <= part_q;
      core_map_act_q         <= core_map_q;
      act_role_q             <= d2d_q.role;
      act_weight_primary_q   <= d2d_q.weight_primary;
      act_weight_secondary_q <= d2d_q.weight_secondary;
      act_peer_reserve_q     <= d2d_q.peer_reserve;
      act_grant_step_q       <= d2d_q.grant_step;
    end
  end

  // Outputs
  always_comb begin
    glob_o                = glob_q;
    glob_o.policy         = act_policy_q;
    glob_o.action         = act_action_q;
    glob_o.pred_en        = act_pred_en_q;
    glob_o.parts_in_use   = act_parts_q;
    glob_o.window_cycles  = act_window;
    glob_o.period_windows = act_period;
    glob_o.bucket_windows = act_bucket;
    glob_o.socket_limit   = act_socket_limit_q;
    glob_o.kp             = act_kp_q;
    glob_o.ki             = act_ki_q;
    glob_o.gain_shift     = act_gain_shift_q;
  end

  always_comb begin
    d2d_o                  = d2d_q;
    d2d_o.role             = act_role_q;
    d2d_o.weight_primary   = act_weight_primary_q;
    d2d_o.weight_secondary = act_weight_secondary_q;
    d2d_o.peer_reserve     = act_peer_reserve_q;
    d2d_o.grant_step       = act_grant_step_q;
  end

  assign wr_done_o       = wr_exec_q;
  assign wr_err_o        = wr_err;
  assign wr_commit_o     = wr_commit;
  assign tick_o          = tick;
  assign recip_o         = recip;
  assign tb_pending_o    = tb_pending;
  assign glob_pend_o     = glob_q;
  assign part_pend_o     = part_q;
  assign core_map_pend_o = core_map_q;
  assign d2d_pend_o      = d2d_q;
  assign dom_o           = dom_q;
  assign boot_vcode_o    = boot_vcode_q;
  assign part_o          = part_act_q;
  assign core_map_o      = core_map_act_q;
  assign act_parts_o     = act_parts_q;
  assign irq_clear_o     = irq_clear_q;

  // Assertions
`ifndef SYNTHESIS
  a_vf_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_dec_i.block == BlkVf |-> !glob_q.dvfs_en && !dvfs_active_i);
  a_dvfs_enable_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(glob_q.dvfs_en) |-> $past(vf_ok_i));
  a_parts_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_parts_q != '0 && 32'(act_parts_q) <= NP && glob_q.parts_in_use != '0);
  a_wake_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) glob_q.wake_level != '0);
  a_modes_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_policy_q inside {PolicyFair, PolicyStrict, PolicyHardCap} &&
      act_action_q inside {ActionStretch, ActionThrottle, ActionBoth});
  a_pred_shift_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(glob_q.pred_fast_shift) <= PredFastMax && glob_q.pred_slow_shift != '0 &&
      32'(glob_q.pred_slow_shift) <= PredSlowMax &&
      glob_q.pred_slow_shift > pred_slow_t'(glob_q.pred_fast_shift));
  a_pred_en_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tick.period |=> $stable(act_pred_en_q));
  a_period_long_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      glob_q.window_cycles >= MinWindowCycles &&
      32'(glob_q.window_cycles) * 32'(glob_q.period_windows) >= MinPeriodCycles);
  a_period_check_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_exec_q && wr_dec_i.block == BlkGlob && wr_dec_i.word inside {GwWindow, GwPeriod} &&
      window_new >= MinWindowCycles |->
      period_long_q == (32'(window_new) * 32'(period_new) >= MinPeriodCycles));
  a_role_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d2d_q.role inside {RoleStandalone, RolePrimary, RoleSecondary} &&
      act_role_q inside {RoleStandalone, RolePrimary, RoleSecondary});
  a_role_settled_capped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) glob_q.cap_en |-> (d2d_q.role == act_role_q));
  a_role_write_uncapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_dec_i.block == BlkGlob && wr_dec_i.word == GwD2dRole |-> !glob_q.cap_en);
  a_d2d_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tick.period |=> $stable(
      {
        act_role_q,
        act_weight_primary_q,
        act_weight_secondary_q,
        act_peer_reserve_q,
        act_grant_step_q
      }
  ));
  a_commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_exec_q |=> !wr_exec_q);
`endif

endmodule
