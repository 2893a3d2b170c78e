// Domain stage stub for the allocator proof

(* blackbox *)
module kpc_alloc_dom
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  pwr_core_t [  Cfg.NumCores-1:0] guar_i,
    input  pwr_core_t [  Cfg.NumCores-1:0] surplus_i,
    input  pwr_t      [Cfg.NumDomains-1:0] cap_i,
    input  pwr_t      [Cfg.NumDomains-1:0] sust_i,
    output logic                           done_o,
    output pwr_core_t [  Cfg.NumCores-1:0] budget_o,
    output logic      [Cfg.NumDomains-1:0] oversub_o
);
endmodule
