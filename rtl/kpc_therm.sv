// Thermal screening and trip

module kpc_therm
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  tick_t                               tick_i,
    input  glob_regs_t                          glob_i,
    input  sensor_regs_t [Cfg.NumSensors-1:0]   sensor_regs_i,
    input  temp_t        [Cfg.NumSensors-1:0]   sensor_i,
    input  logic                                prochot_ni,
    input  pwr_core_t    [  Cfg.NumCores-1:0]   core_est_i,
    output temp_t        [Cfg.NumSensors-1:0]   temp_o,
    output logic         [Cfg.NumSensors-1:0]   warn_o,
    output logic         [Cfg.NumSensors-1:0]   trip_o,
    output logic         [Cfg.NumSensors-1:0]   fault_o,
    output logic                                prochot_o,
    output logic         [Cfg.NumDomains-1:0]   dom_warn_o,
    output logic         [Cfg.NumDomains-1:0]   dom_floor_o
);

  assign temp_o = '0;
  assign warn_o = '0;
  assign trip_o = '0;
  assign fault_o = '0;
  assign prochot_o = '0;
  assign dom_warn_o = '0;
  assign dom_floor_o = '0;

endmodule
