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
    IrqWarn      = 0,
    IrqTrip      = 1,
    IrqFault     = 2,
    IrqProchot   = 3,
    IrqPeak      = 4,
    IrqSustained = 5,
    IrqOverrun   = 6,
    IrqOversub   = 7,
    IrqMapError  = 8,
    IrqTimeout   = 9
  } irq_cause_e;

  localparam int unsigned IrqCount = 10;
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
  } core_in_t;

  typedef struct packed {
    level_t stretch;
    disp_t  dispatch;
  } core_out_t;

  // Telemetry counter read port
  localparam int unsigned CounterIdxW = 7;

  typedef struct packed {
    logic                   valid;
    logic [CounterIdxW-1:0] index;
  } cnt_req_t;

  typedef struct packed {
    logic     valid;
    counter_t data;
  } cnt_rsp_t;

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

endpackage
