// Power-path probe signals

interface kpc_pwr_probe_if
  import kpc_pkg::*;
(
    input logic clk
);

  logic                                                 rst_n;
  tick_t                                                tick;
  glob_regs_t                                           glob;

  // Allocator
  part_regs_t  [      MaxParts-1:0]                     part;
  part_idx_t   [      MaxCores-1:0]                     core_map;
  pwr_t                                                 plat_pwr_limit;
  logic                                                 alloc_avg_valid;
  pwr_core_t   [      MaxCores-1:0]                     alloc_core_avg;
  pwr_t        [    MaxDomains-1:0]                     dom_cap;
  pwr_t        [    MaxDomains-1:0]                     dom_sust_pwr;
  pwr_core_t   [      MaxCores-1:0]                     core_leak;
  logic                                                 alloc_busy;
  logic                                                 alloc_done;
  pwr_t        [      MaxParts-1:0]                     part_budget;
  pwr_core_t   [      MaxCores-1:0]                     core_budget;
  logic                                                 socket_oversub;
  logic        [    MaxDomains-1:0]                     dom_oversub;
  logic                                                 map_error;

  // PI loops
  logic                                                 pi_busy;
  logic                                                 ratio_valid;
  ratio_t      [    MaxDomains-1:0]                     dom_ratio;
  ratio_t      [      MaxParts-1:0]                     part_ratio;
  disp_t       [      MaxCores-1:0]                     guard_cap;
  pwr_t        [      MaxParts-1:0]                     pi_part_avg;
  pwr_core_t   [      MaxCores-1:0]                     pi_core_budget;
  logic        [    MaxDomains-1:0]                     pi_dom_held;
  logic        [    MaxDomains-1:0]                     pi_peak_thr;

  // Estimator
  est_rec_t                                             est;
  pwr_core_t   [      MaxCores-1:0]                     core_est;
  logic                                                 win_valid;
  pwr_t                                                 socket_pwr;
  logic                                                 est_avg_valid;
  pwr_core_t   [      MaxCores-1:0]                     core_avg;
  pwr_t        [      MaxParts-1:0]                     part_avg;
  logic        [      MaxCores-1:0]                     evt_valid;
  delta_t      [      MaxCores-1:0][NumEventsFixed-1:0] evt_delta;
  dom_state_t  [    MaxDomains-1:0]                     est_dom_state;
  temp_t       [      MaxCores-1:0]                     est_temp;
  weight_t     [NumEventsFixed-1:0]                     weight;
  leak_table_t                                          leak;
  recip_t                                               period_recip;

  // Sequencer
  dom_state_t  [    MaxDomains-1:0]                     dom_state;
  logic                                                 dvfs_active;
  logic        [    MaxDomains-1:0]                     seq_dom_held;
  logic        [    MaxDomains-1:0]                     dom_warn;
  logic        [    MaxDomains-1:0]                     dom_floor;
  logic        [    MaxDomains-1:0]                     seq_peak_thr;
  logic        [    MaxDomains-1:0]                     dom_stretch;

endinterface
