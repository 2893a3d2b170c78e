// Kaimai-PCC top level

module kpc_top
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type axi_req_t = axi_lite_req_t,
    parameter type axi_rsp_t = axi_lite_rsp_t,
    parameter type vr_req_t = kpc_pkg::vr_req_t,
    parameter type vr_rsp_t = kpc_pkg::vr_rsp_t,
    parameter type cg_req_t = kpc_pkg::cg_req_t,
    parameter type cg_rsp_t = kpc_pkg::cg_rsp_t,
    parameter type d2d_tx_req_t = kpc_pkg::d2d_tx_req_t,
    parameter type d2d_tx_rsp_t = kpc_pkg::d2d_tx_rsp_t,
    parameter type d2d_rx_t = kpc_pkg::d2d_rx_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Cores
    input  core_in_t    [  Cfg.NumCores-1:0] core_i,
    output core_out_t   [  Cfg.NumCores-1:0] core_o,
    // Regulator controller
    output vr_req_t     [Cfg.NumDomains-1:0] vr_req_o,
    input  vr_rsp_t     [Cfg.NumDomains-1:0] vr_rsp_i,
    // Clock generators
    output cg_req_t     [Cfg.NumDomains-1:0] cg_req_o,
    input  cg_rsp_t     [Cfg.NumDomains-1:0] cg_rsp_i,
    // Sensors and platform
    input  temp_t       [Cfg.NumSensors-1:0] sensor_i,
    input  logic                             prochot_ni,
    input  pwr_t                             plat_pwr_limit_i,
    input  cur_t                             plat_cur_limit_i,
    // Management
    input  axi_req_t                         axi_req_i,
    output axi_rsp_t                         axi_rsp_o,
    output logic                             irq_o,
    // Die-to-die sideband
    output d2d_tx_req_t                      d2d_tx_req_o,
    input  d2d_tx_rsp_t                      d2d_tx_rsp_i,
    input  d2d_rx_t                          d2d_rx_i
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NS = Cfg.NumSensors;
  localparam int unsigned NE = Cfg.NumEvents;

  // Reset
  logic rst_n;

  kpc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Registers and timebase
  tick_t                         tick;
  recip_t                        period_recip;
  glob_regs_t                    glob;
  time_t                         release_stagger;
  dom_regs_t    [ND-1:0]         dom_regs;
  vcode_t       [ND-1:0]         dom_boot_vcode;
  part_regs_t   [NP-1:0]         part_regs;
  sensor_regs_t [NS-1:0]         sensor_regs;
  part_idx_t    [NC-1:0]         core_map;
  weight_t      [NE-1:0]         weights;
  leak_table_t                   leak_table;
  vf_table_t                     vf_min;
  baseline_t    [ND-1:0]         baseline;
  irq_vec_t                      irq_clear;
  irq_vec_t                      irq_cause;
  irq_vec_t                      irq_status;
  energy_t      [NP-1:0]         energy;
  cnt_req_t                      cnt_req;
  cnt_rsp_t                      cnt_rsp;

  // Droop path
  droop_thr_t   [ND-1:0]         droop_thr;
  level_t       [NC-1:0]         req_level;
  level_t       [NC-1:0]         stretch;
  disp_t        [NC-1:0]         droop_lim;
  disp_t        [NC-1:0]         dispatch;
  logic         [ND-1:0]         dom_stretch;
  logic         [NC-1:0]         droop_evt;

  // Droop prediction
  disp_t        [NC-1:0]         slots;
  disp_t        [ND-1:0]         pred_lim;
  level_t       [ND-1:0]         pred_level;
  logic         [ND-1:0]         pred_evt;

  // Estimation
  est_rec_t                      est;
  pwr_core_t    [NC-1:0]         core_est;
  pwr_core_t    [NC-1:0]         core_leak;
  logic         [NC-1:0]         idle;
  logic         [NC-1:0]         overrun;
  logic                          win_valid;
  pwr_t         [NP-1:0]         part_pwr;
  pwr_t         [ND-1:0]         dom_pwr;
  pwr_t                          socket_pwr;
  logic                          avg_valid;
  pwr_core_t    [NC-1:0]         core_avg;
  pwr_t         [NP-1:0]         part_avg;

  // Limits and thermal
  logic         [ND-1:0]         peak_thr;
  logic         [ND-1:0]         sust_active;
  pwr_t         [ND-1:0]         dom_cap;
  pwr_t         [ND-1:0]         dom_sust_pwr;
  cur_t         [ND-1:0]         dom_cur;
  temp_t        [NS-1:0]         temp;
  logic         [NS-1:0]         warn;
  logic         [NS-1:0]         trip;
  logic         [NS-1:0]         fault;
  logic                          prochot;
  logic         [ND-1:0]         dom_warn;
  logic         [ND-1:0]         dom_floor;

  // Allocation, PI and sequencing
  logic                          alloc_busy;
  logic                          alloc_done;
  pwr_t         [NP-1:0]         part_budget;
  pwr_core_t    [NC-1:0]         core_budget;
  logic                          socket_oversub;
  logic         [ND-1:0]         dom_oversub;
  logic                          map_error;
  logic                          pi_busy;
  logic                          ratio_valid;
  ratio_t       [ND-1:0]         dom_ratio;
  ratio_t       [NP-1:0]         part_ratio;
  disp_t        [NC-1:0]         guard_cap;
  dom_state_t   [ND-1:0]         dom_state;
  logic         [ND-1:0]         dom_held;
  logic         [ND-1:0]         timeout;
  logic                          dvfs_active;

  // Die-to-die exchange
  pwr_t                          die_limit;
  logic                          cut;
  logic                          cut_done;
  pwr_t                          claim_guar;
  pwr_t                          claim_total;
  d2d_regs_t                     d2d_regs;
  d2d_status_t                   d2d_status;
  d2d_evt_t                      d2d_evt;

  // Unpack the core pins
  logic         [NC-1:0]         evt_valid;
  delta_t       [NC-1:0][NE-1:0] evt_delta;

  for (genvar c = 0; c < NC; c++) begin : g_core_pins
    assign evt_valid[c]       = core_i[c].evt_valid;
    assign evt_delta[c]       = core_i[c].evt_delta[NE-1:0];
    assign slots[c]           = core_i[c].slots;
    assign core_o[c].stretch  = stretch[c];
    assign core_o[c].dispatch = dispatch[c];
  end

  kpc_cfg #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .cnt_req_t(cnt_req_t),
      .cnt_rsp_t(cnt_rsp_t)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .axi_req_i        (axi_req_i),
      .axi_rsp_o        (axi_rsp_o),
      .tick_o           (tick),
      .period_recip_o   (period_recip),
      .glob_o           (glob),
      .release_stagger_o(release_stagger),
      .dom_o            (dom_regs),
      .dom_boot_vcode_o (dom_boot_vcode),
      .part_o           (part_regs),
      .sensor_o         (sensor_regs),
      .core_map_o       (core_map),
      .weight_o         (weights),
      .leak_o           (leak_table),
      .vf_min_o         (vf_min),
      .baseline_o       (baseline),
      .d2d_regs_o       (d2d_regs),
      .d2d_status_i     (d2d_status),
      .irq_clear_o      (irq_clear),
      .cnt_req_o        (cnt_req),
      .cnt_rsp_i        (cnt_rsp),
      .energy_i         (energy),
      .irq_status_i     (irq_status),
      .dom_state_i      (dom_state),
      .dvfs_active_i    (dvfs_active),
      .timeout_i        (timeout),
      .alloc_busy_i     (alloc_busy),
      .part_budget_i    (part_budget),
      .core_budget_i    (core_budget),
      .socket_oversub_i (socket_oversub),
      .dom_oversub_i    (dom_oversub),
      .pi_busy_i        (pi_busy),
      .part_ratio_i     (part_ratio),
      .dom_ratio_i      (dom_ratio),
      .guard_cap_i      (guard_cap),
      .part_avg_i       (part_avg),
      .core_est_i       (core_est),
      .socket_pwr_i     (socket_pwr),
      .overrun_i        (overrun),
      .peak_thr_i       (peak_thr),
      .sust_active_i    (sust_active),
      .dom_cap_i        (dom_cap),
      .dom_cur_i        (dom_cur),
      .dom_pwr_i        (dom_pwr),
      .warn_i           (warn),
      .trip_i           (trip),
      .fault_i          (fault),
      .prochot_i        (prochot),
      .dom_stretch_i    (dom_stretch)
  );

  // Droop front ends, one per core
  for (genvar c = 0; c < NC; c++) begin : g_droop_fe
    kpc_droop_fe #(
        .Cfg(Cfg)
    ) u_droop_fe (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .en_i   (glob.droop_en),
        .code_i (core_i[c].droop_code[Cfg.NumTaps-1:0]),
        .thr_i  (droop_thr[c/Cfg.CoresPerDomain]),
        .level_o(req_level[c])
    );
  end

  kpc_droop_resp #(
      .Cfg(Cfg)
  ) u_droop_resp (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .glob_i           (glob),
      .dom_i            (dom_regs),
      .release_stagger_i(release_stagger),
      .baseline_i       (baseline),
      .dom_state_i      (dom_state),
      .req_level_i      (req_level),
      .thr_o            (droop_thr),
      .stretch_o        (stretch),
      .droop_lim_o      (droop_lim),
      .dom_stretch_o    (dom_stretch),
      .droop_evt_o      (droop_evt)
  );

  // The predictor watches the pins it limits
  kpc_droop_pred #(
      .Cfg(Cfg)
  ) u_droop_pred (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .glob_i      (glob),
      .dom_i       (dom_regs),
      .dom_state_i (dom_state),
      .slots_i     (slots),
      .dispatch_i  (dispatch),
      .stretch_i   (stretch),
      .pred_lim_o  (pred_lim),
      .pred_level_o(pred_level),
      .pred_evt_o  (pred_evt)
  );

  kpc_ramp_lim #(
      .Cfg(Cfg)
  ) u_ramp_lim (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .glob_i     (glob),
      .droop_lim_i(droop_lim),
      .pred_lim_i (pred_lim),
      .peak_thr_i (peak_thr),
      .guard_cap_i(guard_cap),
      .idle_i     (idle),
      .dispatch_o (dispatch)
  );

  kpc_pwr_est #(
      .Cfg(Cfg)
  ) u_pwr_est (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .period_recip_i(period_recip),
      .glob_i        (glob),
      .core_map_i    (core_map),
      .weight_i      (weights),
      .leak_i        (leak_table),
      .dom_state_i   (dom_state),
      .temp_i        (temp),
      .evt_valid_i   (evt_valid),
      .evt_delta_i   (evt_delta),
      .dispatch_i    (dispatch),
      .est_o         (est),
      .core_est_o    (core_est),
      .idle_o        (idle),
      .overrun_o     (overrun),
      .win_valid_o   (win_valid),
      .part_pwr_o    (part_pwr),
      .dom_pwr_o     (dom_pwr),
      .socket_pwr_o  (socket_pwr),
      .avg_valid_o   (avg_valid),
      .core_avg_o    (core_avg),
      .core_leak_o   (core_leak),
      .part_avg_o    (part_avg)
  );

  // The voltage checks watch the regulator handshakes at the pins
  kpc_cur_lim #(
      .Cfg     (Cfg),
      .vr_req_t(vr_req_t),
      .vr_rsp_t(vr_rsp_t)
  ) u_cur_lim (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .dom_i           (dom_regs),
      .boot_vcode_i    (dom_boot_vcode),
      .dom_state_i     (dom_state),
      .vr_req_i        (vr_req_o),
      .vr_rsp_i        (vr_rsp_i),
      .est_i           (est),
      .plat_cur_limit_i(plat_cur_limit_i),
      .peak_thr_o      (peak_thr),
      .sust_active_o   (sust_active),
      .dom_cap_o       (dom_cap),
      .dom_sust_pwr_o  (dom_sust_pwr),
      .dom_cur_o       (dom_cur)
  );

  kpc_therm #(
      .Cfg(Cfg)
  ) u_therm (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .sensor_regs_i(sensor_regs),
      .sensor_i     (sensor_i),
      .prochot_ni   (prochot_ni),
      .core_est_i   (core_est),
      .core_leak_i  (core_leak),
      .temp_o       (temp),
      .warn_o       (warn),
      .trip_o       (trip),
      .fault_o      (fault),
      .prochot_o    (prochot),
      .dom_warn_o   (dom_warn),
      .dom_floor_o  (dom_floor)
  );

  kpc_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .part_i          (part_regs),
      .core_map_i      (core_map),
      .plat_pwr_limit_i(plat_pwr_limit_i),
      .avg_valid_i     (avg_valid),
      .core_avg_i      (core_avg),
      .dom_cap_i       (dom_cap),
      .dom_sust_pwr_i  (dom_sust_pwr),
      .core_leak_i     (core_leak),
      .die_limit_i     (die_limit),
      .cut_i           (cut),
      .busy_o          (alloc_busy),
      .done_o          (alloc_done),
      .cut_done_o      (cut_done),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error),
      .claim_guar_o    (claim_guar),
      .claim_total_o   (claim_total)
  );

  kpc_d2d #(
      .Cfg     (Cfg),
      .tx_req_t(d2d_tx_req_t),
      .tx_rsp_t(d2d_tx_rsp_t),
      .rx_t    (d2d_rx_t)
  ) u_d2d (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tick_i          (tick),
      .glob_i          (glob),
      .regs_i          (d2d_regs),
      .plat_pwr_limit_i(plat_pwr_limit_i),
      .die_limit_o     (die_limit),
      .cut_o           (cut),
      .alloc_busy_i    (alloc_busy),
      .alloc_done_i    (alloc_done),
      .cut_done_i      (cut_done),
      .claim_guar_i    (claim_guar),
      .claim_total_i   (claim_total),
      .tx_req_o        (d2d_tx_req_o),
      .tx_rsp_i        (d2d_tx_rsp_i),
      .rx_i            (d2d_rx_i),
      .status_o        (d2d_status),
      .evt_o           (d2d_evt)
  );

  kpc_pi #(
      .Cfg(Cfg)
  ) u_pi (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .core_map_i   (core_map),
      .alloc_done_i (alloc_done),
      .core_budget_i(core_budget),
      .part_avg_i   (part_avg),
      .core_est_i   (core_est),
      .dom_held_i   (dom_held),
      .peak_thr_i   (peak_thr),
      .busy_o       (pi_busy),
      .ratio_valid_o(ratio_valid),
      .dom_ratio_o  (dom_ratio),
      .part_ratio_o (part_ratio),
      .guard_cap_o  (guard_cap)
  );

  kpc_dvfs_seq #(
      .Cfg     (Cfg),
      .vr_req_t(vr_req_t),
      .vr_rsp_t(vr_rsp_t),
      .cg_req_t(cg_req_t),
      .cg_rsp_t(cg_rsp_t)
  ) u_dvfs_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .dom_i        (dom_regs),
      .vf_min_i     (vf_min),
      .ratio_valid_i(ratio_valid),
      .dom_ratio_i  (dom_ratio),
      .dom_warn_i   (dom_warn),
      .dom_floor_i  (dom_floor),
      .dom_stretch_i(dom_stretch),
      .peak_thr_i   (peak_thr),
      .vr_rsp_i     (vr_rsp_i),
      .cg_rsp_i     (cg_rsp_i),
      .vr_req_o     (vr_req_o),
      .cg_req_o     (cg_req_o),
      .dom_state_o  (dom_state),
      .dom_held_o   (dom_held),
      .timeout_o    (timeout),
      .active_o     (dvfs_active)
  );

  // Interrupt causes
  assign irq_cause[IrqWarn]        = |warn;
  assign irq_cause[IrqTrip]        = |trip;
  assign irq_cause[IrqFault]       = |fault;
  assign irq_cause[IrqProchot]     = prochot;
  assign irq_cause[IrqPeak]        = |peak_thr;
  assign irq_cause[IrqSustained]   = |sust_active;
  assign irq_cause[IrqOverrun]     = |overrun;
  assign irq_cause[IrqOversub]     = socket_oversub | (|dom_oversub);
  assign irq_cause[IrqMapError]    = map_error;
  assign irq_cause[IrqTimeout]     = |timeout;

  // Exchange causes enter kpc_telem with the exchange events
  assign irq_cause[IrqLinkLost]    = 1'b0;
  assign irq_cause[IrqSilent]      = 1'b0;
  assign irq_cause[IrqSockOversub] = 1'b0;

  kpc_telem #(
      .Cfg      (Cfg),
      .cnt_req_t(cnt_req_t),
      .cnt_rsp_t(cnt_rsp_t)
  ) u_telem (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .tick_i      (tick),
      .glob_i      (glob),
      .win_valid_i (win_valid),
      .part_pwr_i  (part_pwr),
      .stretch_i   (stretch),
      .dispatch_i  (dispatch),
      .droop_evt_i (droop_evt),
      .dom_therm_i (dom_warn | dom_floor),
      .peak_thr_i  (peak_thr),
      .pred_evt_i  (pred_evt),
      .pred_level_i(pred_level),
      .d2d_evt_i   (d2d_evt),
      .irq_cause_i (irq_cause),
      .irq_clear_i (irq_clear),
      .cnt_req_i   (cnt_req),
      .cnt_rsp_o   (cnt_rsp),
      .energy_o    (energy),
      .irq_status_o(irq_status),
      .irq_o       (irq_o)
  );

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.NumTaps == NumTapsFixed)
    else $error("kpc_top: core_in_t carries %0d taps", NumTapsFixed);
    assert (Cfg.NumEvents <= NumEventsFixed)
    else $error("kpc_top: core_in_t carries %0d events", NumEventsFixed);
    assert (Cfg.NumCores == Cfg.NumDomains * Cfg.CoresPerDomain)
    else $error("kpc_top: cores must fill the domains");
    assert (Cfg.NumSensors == Cfg.NumCores)
    else $error("kpc_top: one sensor per core");
  end

  // The sideband is quiet in reset, in the first cycle after it and while the link is down
  logic d2d_live_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d2d_live_q <= 1'b0;
    end else begin
      d2d_live_q <= 1'b1;
    end
  end

  a_d2d_quiet :
  assert property (@(posedge clk_i) !(d2d_live_q && d2d_rx_i.link_up) |->
      !d2d_tx_req_o.valid);
`endif

endmodule
