// Partition search stub for the allocator proof

(* blackbox *)
module kpc_alloc_search
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  pwr_t                            budget_i,
    input  shift_t                          shift_i,
    input  pwr_t         [Cfg.NumParts-1:0] claim_i,
    input  part_weight_t [Cfg.NumParts-1:0] weight_i,
    input  logic                            floor_i,
    input  shift_t                          claim_shift_i,
    output logic                            done_o,
    output logic                            fit_o,
    output logic                            grant_valid_o,
    output part_idx_t                       grant_idx_o,
    output pwr_t                            grant_o,
    output pwr_t                            remain_o,
    output eng_weight_t                     mul_a_o,
    output pwr_t                            mul_b_o,
    input  mul_prod_t                       mul_p_i
);
endmodule
