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
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Register port
    input  axi_req_t                            axi_req_i,
    output axi_rsp_t                            axi_rsp_o,
    // Timebase
    output tick_t                               tick_o,
    output recip_t                              period_recip_o,
    // Register values
    output glob_regs_t                          glob_o,
    output dom_regs_t    [Cfg.NumDomains-1:0]   dom_o,
    output part_regs_t   [  Cfg.NumParts-1:0]   part_o,
    output sensor_regs_t [Cfg.NumSensors-1:0]   sensor_o,
    output part_idx_t    [  Cfg.NumCores-1:0]   core_map_o,
    output weight_t      [ Cfg.NumEvents-1:0]   weight_o,
    output leak_table_t                         leak_o,
    output vf_table_t                           vf_min_o,
    output baseline_t    [Cfg.NumDomains-1:0]   baseline_o,
    // Telemetry access
    output irq_vec_t                            irq_clear_o,
    output cnt_req_t                            cnt_req_o,
    input  cnt_rsp_t                            cnt_rsp_i,
    input  energy_t      [  Cfg.NumParts-1:0]   energy_i,
    input  irq_vec_t                            irq_status_i,
    // Sequencer status
    input  dom_state_t   [Cfg.NumDomains-1:0]   dom_state_i,
    input  logic                                dvfs_active_i,
    input  logic         [Cfg.NumDomains-1:0]   timeout_i,
    // Allocator status
    input  logic                                alloc_busy_i,
    input  pwr_t         [  Cfg.NumParts-1:0]   part_budget_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0]   core_budget_i,
    input  logic                                socket_oversub_i,
    input  logic         [Cfg.NumDomains-1:0]   dom_oversub_i,
    // PI status
    input  logic                                pi_busy_i,
    input  ratio_t       [  Cfg.NumParts-1:0]   part_ratio_i,
    input  ratio_t       [Cfg.NumDomains-1:0]   dom_ratio_i,
    input  disp_t        [  Cfg.NumCores-1:0]   guard_cap_i,
    // Estimation status
    input  pwr_t         [  Cfg.NumParts-1:0]   part_avg_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0]   core_est_i,
    input  pwr_t                                socket_pwr_i,
    input  logic         [  Cfg.NumCores-1:0]   overrun_i,
    // Current limit status
    input  logic         [Cfg.NumDomains-1:0]   peak_thr_i,
    input  logic         [Cfg.NumDomains-1:0]   sust_active_i,
    input  pwr_t         [Cfg.NumDomains-1:0]   dom_cap_i,
    input  cur_t         [Cfg.NumDomains-1:0]   dom_cur_i,
    // Thermal status
    input  logic         [Cfg.NumSensors-1:0]   warn_i,
    input  logic         [Cfg.NumSensors-1:0]   trip_i,
    input  logic         [Cfg.NumSensors-1:0]   fault_i,
    input  logic                                prochot_i,
    // Droop status
    input  logic         [Cfg.NumDomains-1:0]   dom_stretch_i
);

  assign axi_rsp_o = '0;
  assign tick_o = '0;
  assign period_recip_o = '0;
  assign glob_o = '0;
  assign dom_o = '0;
  assign part_o = '0;
  assign sensor_o = '0;
  assign core_map_o = '0;
  assign weight_o = '0;
  assign leak_o = '0;
  assign vf_min_o = '0;
  assign baseline_o = '0;
  assign irq_clear_o = '0;
  assign cnt_req_o = '0;

endmodule
