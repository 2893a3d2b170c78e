// Droop detector front end

module kpc_droop_fe
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     en_i,
    input  logic [Cfg.NumTaps-1:0]   code_i,
    input  droop_thr_t               thr_i,
    output level_t                   level_o
);

  assign level_o = '0;

endmodule
