// Power-path probe bound into the top level

module kpc_pwr_probe
  import kpc_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input tick_t                                                tick_i,
    input glob_regs_t                                           glob_i,
    input part_regs_t  [      MaxParts-1:0]                     part_i,
    input part_idx_t   [      MaxCores-1:0]                     core_map_i,
    input pwr_t                                                 plat_pwr_limit_i,
    input logic                                                 alloc_avg_valid_i,
    input pwr_core_t   [      MaxCores-1:0]                     alloc_core_avg_i,
    input pwr_t        [    MaxDomains-1:0]                     dom_cap_i,
    input pwr_t        [    MaxDomains-1:0]                     dom_sust_pwr_i,
    input pwr_core_t   [      MaxCores-1:0]                     core_leak_i,
    input logic                                                 alloc_busy_i,
    input logic                                                 alloc_done_i,
    input pwr_t        [      MaxParts-1:0]                     part_budget_i,
    input pwr_core_t   [      MaxCores-1:0]                     core_budget_i,
    input logic                                                 socket_oversub_i,
    input logic        [    MaxDomains-1:0]                     dom_oversub_i,
    input logic                                                 map_error_i,
    input logic                                                 pi_busy_i,
    input logic                                                 ratio_valid_i,
    input ratio_t      [    MaxDomains-1:0]                     dom_ratio_i,
    input ratio_t      [      MaxParts-1:0]                     part_ratio_i,
    input disp_t       [      MaxCores-1:0]                     guard_cap_i,
    input pwr_t        [      MaxParts-1:0]                     pi_part_avg_i,
    input pwr_core_t   [      MaxCores-1:0]                     pi_core_budget_i,
    input logic        [    MaxDomains-1:0]                     pi_dom_held_i,
    input logic        [    MaxDomains-1:0]                     pi_peak_thr_i,
    input est_rec_t                                             est_i,
    input pwr_core_t   [      MaxCores-1:0]                     core_est_i,
    input logic                                                 win_valid_i,
    input pwr_t                                                 socket_pwr_i,
    input logic                                                 est_avg_valid_i,
    input pwr_core_t   [      MaxCores-1:0]                     core_avg_i,
    input pwr_t        [      MaxParts-1:0]                     part_avg_i,
    input logic        [      MaxCores-1:0]                     evt_valid_i,
    input delta_t      [      MaxCores-1:0][NumEventsFixed-1:0] evt_delta_i,
    input dom_state_t  [    MaxDomains-1:0]                     est_dom_state_i,
    input temp_t       [      MaxCores-1:0]                     est_temp_i,
    input weight_t     [NumEventsFixed-1:0]                     weight_i,
    input leak_table_t                                          leak_i,
    input recip_t                                               period_recip_i,
    input dom_state_t  [    MaxDomains-1:0]                     dom_state_i,
    input logic                                                 dvfs_active_i,
    input logic        [    MaxDomains-1:0]                     seq_dom_held_i,
    input logic        [    MaxDomains-1:0]                     dom_warn_i,
    input logic        [    MaxDomains-1:0]                     dom_floor_i,
    input logic        [    MaxDomains-1:0]                     seq_peak_thr_i,
    input logic        [    MaxDomains-1:0]                     dom_stretch_i
);

  kpc_pwr_probe_if probe (.clk(clk_i));

  assign probe.rst_n = rst_ni;
  assign probe.tick = tick_i;
  assign probe.glob = glob_i;
  assign probe.part = part_i;
  assign probe.core_map = core_map_i;
  assign probe.plat_pwr_limit = plat_pwr_limit_i;
  assign probe.alloc_avg_valid = alloc_avg_valid_i;
  assign probe.alloc_core_avg = alloc_core_avg_i;
  assign probe.dom_cap = dom_cap_i;
  assign probe.dom_sust_pwr = dom_sust_pwr_i;
  assign probe.core_leak = core_leak_i;
  assign probe.alloc_busy = alloc_busy_i;
  assign probe.alloc_done = alloc_done_i;
  assign probe.part_budget = part_budget_i;
  assign probe.core_budget = core_budget_i;
  assign probe.socket_oversub = socket_oversub_i;
  assign probe.dom_oversub = dom_oversub_i;
  assign probe.map_error = map_error_i;
  assign probe.pi_busy = pi_busy_i;
  assign probe.ratio_valid = ratio_valid_i;
  assign probe.dom_ratio = dom_ratio_i;
  assign probe.part_ratio = part_ratio_i;
  assign probe.guard_cap = guard_cap_i;
  assign probe.pi_part_avg = pi_part_avg_i;
  assign probe.pi_core_budget = pi_core_budget_i;
  assign probe.pi_dom_held = pi_dom_held_i;
  assign probe.pi_peak_thr = pi_peak_thr_i;
  assign probe.est = est_i;
  assign probe.core_est = core_est_i;
  assign probe.win_valid = win_valid_i;
  assign probe.socket_pwr = socket_pwr_i;
  assign probe.est_avg_valid = est_avg_valid_i;
  assign probe.core_avg = core_avg_i;
  assign probe.part_avg = part_avg_i;
  assign probe.evt_valid = evt_valid_i;
  assign probe.evt_delta = evt_delta_i;
  assign probe.est_dom_state = est_dom_state_i;
  assign probe.est_temp = est_temp_i;
  assign probe.weight = weight_i;
  assign probe.leak = leak_i;
  assign probe.period_recip = period_recip_i;
  assign probe.dom_state = dom_state_i;
  assign probe.dvfs_active = dvfs_active_i;
  assign probe.seq_dom_held = seq_dom_held_i;
  assign probe.dom_warn = dom_warn_i;
  assign probe.dom_floor = dom_floor_i;
  assign probe.seq_peak_thr = seq_peak_thr_i;
  assign probe.dom_stretch = dom_stretch_i;

  // Hand the probe to the test classes
  initial kpc_ref_pkg::probe = probe;

endmodule

bind kpc_top kpc_pwr_probe u_pwr_probe (
    .clk_i            (clk_i),
    .rst_ni           (u_alloc.rst_ni),
    .tick_i           (u_alloc.tick_i),
    .glob_i           (u_alloc.glob_i),
    .part_i           (u_alloc.part_i),
    .core_map_i       (u_alloc.core_map_i),
    .plat_pwr_limit_i (u_alloc.plat_pwr_limit_i),
    .alloc_avg_valid_i(u_alloc.avg_valid_i),
    .alloc_core_avg_i (u_alloc.core_avg_i),
    .dom_cap_i        (u_alloc.dom_cap_i),
    .dom_sust_pwr_i   (dom_sust_pwr),
    .core_leak_i      (core_leak),
    .alloc_busy_i     (u_alloc.busy_o),
    .alloc_done_i     (u_alloc.done_o),
    .part_budget_i    (u_alloc.part_budget_o),
    .core_budget_i    (u_alloc.core_budget_o),
    .socket_oversub_i (u_alloc.socket_oversub_o),
    .dom_oversub_i    (u_alloc.dom_oversub_o),
    .map_error_i      (u_alloc.map_error_o),
    .pi_busy_i        (u_pi.busy_o),
    .ratio_valid_i    (u_pi.ratio_valid_o),
    .dom_ratio_i      (u_pi.dom_ratio_o),
    .part_ratio_i     (u_pi.part_ratio_o),
    .guard_cap_i      (u_pi.guard_cap_o),
    .pi_part_avg_i    (u_pi.part_avg_i),
    .pi_core_budget_i (u_pi.core_budget_i),
    .pi_dom_held_i    (u_pi.dom_held_i),
    .pi_peak_thr_i    (u_pi.peak_thr_i),
    .est_i            (u_pwr_est.est_o),
    .core_est_i       (u_pwr_est.core_est_o),
    .win_valid_i      (u_pwr_est.win_valid_o),
    .socket_pwr_i     (u_pwr_est.socket_pwr_o),
    .est_avg_valid_i  (u_pwr_est.avg_valid_o),
    .core_avg_i       (u_pwr_est.core_avg_o),
    .part_avg_i       (u_pwr_est.part_avg_o),
    .evt_valid_i      (u_pwr_est.evt_valid_i),
    .evt_delta_i      (u_pwr_est.evt_delta_i),
    .est_dom_state_i  (u_pwr_est.dom_state_i),
    .est_temp_i       (u_pwr_est.temp_i),
    .weight_i         (u_pwr_est.weight_i),
    .leak_i           (u_pwr_est.leak_i),
    .period_recip_i   (u_pwr_est.period_recip_i),
    .dom_state_i      (u_dvfs_seq.dom_state_o),
    .dvfs_active_i    (u_dvfs_seq.active_o),
    .seq_dom_held_i   (u_dvfs_seq.dom_held_o),
    .dom_warn_i       (u_dvfs_seq.dom_warn_i),
    .dom_floor_i      (u_dvfs_seq.dom_floor_i),
    .seq_peak_thr_i   (u_dvfs_seq.peak_thr_i),
    .dom_stretch_i    (u_dvfs_seq.dom_stretch_i)
);
