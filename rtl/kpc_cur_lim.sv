// Rail current limits

module kpc_cur_lim
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tick_t                             tick_i,
    input  glob_regs_t                        glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0]   dom_i,
    input  dom_state_t [Cfg.NumDomains-1:0]   dom_state_i,
    input  est_rec_t                          est_i,
    input  cur_t                              plat_cur_limit_i,
    output logic       [Cfg.NumDomains-1:0]   peak_thr_o,
    output logic       [Cfg.NumDomains-1:0]   sust_active_o,
    output pwr_t       [Cfg.NumDomains-1:0]   dom_cap_o,
    output cur_t       [Cfg.NumDomains-1:0]   dom_cur_o
);

  assign peak_thr_o = '0;
  assign sust_active_o = '0;
  assign dom_cap_o = '0;
  assign dom_cur_o = '0;

endmodule
