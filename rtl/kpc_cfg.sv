// Configuration, registers and timebase

module kpc_cfg
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type axi_req_t = axi_lite_req_t,
    parameter type axi_rsp_t = axi_lite_rsp_t,
    parameter type cnt_req_t = kpc_pkg::cnt_req_t,
    parameter type cnt_rsp_t = kpc_pkg::cnt_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register port
    input  axi_req_t                          axi_req_i,
    output axi_rsp_t                          axi_rsp_o,
    // Timebase
    output tick_t                             tick_o,
    output recip_t                            period_recip_o,
    // Register values
    output glob_regs_t                        glob_o,
    output dom_regs_t    [Cfg.NumDomains-1:0] dom_o,
    output part_regs_t   [  Cfg.NumParts-1:0] part_o,
    output sensor_regs_t [Cfg.NumSensors-1:0] sensor_o,
    output part_idx_t    [  Cfg.NumCores-1:0] core_map_o,
    output weight_t      [ Cfg.NumEvents-1:0] weight_o,
    output leak_table_t                       leak_o,
    output vf_table_t                         vf_min_o,
    output baseline_t    [Cfg.NumDomains-1:0] baseline_o,
    // Telemetry access
    output irq_vec_t                          irq_clear_o,
    output cnt_req_t                          cnt_req_o,
    input  cnt_rsp_t                          cnt_rsp_i,
    input  energy_t      [  Cfg.NumParts-1:0] energy_i,
    input  irq_vec_t                          irq_status_i,
    // Sequencer status
    input  dom_state_t   [Cfg.NumDomains-1:0] dom_state_i,
    input  logic                              dvfs_active_i,
    input  logic         [Cfg.NumDomains-1:0] timeout_i,
    // Allocator status
    input  logic                              alloc_busy_i,
    input  pwr_t         [  Cfg.NumParts-1:0] part_budget_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_budget_i,
    input  logic                              socket_oversub_i,
    input  logic         [Cfg.NumDomains-1:0] dom_oversub_i,
    // PI status
    input  logic                              pi_busy_i,
    input  ratio_t       [  Cfg.NumParts-1:0] part_ratio_i,
    input  ratio_t       [Cfg.NumDomains-1:0] dom_ratio_i,
    input  disp_t        [  Cfg.NumCores-1:0] guard_cap_i,
    // Estimation status
    input  pwr_t         [  Cfg.NumParts-1:0] part_avg_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_est_i,
    input  pwr_t                              socket_pwr_i,
    input  logic         [  Cfg.NumCores-1:0] overrun_i,
    // Current limit status
    input  logic         [Cfg.NumDomains-1:0] peak_thr_i,
    input  logic         [Cfg.NumDomains-1:0] sust_active_i,
    input  pwr_t         [Cfg.NumDomains-1:0] dom_cap_i,
    input  cur_t         [Cfg.NumDomains-1:0] dom_cur_i,
    input  pwr_t         [Cfg.NumDomains-1:0] dom_pwr_i,
    // Thermal status
    input  logic         [Cfg.NumSensors-1:0] warn_i,
    input  logic         [Cfg.NumSensors-1:0] trip_i,
    input  logic         [Cfg.NumSensors-1:0] fault_i,
    input  logic                              prochot_i,
    // Droop status
    input  logic         [Cfg.NumDomains-1:0] dom_stretch_i
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NS = Cfg.NumSensors;
  localparam int unsigned NE = Cfg.NumEvents;
  localparam int unsigned DataW = AxiDataW;
  localparam int unsigned ByteW = 8;
  localparam int unsigned GlobSlots = 2 ** MapWordW;
  localparam int unsigned BlockSlots = 32'(MapDomStride) / MapWordBytes;
  localparam int unsigned CoreGroups = 2 ** MapCoreGroupW;
  localparam int unsigned CntTimeoutW = 4;

  // Address bits of the instance and of the word within a block
  localparam int unsigned DomUnitLsb = $clog2(MapDomStride);
  localparam int unsigned CoreGroupLsb = $clog2(MapCoreStride);
  localparam int unsigned BaselineUnitLsb = $clog2(MapBaselineStride);
  localparam int unsigned PartUnitLsb = $clog2(MapPartStride);
  localparam int unsigned BlockWordW = $clog2(BlockSlots);
  localparam int unsigned CoreIndexW = $clog2(32'(MapCoreStride) / MapWordBytes);

  typedef logic [NumLevels-1:0][DispW-1:0] droop_disp_t;

  localparam int unsigned BlockW = 4;

  typedef enum logic [BlockW-1:0] {
    BlkNone,
    BlkGlob,
    BlkSensor,
    BlkDom,
    BlkCore,
    BlkWeight,
    BlkVf,
    BlkLeak,
    BlkBase,
    BlkCnt,
    BlkPage
  } block_e;

  // Decoded address: unit is the domain, partition or core register group,
  // index the entry of a table or array, word the register of a block or page
  typedef struct packed {
    block_e     block;
    map_unit_t  unit;
    map_index_t index;
    map_word_t  word;
    logic       hit;
    logic       writable;
  } decode_t;

  function automatic logic in_block(input map_addr_t addr, input map_addr_t base,
                                    input map_addr_t size);
    return (addr & ~(size - 1'b1)) == base;
  endfunction

  // Word of a byte offset below a stride
  function automatic map_addr_t word_of(input map_addr_t offset, input map_addr_t stride);
    return (offset & (stride - 1'b1)) >> MapByteW;
  endfunction

  function automatic decode_t decode(input map_addr_t addr);
    decode_t   dec;
    map_addr_t offset;
    dec = '{block: BlkNone, default: '0};
    if (in_block(addr, MapPartBase, MapPartSize)) begin
      offset       = addr - MapPartBase;
      dec.block    = BlkPage;
      dec.unit     = map_unit_t'(offset >> PartUnitLsb);
      dec.word     = map_word_t'(word_of(offset, MapPartStride));
      dec.hit      = (32'(dec.unit) < NP) && (32'(word_of(offset, MapPartStride)) < MapPageWords);
      dec.writable = dec.word < map_word_t'(MapPageRwWords);
    end else if (in_block(addr, MapGlobBase, MapGlobSize)) begin
      offset = addr - MapGlobBase;
      dec.block = BlkGlob;
      dec.word = map_word_t'(word_of(offset, MapGlobSize));
      dec.hit = dec.word < map_word_t'(MapGlobWords);
      dec.writable = !(dec.word inside {GwId, GwStatus, GwRecip}) && (dec.word < GwSocketPwr);
    end else if (in_block(addr, MapSensorBase, MapSensorSize)) begin
      offset       = addr - MapSensorBase;
      dec.block    = BlkSensor;
      dec.index    = map_index_t'(word_of(offset, MapSensorSize));
      dec.hit      = 32'(dec.index) < NS;
      dec.writable = 1'b1;
    end else if (in_block(addr, MapDomBase, MapDomSize)) begin
      offset       = addr - MapDomBase;
      dec.block    = BlkDom;
      dec.unit     = map_unit_t'(offset >> DomUnitLsb);
      dec.word     = map_word_t'(word_of(offset, MapDomStride));
      dec.hit      = (32'(dec.unit) < ND) && (dec.word < map_word_t'(MapDomWords));
      dec.writable = dec.word < map_word_t'(MapDomRwWords);
    end else if (in_block(addr, MapCoreBase, MapCoreSize)) begin
      offset       = addr - MapCoreBase;
      dec.block    = BlkCore;
      dec.unit     = map_unit_t'(offset >> CoreGroupLsb);
      dec.index    = map_index_t'(word_of(offset, MapCoreStride));
      dec.hit      = 32'(dec.index) < NC;
      dec.writable = dec.unit == map_unit_t'(CgMap);
    end else if (in_block(addr, MapWeightBase, MapWeightSize)) begin
      offset       = addr - MapWeightBase;
      dec.block    = BlkWeight;
      dec.index    = map_index_t'(word_of(offset, MapWeightSize));
      dec.hit      = 32'(dec.index) < NE;
      dec.writable = 1'b1;
    end else if (in_block(addr, MapVfBase, MapVfSize)) begin
      offset       = addr - MapVfBase;
      dec.block    = BlkVf;
      dec.index    = map_index_t'(word_of(offset, MapVfSize));
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (in_block(addr, MapLeakBase, MapLeakSize)) begin
      offset       = addr - MapLeakBase;
      dec.block    = BlkLeak;
      dec.index    = map_index_t'(word_of(offset, MapLeakSize));
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (in_block(addr, MapBaselineBase, MapBaselineSize)) begin
      offset       = addr - MapBaselineBase;
      dec.block    = BlkBase;
      dec.unit     = map_unit_t'(offset >> BaselineUnitLsb);
      dec.index    = map_index_t'(word_of(offset, MapBaselineStride));
      dec.hit      = 32'(dec.unit) < ND;
      dec.writable = 1'b1;
    end else if (in_block(addr, MapCounterBase, MapCounterSize)) begin
      offset       = addr - MapCounterBase;
      dec.block    = BlkCnt;
      dec.index    = map_index_t'(word_of(offset, MapCounterSize));
      dec.hit      = 1'b1;
      dec.writable = 1'b0;
    end
    return dec;
  endfunction

  // Firewall: a partition in use reaches its own page and the ID register
  function automatic logic permitted(input block_e block, input map_unit_t unit,
                                     input map_word_t word, input requester_t user,
                                     input logic write, input part_count_t parts);
    logic own_page;
    logic part_ok;
    part_ok  = (32'(user) < 32'(parts)) && (32'(user) < NP);
    own_page = (block == BlkPage) && (32'(unit) == 32'(user));
    if (user == RequesterMgmt) begin
      return 1'b1;
    end else if (!part_ok) begin
      return 1'b0;
    end else if (write) begin
      return own_page && (word inside {PwDemand, PwWeight});
    end else begin
      return own_page || ((block == BlkGlob) && (word == GwId));
    end
  endfunction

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
      irq_en: '0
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
      cap_max: '1
  };


  function automatic part_regs_t part_reset(input part_idx_t index);
    return '{demand: '0, weight: 8'd1, guarantee: '0, cap: '1, rank: index};
  endfunction

  // Front end
  logic       wr_valid;
  map_addr_t  wr_addr;
  map_data_t  wr_data;
  map_strb_t  wr_strb;
  requester_t wr_user;
  logic       wr_err;
  logic       wr_exec_q;
  logic       rd_valid;
  map_addr_t  rd_addr;
  requester_t rd_user;
  logic       rd_done;
  logic       rd_err;
  map_data_t  rd_data;

  kpc_cfg_axi #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axi_req_i (axi_req_i),
      .axi_rsp_o (axi_rsp_o),
      .wr_valid_o(wr_valid),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .wr_user_o (wr_user),
      .wr_done_i (wr_exec_q),
      .wr_err_i  (wr_err),
      .rd_valid_o(rd_valid),
      .rd_addr_o (rd_addr),
      .rd_user_o (rd_user),
      .rd_done_i (rd_done),
      .rd_err_i  (rd_err),
      .rd_data_i (rd_data)
  );

  // Register storage; shadowed fields of glob_q are the pending copies
  glob_regs_t                              glob_q;
  policy_e                                 act_policy_q;
  action_e                                 act_action_q;
  part_count_t                             act_parts_q;
  pwr_t                                    act_socket_limit_q;
  gain_t                                   act_kp_q;
  gain_t                                   act_ki_q;
  shift_t                                  act_gain_shift_q;
  dom_regs_t   [ND-1:0]                    dom_q;
  part_regs_t  [NP-1:0]                    part_q;
  part_regs_t  [NP-1:0]                    part_act_q;
  part_idx_t   [NC-1:0]                    core_map_q;
  part_idx_t   [NC-1:0]                    core_map_act_q;
  logic        [NP-1:0][EnergyW-DataW-1:0] energy_hi_q;
  logic                                    vf_ok;
  irq_vec_t                                irq_clear_q;

  // Timebase
  time_t                                   act_window;
  time_t                                   act_period;
  time_t                                   act_bucket;
  recip_t                                  recip;
  logic                                    tb_pending;
  logic                                    tb_write;
  tick_t                                   tick;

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

  // Read views of every register, padded to whole index ranges so that reads
  // select by array index rather than through a chain of compares
  logic [ GlobSlots-1:0][     DataW-1:0]            glob_view;
  logic [MaxDomains-1:0][BlockSlots-1:0][DataW-1:0] dom_view;
  logic [  MaxParts-1:0][BlockSlots-1:0][DataW-1:0] page_view;
  logic [CoreGroups-1:0][  MaxCores-1:0][DataW-1:0] core_view;

  always_comb begin
    glob_view = '0;
    glob_view[GwId] = MapIdValue;
    glob_view[GwCtrl] = place(32'(glob_q.droop_en), CtrlDroopEnLsb) |
        place(32'(glob_q.cap_en), CtrlCapEnLsb) | place(32'(glob_q.dvfs_en), CtrlDvfsEnLsb) |
        place(32'(glob_q.guard_en), CtrlGuardEnLsb);
    glob_view[GwMode] = place(32'(glob_q.policy), ModePolicyLsb) |
        place(32'(glob_q.action), ModeActionLsb) | place(32'(glob_q.parts_in_use), ModePartsLsb);
    glob_view[GwStatus] = place(32'(alloc_busy_i), StatusAllocBusyLsb) |
        place(32'(pi_busy_i), StatusPiBusyLsb) | place(32'(dvfs_active_i), StatusDvfsActiveLsb) |
        place(32'(prochot_i), StatusProchotLsb) | place(32'(socket_oversub_i), StatusOversubLsb) |
        place(32'(vf_ok), StatusVfOkLsb) | place(32'(tb_pending), StatusTbPendingLsb);
    glob_view[GwWindow] = 32'(glob_q.window_cycles);
    glob_view[GwPeriod] = 32'(glob_q.period_windows);
    glob_view[GwBucket] = 32'(glob_q.bucket_windows);
    glob_view[GwRecip] = 32'(recip);
    glob_view[GwSocketLimit] = 32'(glob_q.socket_limit);
    glob_view[GwKp] = 32'(glob_q.kp);
    glob_view[GwKi] = 32'(glob_q.ki);
    glob_view[GwGainShift] = 32'(glob_q.gain_shift);
    glob_view[GwRatioLimits] = place(32'(glob_q.floor_ratio), RatioFloorLsb) |
        place(32'(glob_q.ceil_ratio), RatioCeilLsb);
    glob_view[GwGuardMargin] = 32'(glob_q.guard_margin);
    glob_view[GwVfGuard] = 32'(glob_q.vf_guard);
    glob_view[GwHsTimeout] = 32'(glob_q.hs_timeout);
    glob_view[GwDroopDisp] = 32'(glob_q.droop_disp);
    glob_view[GwRampInterval] = 32'(glob_q.ramp_interval);
    glob_view[GwStaggerInterval] = 32'(glob_q.stagger_interval);
    glob_view[GwDispatchLevels] = place(32'(glob_q.wake_level), DispatchWakeLsb) |
        place(32'(glob_q.throttle_level), DispatchThrottleLsb);
    glob_view[GwIdleThr] = 32'(glob_q.idle_thr);
    glob_view[GwWeightShift] = 32'(glob_q.weight_shift);
    glob_view[GwHeadroom] = 32'(glob_q.headroom);
    glob_view[GwThermHyst] = 32'(glob_q.therm_hyst);
    glob_view[GwSensorRange] = place(32'(glob_q.sensor_min), SensorRangeMinLsb) |
        place(32'(glob_q.sensor_max), SensorRangeMaxLsb);
    glob_view[GwStuck] = place(32'(glob_q.stuck_buckets), StuckBucketsLsb) |
        place(32'(glob_q.stuck_delta), StuckDeltaLsb);
    glob_view[GwPeakHyst] = 32'(glob_q.peak_hyst);
    glob_view[GwSustWindow] = 32'(glob_q.sust_window);
    glob_view[GwIrqStatus] = 32'(irq_status_i);
    glob_view[GwIrqEn] = 32'(glob_q.irq_en);
    glob_view[GwSocketPwr] = 32'(socket_pwr_i);
    glob_view[GwWarn] = 32'(warn_i);
    glob_view[GwTrip] = 32'(trip_i);
    glob_view[GwFault] = 32'(fault_i);
    glob_view[GwOverrun] = 32'(overrun_i);
  end

  always_comb begin
    dom_view = '0;
    for (int d = 0; d < ND; d++) begin
      dom_view[d][DwHoldTime] = 32'(dom_q[d].hold_time);
      dom_view[d][DwPropCeil] = 32'(dom_q[d].prop_ceil);
      dom_view[d][DwDroopThr] = place(32'(dom_q[d].droop_hyst), DroopHystLsb);
      for (int l = 0; l < NumLevels - 1; l++) begin
        dom_view[d][DwDroopThr] |= place(32'(dom_q[d].droop_thr[l]), l * DroopThrStride);
      end
      dom_view[d][DwThermRatio] = place(32'(dom_q[d].therm_ceil), ThermCeilLsb) |
          place(32'(dom_q[d].therm_floor), ThermFloorLsb);
      dom_view[d][DwPeakLimit] = 32'(dom_q[d].peak_limit);
      dom_view[d][DwSustLimit] = 32'(dom_q[d].sust_limit);
      dom_view[d][DwCapMin] = 32'(dom_q[d].cap_min);
      dom_view[d][DwCapMax] = 32'(dom_q[d].cap_max);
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
    end
  end

  always_comb begin
    core_view = '0;
    for (int c = 0; c < NC; c++) begin
      core_view[CgMap][c] = 32'(core_map_q[c]);
      core_view[CgEst][c] = 32'(core_est_i[c]);
      core_view[CgBudget][c] = 32'(core_budget_i[c]);
      core_view[CgGuard][c] = 32'(guard_cap_i[c]);
    end
  end

  always_comb begin
    page_view = '0;
    for (int p = 0; p < NP; p++) begin
      page_view[p][PwDemand] = 32'(part_q[p].demand);
      page_view[p][PwWeight] = 32'(part_q[p].weight);
      page_view[p][PwGuarantee] = 32'(part_q[p].guarantee);
      page_view[p][PwCap] = 32'(part_q[p].cap);
      page_view[p][PwRank] = 32'(part_q[p].rank);
      page_view[p][PwBudget] = 32'(part_budget_i[p]);
      page_view[p][PwAvgPwr] = 32'(part_avg_i[p]);
      page_view[p][PwRatio] = 32'(part_ratio_i[p]);
      page_view[p][PwEnergyLo] = energy_i[p][DataW-1:0];
      page_view[p][PwEnergyHi] = 32'(energy_hi_q[p]);
    end
  end

  // Decode both requests
  decode_t                 wr_dec;
  decode_t                 rd_dec;
  map_data_t               wr_mask;
  time_t                   window_new;
  time_t                   period_new;
  logic      [2*TimeW-1:0] period_cycles_q;
  logic                    wr_commit;

  assign wr_dec = decode(wr_addr);
  assign rd_dec = decode(rd_addr);

  always_comb begin
    for (int b = 0; b < MapWordBytes; b++) begin
      wr_mask[b*ByteW+:ByteW] = {ByteW{wr_strb[b]}};
    end
  end

  // Place a field at bit lsb of a register word
  function automatic map_data_t place(input map_data_t value, input int unsigned lsb);
    return value << lsb;
  endfunction

  // Merge the strobed bytes of the write into a field placed at bit lsb
  function automatic map_data_t field(input map_data_t old, input int unsigned lsb);
    return (old & ~(wr_mask >> lsb)) | ((wr_data >> lsb) & (wr_mask >> lsb));
  endfunction

  // Merge the strobed bytes into the fields that the value checks look at
  logic         dvfs_en_new;
  policy_e      policy_new;
  action_e      action_new;
  part_count_t  parts_new;
  time_t        bucket_new;
  sust_window_t sust_new;
  disp_t        wake_new;

  assign dvfs_en_new = 1'(field(32'(glob_q.dvfs_en), CtrlDvfsEnLsb));
  assign policy_new = policy_e'(field(32'(glob_q.policy), ModePolicyLsb));
  assign action_new = action_e'(field(32'(glob_q.action), ModeActionLsb));
  assign parts_new = part_count_t'(field(32'(glob_q.parts_in_use), ModePartsLsb));
  assign bucket_new = time_t'(field(32'(glob_q.bucket_windows), 0));
  assign sust_new = sust_window_t'(field(32'(glob_q.sust_window), 0));
  assign wake_new = disp_t'(field(32'(glob_q.wake_level), DispatchWakeLsb));

  // Multiply the timebase candidate a cycle ahead of the commit
  assign window_new = (wr_dec.block == BlkGlob && wr_dec.word == GwWindow) ? time_t'(field(
      32'(glob_q.window_cycles), 0
  )) : glob_q.window_cycles;
  assign period_new = (wr_dec.block == BlkGlob && wr_dec.word == GwPeriod) ? time_t'(field(
      32'(glob_q.period_windows), 0
  )) : glob_q.period_windows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_exec_q       <= 1'b0;
      period_cycles_q <= '0;
    end else begin
      wr_exec_q <= wr_valid;
      if (wr_valid) begin
        period_cycles_q <= window_new * period_new;
      end
    end
  end

  // Check the write in its commit cycle
  logic value_err;

  always_comb begin
    value_err = 1'b0;
    if (wr_dec.block == BlkGlob) begin
      unique case (wr_dec.word)
        GwCtrl: value_err = dvfs_en_new && !vf_ok;
        GwMode:
        value_err = !(policy_new inside {PolicyFair, PolicyStrict, PolicyHardCap}) ||
            !(action_new inside {ActionStretch, ActionThrottle, ActionBoth}) ||
            (parts_new == '0) || (32'(parts_new) > NP);
        GwWindow:
        value_err = (window_new < MinWindowCycles) || (32'(period_cycles_q) < MinPeriodCycles);
        GwPeriod: value_err = 32'(period_cycles_q) < MinPeriodCycles;
        GwBucket: value_err = bucket_new == '0;
        GwSustWindow: value_err = (sust_new == '0) || (32'(sust_new) > SustWindowMax);
        GwDispatchLevels: value_err = wake_new == '0;
        default: value_err = 1'b0;
      endcase
    end else if (wr_dec.block == BlkVf) begin
      value_err = glob_q.dvfs_en || dvfs_active_i;
    end
  end

  assign wr_err = !wr_dec.hit || !wr_dec.writable || value_err || !permitted(
      wr_dec.block, wr_dec.unit, wr_dec.word, wr_user, 1'b1, act_parts_q
  );
  assign wr_commit = wr_exec_q && !wr_err;
  assign tb_write = wr_commit && (wr_dec.block == BlkGlob) &&
      (wr_dec.word inside {GwWindow, GwPeriod, GwBucket});

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glob_q <= GlobReset;
    end else if (wr_commit && wr_dec.block == BlkGlob) begin
      unique case (wr_dec.word)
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
        default: ;
      endcase
    end
  end

  // Clear interrupt status one cycle after the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_clear_q <= '0;
    end else if (wr_commit && wr_dec.block == BlkGlob && wr_dec.word == GwIrqStatus) begin
      irq_clear_q <= irq_vec_t'(wr_data & wr_mask);
    end else begin
      irq_clear_q <= '0;
    end
  end

  // Domain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < ND; d++) begin
        dom_q[d] <= DomReset;
      end
    end else if (wr_commit && wr_dec.block == BlkDom) begin
      for (int d = 0; d < ND; d++) begin
        if (32'(wr_dec.unit) == d) begin
          unique case (wr_dec.word)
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
            default: ;
          endcase
        end
      end
    end
  end

  // Sensor thresholds and tables
  logic [DataW-1:0] rd_sensor_word;
  logic [DataW-1:0] rd_weight_word;
  logic [DataW-1:0] rd_vf_word;
  logic [DataW-1:0] rd_leak_word;
  logic [DataW-1:0] rd_base_word;

  kpc_cfg_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_sensor_i(wr_commit && wr_dec.block == BlkSensor),
      .wr_weight_i(wr_commit && wr_dec.block == BlkWeight),
      .wr_vf_i    (wr_commit && wr_dec.block == BlkVf),
      .wr_leak_i  (wr_commit && wr_dec.block == BlkLeak),
      .wr_base_i  (wr_commit && wr_dec.block == BlkBase),
      .wr_unit_i  (wr_dec.unit),
      .wr_index_i (wr_dec.index),
      .wr_data_i  (wr_data),
      .wr_mask_i  (wr_mask),
      .rd_unit_i  (rd_dec.unit),
      .rd_index_i (rd_dec.index),
      .rd_sensor_o(rd_sensor_word),
      .rd_weight_o(rd_weight_word),
      .rd_vf_o    (rd_vf_word),
      .rd_leak_o  (rd_leak_word),
      .rd_base_o  (rd_base_word),
      .sensor_o   (sensor_o),
      .weight_o   (weight_o),
      .leak_o     (leak_o),
      .vf_min_o   (vf_min_o),
      .baseline_o (baseline_o),
      .vf_ok_o    (vf_ok)
  );

  // Shadowed registers: pending copies take writes, active copies load at the period strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NP; p++) begin
        part_q[p] <= part_reset(part_idx_t'(p));
      end
    end else if (wr_commit && wr_dec.block == BlkPage) begin
      for (int p = 0; p < NP; p++) begin
        if (32'(wr_dec.unit) == p) begin
          unique case (wr_dec.word)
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
    end else if (wr_commit && wr_dec.block == BlkCore) begin
      for (int c = 0; c < NC; c++) begin
        if (32'(wr_dec.index) == c) begin
          core_map_q[c] <= part_idx_t'(field(32'(core_map_q[c]), 0));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_policy_q       <= GlobReset.policy;
      act_action_q       <= GlobReset.action;
      act_parts_q        <= GlobReset.parts_in_use;
      act_socket_limit_q <= GlobReset.socket_limit;
      act_kp_q           <= GlobReset.kp;
      act_ki_q           <= GlobReset.ki;
      act_gain_shift_q   <= GlobReset.gain_shift;
      for (int p = 0; p < NP; p++) begin
        part_act_q[p] <= part_reset(part_idx_t'(p));
      end
      core_map_act_q <= '0;
    end else if (tick.period) begin
      act_policy_q       <= glob_q.policy;
      act_action_q       <= glob_q.action;
      act_parts_q        <= glob_q.parts_in_use;
      act_socket_limit_q <= glob_q.socket_limit;
      act_kp_q           <= glob_q.kp;
      act_ki_q           <= glob_q.ki;
      act_gain_shift_q   <= glob_q.gain_shift;
      part_act_q         <= part_q;
      core_map_act_q     <= core_map_q;
    end
  end

  // Read registers in the cycle after AR
  logic                       rd_ok;
  logic     [      DataW-1:0] rd_word;
  logic                       cnt_wait_q;
  logic     [CntTimeoutW-1:0] cnt_timer_q;
  cnt_req_t                   cnt_req_q;

  assign rd_ok = rd_dec.hit && permitted(
      rd_dec.block, rd_dec.unit, rd_dec.word, rd_user, 1'b0, act_parts_q
  );

  // Keep lint quiet on address bits 1 and 0 and on the write flag of a read
  logic unused_read_bits;
  assign unused_read_bits = ^{wr_addr[MapByteW-1:0], rd_addr[MapByteW-1:0], rd_dec.writable};

  always_comb begin
    rd_word = '0;
    unique case (rd_dec.block)
      BlkGlob: rd_word = glob_view[rd_dec.word];
      BlkSensor: rd_word = rd_sensor_word;
      BlkDom: rd_word = dom_view[rd_dec.unit][rd_dec.word[BlockWordW-1:0]];
      BlkCore: rd_word = core_view[rd_dec.unit[MapCoreGroupW-1:0]][rd_dec.index[CoreIndexW-1:0]];
      BlkWeight: rd_word = rd_weight_word;
      BlkVf: rd_word = rd_vf_word;
      BlkLeak: rd_word = rd_leak_word;
      BlkBase: rd_word = rd_base_word;
      BlkPage: rd_word = page_view[rd_dec.unit][rd_dec.word[BlockWordW-1:0]];
      default: rd_word = '0;
    endcase
  end

  // Latch the energy high word on a low-word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_hi_q <= '0;
    end else if (rd_valid && rd_ok && rd_dec.block == BlkPage && rd_dec.word == PwEnergyLo) begin
      for (int p = 0; p < NP; p++) begin
        if (32'(rd_dec.unit) == p) begin
          energy_hi_q[p] <= energy_i[p][EnergyW-1:DataW];
        end
      end
    end
  end

  // Fetch telemetry counters through the counter port
  logic cnt_start;
  logic cnt_timeout;

  assign cnt_start   = rd_valid && rd_ok && (rd_dec.block == BlkCnt);
  assign cnt_timeout = cnt_wait_q && (cnt_timer_q == '1) && !cnt_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_req_q   <= '0;
      cnt_wait_q  <= 1'b0;
      cnt_timer_q <= '0;
    end else begin
      cnt_req_q.valid <= cnt_start;
      if (cnt_start) begin
        cnt_req_q.index <= rd_dec.index[CounterIdxW-1:0];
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
      rd_done = cnt_rsp_i.valid || cnt_timeout;
      rd_err  = !cnt_rsp_i.valid;
      rd_data = cnt_rsp_i.data;
    end else begin
      rd_done = rd_valid && !cnt_start;
      rd_err  = !rd_ok;
      rd_data = rd_word;
    end
  end

  // Outputs
  always_comb begin
    glob_o                = glob_q;
    glob_o.policy         = act_policy_q;
    glob_o.action         = act_action_q;
    glob_o.parts_in_use   = act_parts_q;
    glob_o.window_cycles  = act_window;
    glob_o.period_windows = act_period;
    glob_o.bucket_windows = act_bucket;
    glob_o.socket_limit   = act_socket_limit_q;
    glob_o.kp             = act_kp_q;
    glob_o.ki             = act_ki_q;
    glob_o.gain_shift     = act_gain_shift_q;
  end

  assign tick_o         = tick;
  assign period_recip_o = recip;
  assign dom_o          = dom_q;
  assign part_o         = part_act_q;
  assign core_map_o     = core_map_act_q;
  assign irq_clear_o    = irq_clear_q;
  assign cnt_req_o      = cnt_req_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NC <= MaxCores && ND <= MaxDomains && NP <= MaxParts && NS <= MaxCores)
    else $error("kpc_cfg: sizes above the register map");
    assert (NE <= NumEventsFixed)
    else $error("kpc_cfg: more events than weight registers");
  end

  a_period_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick.period |-> !alloc_busy_i && !pi_busy_i);
  a_vf_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_dec.block == BlkVf |-> !glob_q.dvfs_en && !dvfs_active_i);
  a_dvfs_enable_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(glob_q.dvfs_en) |-> $past(vf_ok));
  a_parts_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_parts_q != '0 && 32'(act_parts_q) <= NP && glob_q.parts_in_use != '0);
  a_wake_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) glob_q.wake_level != '0);
  a_modes_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_policy_q inside {PolicyFair, PolicyStrict, PolicyHardCap} &&
      act_action_q inside {ActionStretch, ActionThrottle, ActionBoth});
  a_period_long_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      glob_q.window_cycles >= MinWindowCycles &&
      32'(glob_q.window_cycles) * 32'(glob_q.period_windows) >= MinPeriodCycles);
  a_counter_request_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_req_q.valid |=> !cnt_req_q.valid);
  a_partition_write_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_user != RequesterMgmt |->
      wr_dec.block == BlkPage && 32'(wr_dec.unit) == 32'(wr_user) &&
      wr_dec.word inside {PwDemand, PwWeight});
  a_refused_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_exec_q && wr_user > RequesterMgmt |->
      wr_err);
`endif

endmodule
