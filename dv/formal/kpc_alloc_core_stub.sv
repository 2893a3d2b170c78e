// Core stage stub for the allocator proof

(* blackbox *)
module kpc_alloc_core
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  pwr_core_t   [Cfg.NumCores-1:0] claim_i,
    input  logic                           claims_ready_i,
    input  logic                           start_i,
    input  part_idx_t   [Cfg.NumCores-1:0] core_map_i,
    input  logic        [Cfg.NumCores-1:0] member_i,
    input  pwr_t        [Cfg.NumParts-1:0] budget_i,
    input  pwr_t        [Cfg.NumParts-1:0] floor_i,
    output logic                           done_o,
    output pwr_core_t   [Cfg.NumCores-1:0] guar_o,
    output pwr_core_t   [Cfg.NumCores-1:0] surplus_o,
    output eng_weight_t                    mul_a_o,
    output pwr_t                           mul_b_o,
    input  mul_prod_t                      mul_p_i
);
endmodule
