// Kaimai-PCC shared definitions

package kpc_pkg;

  // Compile-time configuration
  typedef struct packed {
    int unsigned NumCores;
    int unsigned NumDomains;
    int unsigned CoresPerDomain;
    int unsigned NumParts;
    int unsigned NumEvents;
    int unsigned NumTaps;
    int unsigned NumSensors;
    int unsigned BootRatio;
    int unsigned WindowCycles;
    int unsigned PeriodWindows;
    int unsigned BucketWindows;
    int unsigned DispatchReset;
    int unsigned RingDepth;
  } kpc_cfg_t;

  localparam kpc_cfg_t KpcDefaultCfg = '{
      NumCores: 32,
      NumDomains: 8,
      CoresPerDomain: 4,
      NumParts: 8,
      NumEvents: 16,
      NumTaps: 63,
      NumSensors: 32,
      BootRatio: 20,
      WindowCycles: 400,
      PeriodWindows: 100,
      BucketWindows: 1000,
      DispatchReset: 15,
      RingDepth: 64
  };

  // Architectural sizes shared by every configuration
  localparam int unsigned MaxCores = 32;
  localparam int unsigned MaxDomains = 8;
  localparam int unsigned MaxParts = 8;
  localparam int unsigned NumTapsFixed = 63;
  localparam int unsigned NumEventsFixed = 16;
  localparam int unsigned LeakVPoints = 16;
  localparam int unsigned LeakTPoints = 8;
  localparam int unsigned NumRatios = 64;
  localparam int unsigned BaselineEntries = 16;
  localparam int unsigned NumLevels = 4;

  // Index widths
  localparam int unsigned CoreIdxW = 5;
  localparam int unsigned DomIdxW = 3;
  localparam int unsigned PartIdxW = 3;
  localparam int unsigned EventIdxW = 4;

  // Number formats
  localparam int unsigned PwrCoreW = 16;  // 1 LSB = 2^-10 W
  localparam int unsigned PwrW = 24;  // 1 LSB = 2^-10 W
  localparam int unsigned EnergyW = 48;  // 1 LSB = 2^-10 W x one window
  localparam int unsigned VcodeW = 8;  // 5 mV per step
  localparam int unsigned RatioW = 6;
  localparam int unsigned CurW = 16;  // 1 LSB = 2^-6 A
  localparam int unsigned TempW = 12;
  localparam int unsigned WeightW = 12;
  localparam int unsigned DeltaW = 16;
  localparam int unsigned LevelW = 2;
  localparam int unsigned DispW = 4;
  localparam int unsigned CountW = 6;  // ones count of the droop code
  localparam int unsigned ThrCountW = 7;  // folded count threshold, up to 126
  localparam int unsigned RecipW = 25;  // 2^24 / period windows
  localparam int unsigned CounterW = 32;

  // Register field widths
  localparam int unsigned TimeW = 16;  // timebase, intervals, hold times, timeouts
  localparam int unsigned GainW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned PartWeightW = 8;
  localparam int unsigned HeadroomW = 8;
  localparam int unsigned BucketCountW = 8;
  localparam int unsigned SustWindowW = 7;  // 1 to 64 buckets
  localparam int unsigned PartCountW = 4;  // 1 to 8 partitions in use

  // Droop prediction
  localparam int unsigned PredLevels = NumLevels - 1;  // table entries, levels 1 to 3
  localparam int unsigned PredFastW = 3;
  localparam int unsigned PredSlowW = 4;
  localparam int unsigned PredFastMax = 4;
  localparam int unsigned PredSlowMax = 8;
  localparam int unsigned PredMaskW = 8;
  localparam int unsigned PredThrW = 10;  // 1/16 slot
  localparam int unsigned PredFastAccW = DispW + PredFastMax;
  localparam int unsigned PredSlowAccW = DispW + PredSlowMax;
  localparam int unsigned PredRiseW = DispW + 1;  // signed rise of one core, whole slots

  typedef logic [PwrCoreW-1:0] pwr_core_t;
  typedef logic [PwrW-1:0] pwr_t;
  typedef logic [EnergyW-1:0] energy_t;
  typedef logic [VcodeW-1:0] vcode_t;
  typedef logic [RatioW-1:0] ratio_t;
  typedef logic [CurW-1:0] cur_t;
  typedef logic [TempW-1:0] temp_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [DeltaW-1:0] delta_t;
  typedef logic [LevelW-1:0] level_t;
  typedef logic [DispW-1:0] disp_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [ThrCountW-1:0] thr_count_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic [CounterW-1:0] counter_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [GainW-1:0] gain_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [PartWeightW-1:0] part_weight_t;
  typedef logic [HeadroomW-1:0] headroom_t;
  typedef logic [BucketCountW-1:0] bucket_count_t;
  typedef logic [SustWindowW-1:0] sust_window_t;
  typedef logic [PartCountW-1:0] part_count_t;
  typedef logic [PredFastW-1:0] pred_fast_t;
  typedef logic [PredSlowW-1:0] pred_slow_t;
  typedef logic [PredMaskW-1:0] pred_mask_t;
  typedef logic [PredThrW-1:0] pred_thr_t;
  typedef logic [CoreIdxW-1:0] core_idx_t;
  typedef logic [DomIdxW-1:0] dom_idx_t;
  typedef logic [PartIdxW-1:0] part_idx_t;

  localparam disp_t DispFull = 4'd15;

  // Run-time modes
  typedef enum logic [1:0] {
    PolicyFair    = 2'd0,
    PolicyStrict  = 2'd1,
    PolicyHardCap = 2'd2
  } policy_e;

  typedef enum logic [1:0] {
    ActionStretch  = 2'd0,
    ActionThrottle = 2'd1,
    ActionBoth     = 2'd2
  } action_e;

  // Interrupt causes, bit positions of the status register
  typedef enum int unsigned {
    IrqWarn        = 0,
    IrqTrip        = 1,
    IrqFault       = 2,
    IrqProchot     = 3,
    IrqPeak        = 4,
    IrqSustained   = 5,
    IrqOverrun     = 6,
    IrqOversub     = 7,
    IrqMapError    = 8,
    IrqTimeout     = 9,
    IrqLinkLost    = 10,
    IrqSilent      = 11,
    IrqSockOversub = 12
  } irq_cause_e;

  localparam int unsigned IrqCount = 13;
  typedef logic [IrqCount-1:0] irq_vec_t;

  // AXI4-Lite with the requester ID in AWUSER and ARUSER
  localparam int unsigned AxiAddrW = 16;
  localparam int unsigned AxiDataW = 32;
  localparam int unsigned AxiUserW = 4;
  localparam logic [AxiUserW-1:0] RequesterMgmt = 4'd8;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespSlverr = 2'b10
  } axi_resp_e;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [2:0]          prot;
    logic [AxiUserW-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0]   data;
    logic [AxiDataW/8-1:0] strb;
  } axi_w_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    axi_resp_e           resp;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_lite_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    axi_resp_e b_resp;
    logic      b_valid;
    logic      ar_ready;
    axi_r_t    r;
    logic      r_valid;
  } axi_lite_rsp_t;

  // Regulator controller, four-phase
  typedef struct packed {
    logic   req;
    vcode_t code;
  } vr_req_t;

  typedef struct packed {logic ack;} vr_rsp_t;

  // Clock generator, four-phase
  typedef struct packed {
    logic   req;
    ratio_t ratio;
  } cg_req_t;

  typedef struct packed {logic lock;} cg_rsp_t;

  // Per-core pins
  typedef struct packed {
    logic [NumTapsFixed-1:0]                droop_code;
    logic                                   evt_valid;
    logic [NumEventsFixed-1:0][DeltaW-1:0]  evt_delta;
    disp_t                                  slots;  // dispatch slots used in the cycle
  } core_in_t;

  typedef struct packed {
    level_t stretch;
    disp_t  dispatch;
  } core_out_t;

  // Telemetry counter read port, and the counters in use from index 0
  localparam int unsigned CounterIdxW = 8;
  localparam int unsigned CounterCount = 132;

  typedef struct packed {
    logic                   valid;
    logic [CounterIdxW-1:0] index;
  } cnt_req_t;

  typedef struct packed {
    logic     valid;
    counter_t data;
  } cnt_rsp_t;

  // Die-to-die sideband
  localparam int unsigned D2dTagW = 2;
  localparam int unsigned DieWeightW = 8;
  localparam int unsigned SilentCountW = 8;

  // A cut starts only this many cycles or more before the next period strobe
  localparam int unsigned CutGuardCycles = 2048;

  typedef logic [D2dTagW-1:0] d2d_tag_t;
  typedef logic [DieWeightW-1:0] die_weight_t;
  typedef logic [SilentCountW-1:0] silent_count_t;

  typedef enum logic [1:0] {
    RoleStandalone = 2'd0,
    RolePrimary    = 2'd1,
    RoleSecondary  = 2'd2
  } role_e;

  typedef enum logic {
    MsgGrant  = 1'b0,
    MsgReport = 1'b1
  } d2d_kind_e;

  // Grant: value is the grant. Report: value is the holding, guar and demand
  // the die's guaranteed claim and total claim. Fields a kind does not use are 0.
  typedef struct packed {
    d2d_kind_e kind;
    d2d_tag_t  tag;
    pwr_t      value;
    pwr_t      guar;
    pwr_t      demand;
  } d2d_msg_t;

  typedef struct packed {
    logic     valid;
    d2d_msg_t msg;
  } d2d_tx_req_t;

  typedef struct packed {logic ready;} d2d_tx_rsp_t;

  typedef struct packed {
    logic     link_up;
    logic     valid;
    d2d_msg_t msg;
  } d2d_rx_t;

  // Exchange registers as kpc_d2d sees them (active copies for shadowed fields)
  typedef struct packed {
    role_e         role;
    die_weight_t   weight_primary;
    die_weight_t   weight_secondary;
    pwr_t          peer_reserve;
    pwr_t          uncapped_draw;
    pwr_t          grant_step;
    time_t         resend_interval;
    silent_count_t silent_count;
  } d2d_regs_t;

  // Exchange state for the status registers
  typedef struct packed {
    role_e    role;
    logic     link_up;
    logic     peer_valid;
    logic     grant_outstanding;
    logic     oversub;
    d2d_tag_t grant_tag;
    pwr_t     reservation;
    pwr_t     holding;
    pwr_t     grant;
    pwr_t     peer_guar;
    pwr_t     peer_demand;
  } d2d_status_t;

  // Exchange events for the counters and interrupts, one cycle each except
  // link_down, which is high in every cycle with the link down and the role active
  typedef struct packed {
    logic grant_sent;
    logic resend;
    logic report_rx;
    logic link_down;
    logic link_lost;
    logic silent;
    logic oversub;
  } d2d_evt_t;

  // Timebase strobes, one cycle each
  typedef struct packed {
    logic window;
    logic period;
    logic bucket;
  } tick_t;

  // Estimate record, one core per record
  typedef struct packed {
    logic      valid;
    core_idx_t core;
    pwr_core_t dyn;
    pwr_core_t total;
  } est_rec_t;

  // Per-domain operating point from the sequencer
  typedef struct packed {
    ratio_t ratio;       // locked ratio
    ratio_t ratio_next;  // ratio requested while f_busy, else equal to ratio
    logic   f_busy;      // clock handshake open
    vcode_t vcode;       // code last acknowledged by the regulator
  } dom_state_t;

  // Folded droop count thresholds of one domain, index 0 is level 1
  typedef struct packed {
    logic [NumLevels-2:0][ThrCountW-1:0] enter;
    logic [NumLevels-2:0][ThrCountW-1:0] leave;
  } droop_thr_t;

  // Global registers as the units see them (active copies for shadowed fields)
  typedef struct packed {
    logic                      droop_en;
    logic                      cap_en;
    logic                      dvfs_en;
    logic                      guard_en;
    policy_e                   policy;
    action_e                   action;
    part_count_t               parts_in_use;
    time_t                     window_cycles;
    time_t                     period_windows;
    time_t                     bucket_windows;
    pwr_t                      socket_limit;
    gain_t                     kp;
    gain_t                     ki;
    shift_t                    gain_shift;
    ratio_t                    floor_ratio;
    ratio_t                    ceil_ratio;
    pwr_core_t                 guard_margin;
    vcode_t                    vf_guard;
    time_t                     hs_timeout;
    logic [NumLevels-1:0][DispW-1:0] droop_disp;
    time_t                     ramp_interval;
    time_t                     stagger_interval;
    disp_t                     wake_level;
    disp_t                     throttle_level;
    pwr_core_t                 idle_thr;
    shift_t                    weight_shift;
    headroom_t                 headroom;
    temp_t                     therm_hyst;
    temp_t                     sensor_min;
    temp_t                     sensor_max;
    bucket_count_t             stuck_buckets;
    pwr_core_t                 stuck_delta;
    cur_t                      peak_hyst;
    sust_window_t              sust_window;
    irq_vec_t                  irq_en;
    logic                      pred_en;
    pred_fast_t                pred_fast_shift;
    pred_slow_t                pred_slow_shift;
    pred_mask_t                pred_mask;
    logic [PredLevels-1:0][DispW-1:0] pred_disp;  // index 0 is level 1
  } glob_regs_t;

  // Per-domain registers
  typedef struct packed {
    time_t                               hold_time;
    level_t                              prop_ceil;
    logic [NumLevels-2:0][CountW-1:0]    droop_thr;
    logic [CountW-1:0]                   droop_hyst;
    ratio_t                              therm_ceil;
    ratio_t                              therm_floor;
    cur_t                                peak_limit;
    cur_t                                sust_limit;
    pwr_t                                cap_min;
    pwr_t                                cap_max;
    time_t                               pred_hold;
    pred_thr_t                           pred_thr;
    level_t                              pred_entry;
  } dom_regs_t;

  // Per-partition registers (active copies)
  typedef struct packed {
    pwr_t       demand;
    part_weight_t weight;
    pwr_t       guarantee;
    pwr_t       cap;
    part_idx_t  rank;
  } part_regs_t;

  // Per-sensor registers
  typedef struct packed {
    temp_t warn;
    temp_t trip;
    logic  mask;
  } sensor_regs_t;

  typedef logic [LeakVPoints-1:0][LeakTPoints-1:0][PwrCoreW-1:0] leak_table_t;
  typedef logic [NumRatios-1:0][VcodeW-1:0] vf_table_t;

  // Reset V/F table, an increasing line through code 120 at ratio 20
  localparam int unsigned VfResetBase = 60;
  localparam int unsigned VfResetStep = 3;
  typedef logic [BaselineEntries-1:0][CountW-1:0] baseline_t;

  // Allocation
  localparam int unsigned PwrCoresW = PwrCoreW + CoreIdxW;  // sum of up to 32 core values

  typedef logic [PwrCoresW-1:0] pwr_cores_t;

  // Shared multiplier of the allocator, a 16-bit weight or fraction times a power value
  localparam int unsigned EngWeightW = 16;
  localparam int unsigned MulW = EngWeightW + PwrW;

  typedef logic [EngWeightW-1:0] eng_weight_t;
  typedef logic [MulW-1:0] mul_prod_t;

  // PI and thermal
  localparam int unsigned PiOutW = 17;  // Q1.16, 0 to 1.0
  localparam int unsigned PiTermW = 19;  // saturated proportional and integral terms
  localparam int unsigned PiLoopW = 20;  // signed sums of a term and the integrator
  localparam int unsigned ProchotFilterLen = 4;  // samples that must agree
  typedef logic [PiOutW-1:0] pi_out_t;
  typedef logic signed [PiLoopW-1:0] pi_loop_t;

  // Estimation
  localparam int unsigned EstLanes = 4;
  localparam int unsigned EstLaneEvents = NumEventsFixed / EstLanes;
  localparam int unsigned EstLaneSelW = $clog2(EstLaneEvents);
  localparam int unsigned EstProdW = DeltaW + WeightW;
  localparam int unsigned EstLaneSumW = EstProdW + EstLaneSelW;
  localparam int unsigned IdleRefW = PwrCoreW + DispW;  // idle threshold times a dispatch limit
  localparam int unsigned PeriodSumW = 32;  // up to 65535 windows of 65535
  localparam int unsigned RecipShift = RecipW - 1;

  typedef logic [EstLaneSelW-1:0] est_lane_sel_t;
  typedef logic [EstProdW-1:0] est_prod_t;
  typedef logic [EstLaneSumW-1:0] est_lane_sum_t;
  typedef logic [IdleRefW-1:0] idle_ref_t;
  typedef logic [PeriodSumW-1:0] period_sum_t;

  // Register map
  localparam int unsigned MapWordBytes = AxiDataW / 8;
  localparam int unsigned MapByteW = 2;  // byte offset within a word

  // Decoded address fields
  localparam int unsigned MapUnitW = 3;  // domain, partition or core group
  localparam int unsigned MapIndexW = 8;  // entry of a table or array
  localparam int unsigned MapWordW = 6;  // register of a block or page
  localparam int unsigned MapCoreGroupW = 2;

  typedef logic [AxiAddrW-1:0] map_addr_t;
  typedef logic [AxiDataW-1:0] map_data_t;
  typedef logic [MapWordBytes-1:0] map_strb_t;
  typedef logic [AxiUserW-1:0] requester_t;
  typedef logic [MapUnitW-1:0] map_unit_t;
  typedef logic [MapIndexW-1:0] map_index_t;
  typedef logic [MapWordW-1:0] map_word_t;

  // Block bases, sizes and strides in bytes
  localparam map_addr_t MapGlobBase = 16'h0000;
  localparam map_addr_t MapGlobSize = 16'h0100;
  localparam map_addr_t MapSensorBase = 16'h0100;
  localparam map_addr_t MapSensorSize = 16'h0080;
  localparam map_addr_t MapDomBase = 16'h0200;
  localparam map_addr_t MapDomSize = 16'h0200;
  localparam map_addr_t MapDomStride = 16'h0040;
  localparam map_addr_t MapCoreBase = 16'h0400;
  localparam map_addr_t MapCoreSize = 16'h0200;
  localparam map_addr_t MapCoreStride = 16'h0080;
  localparam map_addr_t MapWeightBase = 16'h0600;
  localparam map_addr_t MapWeightSize = 16'h0040;
  localparam map_addr_t MapVfBase = 16'h0700;
  localparam map_addr_t MapVfSize = 16'h0100;
  localparam map_addr_t MapLeakBase = 16'h0800;
  localparam map_addr_t MapLeakSize = 16'h0200;
  localparam map_addr_t MapLeakStride = 16'h0020;
  localparam map_addr_t MapBaselineBase = 16'h0A00;
  localparam map_addr_t MapBaselineSize = 16'h0200;
  localparam map_addr_t MapBaselineStride = 16'h0040;
  localparam map_addr_t MapCounterBase = 16'h0C00;
  localparam map_addr_t MapCounterSize = 16'h0400;
  localparam map_addr_t MapPartBase = 16'h8000;
  localparam map_addr_t MapPartSize = 16'h8000;
  localparam map_addr_t MapPartStride = 16'h1000;

  // Registers per block, the writable ones first, except the words added
  // after the read-only ones (BOOT_VCODE and PRED of a domain, the prediction
  // and release stagger words of the global block). The exchange words of the
  // global block start at GwD2dRole, after one unmapped word.
  localparam int unsigned MapGlobWords = 39;
  localparam int unsigned MapD2dWords = 13;
  localparam int unsigned MapD2dRwWords = 7;
  localparam int unsigned MapDomWords = 16;
  localparam int unsigned MapDomRwWords = 8;
  localparam int unsigned MapPageWords = 10;
  localparam int unsigned MapPageRwWords = 5;

  // Global registers
  localparam map_word_t GwId = 6'd0;
  localparam map_word_t GwCtrl = 6'd1;
  localparam map_word_t GwMode = 6'd2;
  localparam map_word_t GwStatus = 6'd3;
  localparam map_word_t GwWindow = 6'd4;
  localparam map_word_t GwPeriod = 6'd5;
  localparam map_word_t GwBucket = 6'd6;
  localparam map_word_t GwRecip = 6'd7;
  localparam map_word_t GwSocketLimit = 6'd8;
  localparam map_word_t GwKp = 6'd9;
  localparam map_word_t GwKi = 6'd10;
  localparam map_word_t GwGainShift = 6'd11;
  localparam map_word_t GwRatioLimits = 6'd12;
  localparam map_word_t GwGuardMargin = 6'd13;
  localparam map_word_t GwVfGuard = 6'd14;
  localparam map_word_t GwHsTimeout = 6'd15;
  localparam map_word_t GwDroopDisp = 6'd16;
  localparam map_word_t GwRampInterval = 6'd17;
  localparam map_word_t GwStaggerInterval = 6'd18;
  localparam map_word_t GwDispatchLevels = 6'd19;
  localparam map_word_t GwIdleThr = 6'd20;
  localparam map_word_t GwWeightShift = 6'd21;
  localparam map_word_t GwHeadroom = 6'd22;
  localparam map_word_t GwThermHyst = 6'd23;
  localparam map_word_t GwSensorRange = 6'd24;
  localparam map_word_t GwStuck = 6'd25;
  localparam map_word_t GwPeakHyst = 6'd26;
  localparam map_word_t GwSustWindow = 6'd27;
  localparam map_word_t GwIrqStatus = 6'd28;
  localparam map_word_t GwIrqEn = 6'd29;
  localparam map_word_t GwSocketPwr = 6'd30;
  localparam map_word_t GwWarn = 6'd31;
  localparam map_word_t GwTrip = 6'd32;
  localparam map_word_t GwFault = 6'd33;
  localparam map_word_t GwOverrun = 6'd34;
  localparam map_word_t GwPredShift = 6'd35;
  localparam map_word_t GwPredMask = 6'd36;
  localparam map_word_t GwPredDisp = 6'd37;
  localparam map_word_t GwReleaseStagger = 6'd38;
  localparam map_word_t GwD2dRole = 6'd40;
  localparam map_word_t GwD2dWeights = 6'd41;
  localparam map_word_t GwD2dPeerReserve = 6'd42;
  localparam map_word_t GwD2dUncappedDraw = 6'd43;
  localparam map_word_t GwD2dGrantStep = 6'd44;
  localparam map_word_t GwD2dResendInterval = 6'd45;
  localparam map_word_t GwD2dSilentCount = 6'd46;
  localparam map_word_t GwD2dReservation = 6'd47;
  localparam map_word_t GwD2dHolding = 6'd48;
  localparam map_word_t GwD2dGrant = 6'd49;
  localparam map_word_t GwD2dPeerGuarantee = 6'd50;
  localparam map_word_t GwD2dPeerDemand = 6'd51;
  localparam map_word_t GwD2dStatus = 6'd52;

  // Domain registers
  localparam map_word_t DwHoldTime = 6'd0;
  localparam map_word_t DwPropCeil = 6'd1;
  localparam map_word_t DwDroopThr = 6'd2;
  localparam map_word_t DwThermRatio = 6'd3;
  localparam map_word_t DwPeakLimit = 6'd4;
  localparam map_word_t DwSustLimit = 6'd5;
  localparam map_word_t DwCapMin = 6'd6;
  localparam map_word_t DwCapMax = 6'd7;
  localparam map_word_t DwState = 6'd8;
  localparam map_word_t DwReqRatio = 6'd9;
  localparam map_word_t DwFlags = 6'd10;
  localparam map_word_t DwCap = 6'd11;
  localparam map_word_t DwCurrent = 6'd12;
  localparam map_word_t DwPower = 6'd13;
  localparam map_word_t DwBootVcode = 6'd14;
  localparam map_word_t DwPred = 6'd15;

  // Core register groups
  localparam int unsigned CgMap = 0;
  localparam int unsigned CgEst = 1;
  localparam int unsigned CgBudget = 2;
  localparam int unsigned CgGuard = 3;

  // Partition page registers
  localparam map_word_t PwDemand = 6'd0;
  localparam map_word_t PwWeight = 6'd1;
  localparam map_word_t PwGuarantee = 6'd2;
  localparam map_word_t PwCap = 6'd3;
  localparam map_word_t PwRank = 6'd4;
  localparam map_word_t PwBudget = 6'd5;
  localparam map_word_t PwAvgPwr = 6'd6;
  localparam map_word_t PwRatio = 6'd7;
  localparam map_word_t PwEnergyLo = 6'd8;
  localparam map_word_t PwEnergyHi = 6'd9;

  // Field positions of the registers with more than one field
  localparam int unsigned CtrlDroopEnLsb = 0;
  localparam int unsigned CtrlCapEnLsb = 1;
  localparam int unsigned CtrlDvfsEnLsb = 2;
  localparam int unsigned CtrlGuardEnLsb = 3;
  localparam int unsigned ModePolicyLsb = 0;
  localparam int unsigned ModeActionLsb = 4;
  localparam int unsigned ModePartsLsb = 8;
  localparam int unsigned ModePredEnLsb = 12;
  localparam int unsigned StatusAllocBusyLsb = 0;
  localparam int unsigned StatusPiBusyLsb = 1;
  localparam int unsigned StatusDvfsActiveLsb = 2;
  localparam int unsigned StatusProchotLsb = 3;
  localparam int unsigned StatusOversubLsb = 4;
  localparam int unsigned StatusVfOkLsb = 5;
  localparam int unsigned StatusTbPendingLsb = 6;
  localparam int unsigned RatioFloorLsb = 0;
  localparam int unsigned RatioCeilLsb = 8;
  localparam int unsigned DispatchWakeLsb = 0;
  localparam int unsigned DispatchThrottleLsb = 8;
  localparam int unsigned SensorRangeMinLsb = 0;
  localparam int unsigned SensorRangeMaxLsb = 16;
  localparam int unsigned StuckBucketsLsb = 0;
  localparam int unsigned StuckDeltaLsb = 16;
  localparam int unsigned DroopThrStride = 8;  // level 1 at bit 0
  localparam int unsigned DroopHystLsb = 24;
  localparam int unsigned ThermCeilLsb = 0;
  localparam int unsigned ThermFloorLsb = 8;
  localparam int unsigned StateRatioLsb = 0;
  localparam int unsigned StateRatioNextLsb = 8;
  localparam int unsigned StateFBusyLsb = 16;
  localparam int unsigned StateVcodeLsb = 24;
  localparam int unsigned FlagsPeakThrLsb = 0;
  localparam int unsigned FlagsSustActiveLsb = 1;
  localparam int unsigned FlagsTimeoutLsb = 2;
  localparam int unsigned FlagsOversubLsb = 3;
  localparam int unsigned FlagsStretchLsb = 4;
  localparam int unsigned SensorWarnLsb = 0;
  localparam int unsigned SensorTripLsb = 16;
  localparam int unsigned SensorMaskLsb = 31;
  localparam int unsigned PredFastLsb = 0;
  localparam int unsigned PredSlowLsb = 8;
  localparam int unsigned PredDispStride = 4;  // level 1 at bit 0
  localparam int unsigned PredHoldLsb = 0;
  localparam int unsigned PredThrLsb = 16;
  localparam int unsigned PredEntryLsb = 28;
  localparam int unsigned D2dWeightPrimaryLsb = 0;
  localparam int unsigned D2dWeightSecondaryLsb = 8;
  localparam int unsigned D2dGrantValueLsb = 0;
  localparam int unsigned D2dGrantTagLsb = 24;
  localparam int unsigned D2dGrantOutstandingLsb = 31;
  localparam int unsigned D2dStatusRoleLsb = 0;
  localparam int unsigned D2dStatusLinkUpLsb = 2;
  localparam int unsigned D2dStatusPeerValidLsb = 3;
  localparam int unsigned D2dStatusOutstandingLsb = 4;
  localparam int unsigned D2dStatusOversubLsb = 5;

  // Fixed values
  localparam logic [AxiDataW-1:0] MapIdValue = 32'h4B50_4301;
  localparam time_t MinWindowCycles = 16'd200;
  localparam int unsigned MinPeriodCycles = 4000;
  localparam int unsigned SustWindowMax = 64;

  // Decoded address: unit is the domain, partition or core register group,
  // index the entry of a table or array, word the register of a block or page
  localparam int unsigned MapBlockW = 4;

  typedef enum logic [MapBlockW-1:0] {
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
  } map_block_e;

  typedef struct packed {
    map_block_e block;
    map_unit_t  unit;
    map_index_t index;
    map_word_t  word;
    logic       hit;
    logic       writable;
  } map_decode_t;

endpackage
