// PI loops and frequency map

module kpc_pi
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tick_t                             tick_i,
    input  glob_regs_t                        glob_i,
    input  part_idx_t  [  Cfg.NumCores-1:0]   core_map_i,
    input  logic                              alloc_done_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0]   core_budget_i,
    input  pwr_t       [  Cfg.NumParts-1:0]   part_avg_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0]   core_est_i,
    input  logic       [Cfg.NumDomains-1:0]   dom_held_i,
    input  logic       [Cfg.NumDomains-1:0]   peak_thr_i,
    output logic                              busy_o,
    output logic                              ratio_valid_o,
    output ratio_t     [Cfg.NumDomains-1:0]   dom_ratio_o,
    output ratio_t     [  Cfg.NumParts-1:0]   part_ratio_o,
    output disp_t      [  Cfg.NumCores-1:0]   guard_cap_o
);

  assign busy_o = '0;
  assign ratio_valid_o = '0;
  assign dom_ratio_o = '0;
  assign part_ratio_o = '0;
  assign guard_cap_o = '0;

endmodule
