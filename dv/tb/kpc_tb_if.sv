// Testbench pin interface

interface kpc_tb_if
  import kpc_pkg::*;
(
    input logic clk
);

  logic                                   rst_n;
  core_in_t      [   MaxCores-1:0]        core_in;
  core_out_t     [   MaxCores-1:0]        core_out;
  vr_req_t       [ MaxDomains-1:0]        vr_req;
  vr_rsp_t       [ MaxDomains-1:0]        vr_rsp;
  cg_req_t       [ MaxDomains-1:0]        cg_req;
  cg_rsp_t       [ MaxDomains-1:0]        cg_rsp;
  temp_t         [            31:0]       sensor;
  logic                                   prochot_n;
  pwr_t                                   plat_pwr_limit;
  cur_t                                   plat_cur_limit;
  axi_lite_req_t                          axi_req;
  axi_lite_rsp_t                          axi_rsp;
  logic                                   irq;
  d2d_tx_req_t                            d2d_tx_req;
  d2d_tx_rsp_t                            d2d_tx_rsp;
  d2d_rx_t                                d2d_rx;

  // Cycle count, advanced at every rising edge
  longint unsigned                        cycle;

endinterface
