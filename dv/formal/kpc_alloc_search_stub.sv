// Partition search stub for the allocator proof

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
