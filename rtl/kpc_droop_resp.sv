// Droop response

module kpc_droop_resp
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  glob_regs_t                          glob_i,
    input  dom_regs_t    [Cfg.NumDomains-1:0]   dom_i,
    input  baseline_t    [Cfg.NumDomains-1:0]   baseline_i,
    input  dom_state_t   [Cfg.NumDomains-1:0]   dom_state_i,
    input  level_t       [  Cfg.NumCores-1:0]   req_level_i,
    output droop_thr_t   [Cfg.NumDomains-1:0]   thr_o,
    output level_t       [  Cfg.NumCores-1:0]   stretch_o,
    output disp_t        [  Cfg.NumCores-1:0]   droop_lim_o,
    output logic         [Cfg.NumDomains-1:0]   dom_stretch_o,
    output logic         [  Cfg.NumCores-1:0]   droop_evt_o
);

  assign thr_o = '0;
  assign stretch_o = '0;
  assign droop_lim_o = '0;
  assign dom_stretch_o = '0;
  assign droop_evt_o = '0;

endmodule
