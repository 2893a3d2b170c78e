// Power estimation

module kpc_pwr_est
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  tick_t                                            tick_i,
    input  recip_t                                           period_recip_i,
    input  glob_regs_t                                       glob_i,
    input  part_idx_t  [  Cfg.NumCores-1:0]                  core_map_i,
    input  weight_t    [ Cfg.NumEvents-1:0]                  weight_i,
    input  leak_table_t                                      leak_i,
    input  dom_state_t [Cfg.NumDomains-1:0]                  dom_state_i,
    input  temp_t      [Cfg.NumSensors-1:0]                  temp_i,
    input  logic       [  Cfg.NumCores-1:0]                  evt_valid_i,
    input  delta_t     [  Cfg.NumCores-1:0][Cfg.NumEvents-1:0] evt_delta_i,
    // Per-estimate record
    output est_rec_t                                         est_o,
    output pwr_core_t  [  Cfg.NumCores-1:0]                  core_est_o,
    output logic       [  Cfg.NumCores-1:0]                  idle_o,
    output logic       [  Cfg.NumCores-1:0]                  overrun_o,
    // Window sums
    output logic                                             win_valid_o,
    output pwr_t       [  Cfg.NumParts-1:0]                  part_pwr_o,
    output pwr_t       [Cfg.NumDomains-1:0]                  dom_pwr_o,
    output pwr_t                                             socket_pwr_o,
    // Period averages
    output logic                                             avg_valid_o,
    output pwr_core_t  [  Cfg.NumCores-1:0]                  core_avg_o,
    output pwr_t       [  Cfg.NumParts-1:0]                  part_avg_o
);

  assign est_o = '0;
  assign core_est_o = '0;
  assign idle_o = '0;
  assign overrun_o = '0;
  assign win_valid_o = '0;
  assign part_pwr_o = '0;
  assign dom_pwr_o = '0;
  assign socket_pwr_o = '0;
  assign avg_valid_o = '0;
  assign core_avg_o = '0;
  assign part_avg_o = '0;

endmodule
