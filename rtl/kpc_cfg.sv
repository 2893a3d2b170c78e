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
  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned GlobWords = 35;
  localparam int unsigned DomWords = 14;
  localparam int unsigned PageWords = 10;
  localparam int unsigned GlobSlots = 64;
  localparam int unsigned BlockSlots = 16;
  localparam int unsigned CntTimeoutW = 4;

  localparam logic [DataW-1:0] IdValue = 32'h4B50_4301;
  localparam logic [TimeW-1:0] MinWindow = 16'd200;
  localparam logic [2*TimeW-1:0] MinPeriod = 32'd4000;

  // Global word indices
  localparam logic [5:0] GwId = 6'd0;
  localparam logic [5:0] GwCtrl = 6'd1;
  localparam logic [5:0] GwMode = 6'd2;
  localparam logic [5:0] GwStatus = 6'd3;
  localparam logic [5:0] GwWindow = 6'd4;
  localparam logic [5:0] GwPeriod = 6'd5;
  localparam logic [5:0] GwBucket = 6'd6;
  localparam logic [5:0] GwRecip = 6'd7;
  localparam logic [5:0] GwSocketLimit = 6'd8;
  localparam logic [5:0] GwKp = 6'd9;
  localparam logic [5:0] GwKi = 6'd10;
  localparam logic [5:0] GwGainShift = 6'd11;
  localparam logic [5:0] GwRatioLimits = 6'd12;
  localparam logic [5:0] GwGuardMargin = 6'd13;
  localparam logic [5:0] GwVfGuard = 6'd14;
  localparam logic [5:0] GwHsTimeout = 6'd15;
  localparam logic [5:0] GwDroopDisp = 6'd16;
  localparam logic [5:0] GwRampInterval = 6'd17;
  localparam logic [5:0] GwStaggerInterval = 6'd18;
  localparam logic [5:0] GwDispatchLevels = 6'd19;
  localparam logic [5:0] GwIdleThr = 6'd20;
  localparam logic [5:0] GwWeightShift = 6'd21;
  localparam logic [5:0] GwHeadroom = 6'd22;
  localparam logic [5:0] GwThermHyst = 6'd23;
  localparam logic [5:0] GwSensorRange = 6'd24;
  localparam logic [5:0] GwStuck = 6'd25;
  localparam logic [5:0] GwPeakHyst = 6'd26;
  localparam logic [5:0] GwSustWindow = 6'd27;
  localparam logic [5:0] GwIrqStatus = 6'd28;
  localparam logic [5:0] GwIrqEn = 6'd29;
  localparam logic [5:0] GwSocketPwr = 6'd30;
  localparam logic [5:0] GwWarn = 6'd31;
  localparam logic [5:0] GwTrip = 6'd32;
  localparam logic [5:0] GwFault = 6'd33;
  localparam logic [5:0] GwOverrun = 6'd34;

  // Domain word indices
  localparam logic [5:0] DwHoldTime = 6'd0;
  localparam logic [5:0] DwPropCeil = 6'd1;
  localparam logic [5:0] DwDroopThr = 6'd2;
  localparam logic [5:0] DwThermRatio = 6'd3;
  localparam logic [5:0] DwPeakLimit = 6'd4;
  localparam logic [5:0] DwSustLimit = 6'd5;
  localparam logic [5:0] DwCapMin = 6'd6;
  localparam logic [5:0] DwCapMax = 6'd7;

  // Partition page word indices
  localparam logic [5:0] PwDemand = 6'd0;
  localparam logic [5:0] PwWeight = 6'd1;
  localparam logic [5:0] PwGuarantee = 6'd2;
  localparam logic [5:0] PwCap = 6'd3;
  localparam logic [5:0] PwRank = 6'd4;
  localparam logic [5:0] PwEnergyLo = 6'd8;

  typedef enum logic [3:0] {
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
    logic [2:0] unit;
    logic [6:0] index;
    logic [5:0] word;
    logic       hit;
    logic       writable;
  } decode_t;

  function automatic decode_t decode(input logic [AxiAddrW-1:2] addr);
    decode_t dec;
    dec = '{block: BlkNone, default: '0};
    if (addr[15]) begin
      dec.block    = BlkPage;
      dec.unit     = addr[14:12];
      dec.word     = {2'b00, addr[5:2]};
      dec.hit      = (32'(addr[14:12]) < NP) && (addr[11:6] == '0) && (addr[5:2] < 4'(PageWords));
      dec.writable = addr[5:2] <= 4'd4;
    end else if (addr[14:8] == 7'h00) begin
      dec.block = BlkGlob;
      dec.word = addr[7:2];
      dec.hit = addr[7:2] < 6'(GlobWords);
      dec.writable = !(addr[7:2] inside {GwId, GwStatus, GwRecip}) && (addr[7:2] < GwSocketPwr);
    end else if (addr[14:7] == 8'h02) begin
      dec.block    = BlkSensor;
      dec.index    = {2'b00, addr[6:2]};
      dec.hit      = 32'(addr[6:2]) < NS;
      dec.writable = 1'b1;
    end else if (addr[14:9] == 6'h01) begin
      dec.block    = BlkDom;
      dec.unit     = addr[8:6];
      dec.word     = {2'b00, addr[5:2]};
      dec.hit      = (32'(addr[8:6]) < ND) && (addr[5:2] < 4'(DomWords));
      dec.writable = addr[5:2] <= 4'd7;
    end else if (addr[14:9] == 6'h02) begin
      dec.block    = BlkCore;
      dec.unit     = {1'b0, addr[8:7]};
      dec.index    = {2'b00, addr[6:2]};
      dec.hit      = 32'(addr[6:2]) < NC;
      dec.writable = addr[8:7] == 2'd0;
    end else if (addr[14:6] == 9'h018) begin
      dec.block    = BlkWeight;
      dec.index    = {3'b000, addr[5:2]};
      dec.hit      = 32'(addr[5:2]) < NE;
      dec.writable = 1'b1;
    end else if (addr[14:8] == 7'h07) begin
      dec.block    = BlkVf;
      dec.index    = {1'b0, addr[7:2]};
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (addr[14:9] == 6'h04) begin
      dec.block    = BlkLeak;
      dec.index    = addr[8:2];
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (addr[14:9] == 6'h05) begin
      dec.block    = BlkBase;
      dec.unit     = addr[8:6];
      dec.index    = {3'b000, addr[5:2]};
      dec.hit      = 32'(addr[8:6]) < ND;
      dec.writable = 1'b1;
    end else if (addr[14:9] == 6'h06) begin
      dec.block    = BlkCnt;
      dec.index    = addr[8:2];
      dec.hit      = 1'b1;
      dec.writable = 1'b0;
    end
    return dec;
  endfunction

  // Firewall: a partition in use reaches its own page and the ID register
  function automatic logic permitted(input block_e block, input logic [2:0] unit,
                                     input logic [5:0] word, input logic [AxiUserW-1:0] user,
                                     input logic write, input logic [3:0] parts);
    logic own_page;
    logic part_ok;
    part_ok  = !user[3] && ({1'b0, user[2:0]} < parts) && (32'(user[2:0]) < NP);
    own_page = (block == BlkPage) && (unit == user[2:0]);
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
  logic                wr_valid;
  logic [AxiAddrW-1:0] wr_addr;
  logic [   DataW-1:0] wr_data;
  logic [   StrbW-1:0] wr_strb;
  logic [AxiUserW-1:0] wr_user;
  logic                wr_err;
  logic                wr_exec_q;
  logic                rd_valid;
  logic [AxiAddrW-1:0] rd_addr;
  logic [AxiUserW-1:0] rd_user;
  logic                rd_done;
  logic                rd_err;
  logic [   DataW-1:0] rd_data;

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
  glob_regs_t                        glob_q;
  policy_e                           act_policy_q;
  action_e                           act_action_q;
  logic       [      3:0]            act_parts_q;
  pwr_t                              act_socket_limit_q;
  logic       [     15:0]            act_kp_q;
  logic       [     15:0]            act_ki_q;
  logic       [      4:0]            act_gain_shift_q;
  dom_regs_t  [   ND-1:0]            dom_q;
  part_regs_t [   NP-1:0]            part_q;
  part_regs_t [   NP-1:0]            part_act_q;
  part_idx_t  [   NC-1:0]            core_map_q;
  part_idx_t  [   NC-1:0]            core_map_act_q;
  logic       [   NP-1:0][TimeW-1:0] energy_hi_q;
  logic                              vf_ok;
  irq_vec_t                          irq_clear_q;

  // Timebase
  logic       [TimeW-1:0]            act_window;
  logic       [TimeW-1:0]            act_period;
  logic       [TimeW-1:0]            act_bucket;
  recip_t                            recip;
  logic                              tb_pending;
  logic                              tb_write;
  tick_t                             tick;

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
  logic [           3:0][  MaxCores-1:0][DataW-1:0] core_view;

  always_comb begin
    glob_view = '0;
    glob_view[GwId] = IdValue;
    glob_view[GwCtrl] = {28'd0, glob_q.guard_en, glob_q.dvfs_en, glob_q.cap_en, glob_q.droop_en};
    glob_view[GwMode] = {20'd0, glob_q.parts_in_use, 2'd0, glob_q.action, 2'd0, glob_q.policy};
    glob_view[GwStatus] = {
      25'd0, tb_pending, vf_ok, socket_oversub_i, prochot_i, dvfs_active_i, pi_busy_i, alloc_busy_i
    };
    glob_view[GwWindow] = 32'(glob_q.window_cycles);
    glob_view[GwPeriod] = 32'(glob_q.period_windows);
    glob_view[GwBucket] = 32'(glob_q.bucket_windows);
    glob_view[GwRecip] = 32'(recip);
    glob_view[GwSocketLimit] = 32'(glob_q.socket_limit);
    glob_view[GwKp] = 32'(glob_q.kp);
    glob_view[GwKi] = 32'(glob_q.ki);
    glob_view[GwGainShift] = 32'(glob_q.gain_shift);
    glob_view[GwRatioLimits] = {18'd0, glob_q.ceil_ratio, 2'd0, glob_q.floor_ratio};
    glob_view[GwGuardMargin] = 32'(glob_q.guard_margin);
    glob_view[GwVfGuard] = 32'(glob_q.vf_guard);
    glob_view[GwHsTimeout] = 32'(glob_q.hs_timeout);
    glob_view[GwDroopDisp] = 32'(glob_q.droop_disp);
    glob_view[GwRampInterval] = 32'(glob_q.ramp_interval);
    glob_view[GwStaggerInterval] = 32'(glob_q.stagger_interval);
    glob_view[GwDispatchLevels] = {20'd0, glob_q.throttle_level, 4'd0, glob_q.wake_level};
    glob_view[GwIdleThr] = 32'(glob_q.idle_thr);
    glob_view[GwWeightShift] = 32'(glob_q.weight_shift);
    glob_view[GwHeadroom] = 32'(glob_q.headroom);
    glob_view[GwThermHyst] = 32'(glob_q.therm_hyst);
    glob_view[GwSensorRange] = {4'd0, glob_q.sensor_max, 4'd0, glob_q.sensor_min};
    glob_view[GwStuck] = {glob_q.stuck_delta, 8'd0, glob_q.stuck_buckets};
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
      dom_view[d][0] = 32'(dom_q[d].hold_time);
      dom_view[d][1] = 32'(dom_q[d].prop_ceil);
      dom_view[d][2] = {
        2'd0,
        dom_q[d].droop_hyst,
        2'd0,
        dom_q[d].droop_thr[2],
        2'd0,
        dom_q[d].droop_thr[1],
        2'd0,
        dom_q[d].droop_thr[0]
      };
      dom_view[d][3] = {18'd0, dom_q[d].therm_floor, 2'd0, dom_q[d].therm_ceil};
      dom_view[d][4] = 32'(dom_q[d].peak_limit);
      dom_view[d][5] = 32'(dom_q[d].sust_limit);
      dom_view[d][6] = 32'(dom_q[d].cap_min);
      dom_view[d][7] = 32'(dom_q[d].cap_max);
      dom_view[d][8] = {
        dom_state_i[d].vcode,
        7'd0,
        dom_state_i[d].f_busy,
        2'd0,
        dom_state_i[d].ratio_next,
        2'd0,
        dom_state_i[d].ratio
      };
      dom_view[d][9] = 32'(dom_ratio_i[d]);
      dom_view[d][10] = {
        27'd0, dom_stretch_i[d], dom_oversub_i[d], timeout_i[d], sust_active_i[d], peak_thr_i[d]
      };
      dom_view[d][11] = 32'(dom_cap_i[d]);
      dom_view[d][12] = 32'(dom_cur_i[d]);
      dom_view[d][13] = 32'(dom_pwr_i[d]);
    end
  end

  always_comb begin
    core_view = '0;
    for (int c = 0; c < NC; c++) begin
      core_view[0][c] = 32'(core_map_q[c]);
      core_view[1][c] = 32'(core_est_i[c]);
      core_view[2][c] = 32'(core_budget_i[c]);
      core_view[3][c] = 32'(guard_cap_i[c]);
    end
  end

  always_comb begin
    page_view = '0;
    for (int p = 0; p < NP; p++) begin
      page_view[p][0] = 32'(part_q[p].demand);
      page_view[p][1] = 32'(part_q[p].weight);
      page_view[p][2] = 32'(part_q[p].guarantee);
      page_view[p][3] = 32'(part_q[p].cap);
      page_view[p][4] = 32'(part_q[p].rank);
      page_view[p][5] = 32'(part_budget_i[p]);
      page_view[p][6] = 32'(part_avg_i[p]);
      page_view[p][7] = 32'(part_ratio_i[p]);
      page_view[p][8] = energy_i[p][DataW-1:0];
      page_view[p][9] = 32'(energy_hi_q[p]);
    end
  end

  // Decode both requests
  decode_t               wr_dec;
  decode_t               rd_dec;
  logic    [  DataW-1:0] wr_mask;
  logic    [  TimeW-1:0] window_new;
  logic    [  TimeW-1:0] period_new;
  logic    [2*TimeW-1:0] period_cycles_q;
  logic                  wr_commit;

  assign wr_dec  = decode(wr_addr[AxiAddrW-1:2]);
  assign rd_dec  = decode(rd_addr[AxiAddrW-1:2]);
  assign wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  // Merge the strobed bytes of the write into a field placed at bit lsb
  function automatic logic [DataW-1:0] field(input logic [DataW-1:0] old, input int unsigned lsb);
    return (old & ~(wr_mask >> lsb)) | ((wr_data >> lsb) & (wr_mask >> lsb));
  endfunction

  // Merge the strobed bytes into the fields that the value checks look at
  logic             dvfs_en_new;
  logic [      1:0] policy_new;
  logic [      1:0] action_new;
  logic [      3:0] parts_new;
  logic [TimeW-1:0] bucket_new;
  logic [      6:0] sust_new;

  assign dvfs_en_new = 1'(field(32'(glob_q.dvfs_en), 2));
  assign policy_new = 2'(field(32'(glob_q.policy), 0));
  assign action_new = 2'(field(32'(glob_q.action), 4));
  assign parts_new = 4'(field(32'(glob_q.parts_in_use), 8));
  assign bucket_new = 16'(field(32'(glob_q.bucket_windows), 0));
  assign sust_new = 7'(field(32'(glob_q.sust_window), 0));

  // Multiply the timebase candidate a cycle ahead of the commit
  assign window_new = (wr_dec.block == BlkGlob && wr_dec.word == GwWindow) ? 16'(field(
      32'(glob_q.window_cycles), 0
  )) : glob_q.window_cycles;
  assign period_new = (wr_dec.block == BlkGlob && wr_dec.word == GwPeriod) ? 16'(field(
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
        value_err = (policy_new == 2'd3) || (action_new == 2'd3) || (parts_new == '0) ||
            (32'(parts_new) > NP);
        GwWindow: value_err = (window_new < MinWindow) || (period_cycles_q < MinPeriod);
        GwPeriod: value_err = period_cycles_q < MinPeriod;
        GwBucket: value_err = bucket_new == '0;
        GwSustWindow: value_err = (sust_new == '0) || (sust_new > 7'd64);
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
          glob_q.droop_en <= 1'(field(32'(glob_q.droop_en), 0));
          glob_q.cap_en   <= 1'(field(32'(glob_q.cap_en), 1));
          glob_q.dvfs_en  <= 1'(field(32'(glob_q.dvfs_en), 2));
          glob_q.guard_en <= 1'(field(32'(glob_q.guard_en), 3));
        end
        GwMode: begin
          glob_q.policy <= policy_e'(2'(field(32'(glob_q.policy), 0)));
          glob_q.action <= action_e'(2'(field(32'(glob_q.action), 4)));
          glob_q.parts_in_use <= 4'(field(32'(glob_q.parts_in_use), 8));
        end
        GwWindow:          glob_q.window_cycles <= 16'(field(32'(glob_q.window_cycles), 0));
        GwPeriod:          glob_q.period_windows <= 16'(field(32'(glob_q.period_windows), 0));
        GwBucket:          glob_q.bucket_windows <= 16'(field(32'(glob_q.bucket_windows), 0));
        GwSocketLimit:     glob_q.socket_limit <= PwrW'(field(32'(glob_q.socket_limit), 0));
        GwKp:              glob_q.kp <= 16'(field(32'(glob_q.kp), 0));
        GwKi:              glob_q.ki <= 16'(field(32'(glob_q.ki), 0));
        GwGainShift:       glob_q.gain_shift <= 5'(field(32'(glob_q.gain_shift), 0));
        GwRatioLimits: begin
          glob_q.floor_ratio <= 6'(field(32'(glob_q.floor_ratio), 0));
          glob_q.ceil_ratio  <= 6'(field(32'(glob_q.ceil_ratio), 8));
        end
        GwGuardMargin:     glob_q.guard_margin <= 16'(field(32'(glob_q.guard_margin), 0));
        GwVfGuard:         glob_q.vf_guard <= 8'(field(32'(glob_q.vf_guard), 0));
        GwHsTimeout:       glob_q.hs_timeout <= 16'(field(32'(glob_q.hs_timeout), 0));
        GwDroopDisp:       glob_q.droop_disp <= 16'(field(32'(glob_q.droop_disp), 0));
        GwRampInterval:    glob_q.ramp_interval <= 16'(field(32'(glob_q.ramp_interval), 0));
        GwStaggerInterval: glob_q.stagger_interval <= 16'(field(32'(glob_q.stagger_interval), 0));
        GwDispatchLevels: begin
          glob_q.wake_level <= 4'(field(32'(glob_q.wake_level), 0));
          glob_q.throttle_level <= 4'(field(32'(glob_q.throttle_level), 8));
        end
        GwIdleThr:         glob_q.idle_thr <= 16'(field(32'(glob_q.idle_thr), 0));
        GwWeightShift:     glob_q.weight_shift <= 5'(field(32'(glob_q.weight_shift), 0));
        GwHeadroom:        glob_q.headroom <= 8'(field(32'(glob_q.headroom), 0));
        GwThermHyst:       glob_q.therm_hyst <= 12'(field(32'(glob_q.therm_hyst), 0));
        GwSensorRange: begin
          glob_q.sensor_min <= 12'(field(32'(glob_q.sensor_min), 0));
          glob_q.sensor_max <= 12'(field(32'(glob_q.sensor_max), 16));
        end
        GwStuck: begin
          glob_q.stuck_buckets <= 8'(field(32'(glob_q.stuck_buckets), 0));
          glob_q.stuck_delta   <= 16'(field(32'(glob_q.stuck_delta), 16));
        end
        GwPeakHyst:        glob_q.peak_hyst <= 16'(field(32'(glob_q.peak_hyst), 0));
        GwSustWindow:      glob_q.sust_window <= 7'(field(32'(glob_q.sust_window), 0));
        GwIrqEn:           glob_q.irq_en <= IrqCount'(field(32'(glob_q.irq_en), 0));
        default:           ;
      endcase
    end
  end

  // Clear interrupt status one cycle after the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_clear_q <= '0;
    end else if (wr_commit && wr_dec.block == BlkGlob && wr_dec.word == GwIrqStatus) begin
      irq_clear_q <= wr_data[IrqCount-1:0] & wr_mask[IrqCount-1:0];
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
        if (wr_dec.unit == 3'(d)) begin
          unique case (wr_dec.word)
            DwHoldTime: dom_q[d].hold_time <= 16'(field(32'(dom_q[d].hold_time), 0));
            DwPropCeil: dom_q[d].prop_ceil <= 2'(field(32'(dom_q[d].prop_ceil), 0));
            DwDroopThr: begin
              dom_q[d].droop_thr[0] <= 6'(field(32'(dom_q[d].droop_thr[0]), 0));
              dom_q[d].droop_thr[1] <= 6'(field(32'(dom_q[d].droop_thr[1]), 8));
              dom_q[d].droop_thr[2] <= 6'(field(32'(dom_q[d].droop_thr[2]), 16));
              dom_q[d].droop_hyst   <= 6'(field(32'(dom_q[d].droop_hyst), 24));
            end
            DwThermRatio: begin
              dom_q[d].therm_ceil  <= 6'(field(32'(dom_q[d].therm_ceil), 0));
              dom_q[d].therm_floor <= 6'(field(32'(dom_q[d].therm_floor), 8));
            end
            DwPeakLimit: dom_q[d].peak_limit <= 16'(field(32'(dom_q[d].peak_limit), 0));
            DwSustLimit: dom_q[d].sust_limit <= 16'(field(32'(dom_q[d].sust_limit), 0));
            DwCapMin: dom_q[d].cap_min <= PwrW'(field(32'(dom_q[d].cap_min), 0));
            DwCapMax: dom_q[d].cap_max <= PwrW'(field(32'(dom_q[d].cap_max), 0));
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
        if (wr_dec.unit == 3'(p)) begin
          unique case (wr_dec.word)
            PwDemand: part_q[p].demand <= PwrW'(field(32'(part_q[p].demand), 0));
            PwWeight: part_q[p].weight <= 8'(field(32'(part_q[p].weight), 0));
            PwGuarantee: part_q[p].guarantee <= PwrW'(field(32'(part_q[p].guarantee), 0));
            PwCap: part_q[p].cap <= PwrW'(field(32'(part_q[p].cap), 0));
            PwRank: part_q[p].rank <= PartIdxW'(field(32'(part_q[p].rank), 0));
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
        if (wr_dec.index == 7'(c)) begin
          core_map_q[c] <= PartIdxW'(field(32'(core_map_q[c]), 0));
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
  assign unused_read_bits = ^{wr_addr[1:0], rd_addr[1:0], rd_dec.writable};

  always_comb begin
    rd_word = '0;
    unique case (rd_dec.block)
      BlkGlob: rd_word = glob_view[rd_dec.word];
      BlkSensor: rd_word = rd_sensor_word;
      BlkDom: rd_word = dom_view[rd_dec.unit][rd_dec.word[3:0]];
      BlkCore: rd_word = core_view[rd_dec.unit[1:0]][rd_dec.index[4:0]];
      BlkWeight: rd_word = rd_weight_word;
      BlkVf: rd_word = rd_vf_word;
      BlkLeak: rd_word = rd_leak_word;
      BlkBase: rd_word = rd_base_word;
      BlkPage: rd_word = page_view[rd_dec.unit][rd_dec.word[3:0]];
      default: rd_word = '0;
    endcase
  end

  // Latch the energy high word on a low-word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_hi_q <= '0;
    end else if (rd_valid && rd_ok && rd_dec.block == BlkPage && rd_dec.word == PwEnergyLo) begin
      for (int p = 0; p < NP; p++) begin
        if (rd_dec.unit == 3'(p)) begin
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
  a_modes_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_policy_q != policy_e'(2'd3) && act_action_q != action_e'(2'd3));
  a_period_long_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      glob_q.window_cycles >= MinWindow &&
      32'(glob_q.window_cycles) * 32'(glob_q.period_windows) >= MinPeriod);
  a_counter_request_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_req_q.valid |=> !cnt_req_q.valid);
  a_partition_write_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_user != RequesterMgmt |->
      wr_dec.block == BlkPage && wr_dec.unit == wr_user[2:0] &&
      wr_dec.word inside {PwDemand, PwWeight});
  a_refused_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_exec_q && wr_user > RequesterMgmt |->
      wr_err);
`endif

endmodule
