// Allocator stage stubs for the composition proof

(* blackbox *)
module kpc_alloc_search
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          start_i,
    input  pwr_t                          budget_i,
    input  logic [             4:0]       shift_i,
    input  pwr_t [Cfg.NumParts-1:0]       claim_i,
    input  logic [Cfg.NumParts-1:0][15:0] weight_i,
    output logic                          done_o,
    output logic                          fit_o,
    output pwr_t [Cfg.NumParts-1:0]       grant_o,
    output pwr_t                          remain_o
);
endmodule

(* blackbox *)
module kpc_alloc_core
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  pwr_core_t [Cfg.NumCores-1:0] claim_i,
    input  logic                         claims_ready_i,
    input  logic                         start_i,
    input  part_idx_t [Cfg.NumCores-1:0] core_map_i,
    input  logic      [Cfg.NumCores-1:0] member_i,
    input  pwr_t      [Cfg.NumParts-1:0] budget_i,
    input  pwr_t      [Cfg.NumParts-1:0] floor_i,
    output logic                         done_o,
    output pwr_core_t [Cfg.NumCores-1:0] guar_o,
    output pwr_core_t [Cfg.NumCores-1:0] surplus_o
);
endmodule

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
    output logic                           done_o,
    output pwr_core_t [  Cfg.NumCores-1:0] budget_o,
    output logic      [Cfg.NumDomains-1:0] oversub_o
);
endmodule
