// Dispatch ramp limiter

module kpc_ramp_lim
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  glob_regs_t                        glob_i,
    input  disp_t      [  Cfg.NumCores-1:0]   droop_lim_i,
    input  logic       [Cfg.NumDomains-1:0]   peak_thr_i,
    input  disp_t      [  Cfg.NumCores-1:0]   guard_cap_i,
    input  logic       [  Cfg.NumCores-1:0]   idle_i,
    output disp_t      [  Cfg.NumCores-1:0]   dispatch_o
);

  assign dispatch_o = '0;

endmodule
