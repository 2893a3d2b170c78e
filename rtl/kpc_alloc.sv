// Budget allocator

module kpc_alloc
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tick_t                             tick_i,
    input  glob_regs_t                        glob_i,
    input  part_regs_t [  Cfg.NumParts-1:0]   part_i,
    input  part_idx_t  [  Cfg.NumCores-1:0]   core_map_i,
    input  pwr_t                              plat_pwr_limit_i,
    input  logic                              avg_valid_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0]   core_avg_i,
    input  pwr_t       [Cfg.NumDomains-1:0]   dom_cap_i,
    output logic                              busy_o,
    output logic                              done_o,
    output pwr_t       [  Cfg.NumParts-1:0]   part_budget_o,
    output pwr_core_t  [  Cfg.NumCores-1:0]   core_budget_o,
    output logic                              socket_oversub_o,
    output logic       [Cfg.NumDomains-1:0]   dom_oversub_o,
    output logic                              map_error_o
);

  assign busy_o = '0;
  assign done_o = '0;
  assign part_budget_o = '0;
  assign core_budget_o = '0;
  assign socket_oversub_o = '0;
  assign dom_oversub_o = '0;
  assign map_error_o = '0;

endmodule
