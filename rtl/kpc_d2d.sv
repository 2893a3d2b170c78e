// Die-to-die budget exchange

module kpc_d2d
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type tx_req_t = kpc_pkg::d2d_tx_req_t,
    parameter type tx_rsp_t = kpc_pkg::d2d_tx_rsp_t,
    parameter type rx_t = kpc_pkg::d2d_rx_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  tick_t       tick_i,
    input  glob_regs_t  glob_i,
    input  d2d_regs_t   regs_i,
    input  pwr_t        plat_pwr_limit_i,
    // Allocator
    output pwr_t        die_limit_o,
    output logic        cut_o,
    input  logic        alloc_busy_i,
    input  logic        alloc_done_i,
    input  logic        cut_done_i,
    input  pwr_t        claim_guar_i,
    input  pwr_t        claim_total_i,
    // Sideband
    output tx_req_t     tx_req_o,
    input  tx_rsp_t     tx_rsp_i,
    input  rx_t         rx_i,
    // Status and events
    output d2d_status_t status_o,
    output d2d_evt_t    evt_o
);

  // Standalone until the exchange logic is in
  assign die_limit_o = '1;
  assign cut_o       = 1'b0;
  assign tx_req_o    = '0;
  assign status_o    = '0;
  assign evt_o       = '0;

  logic unused;
  assign unused = ^{clk_i, rst_ni, tick_i, glob_i, regs_i, plat_pwr_limit_i, alloc_busy_i,
      alloc_done_i, cut_done_i, claim_guar_i, claim_total_i, tx_rsp_i, rx_i, Cfg.NumCores};

endmodule
