// Kaimai-PCC layout top

module kpc_top_pnr
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = '{
        NumCores: 2,
        NumDomains: 1,
        CoresPerDomain: 2,
        NumParts: 1,
        NumEvents: 1,
        NumTaps: 63,
        NumSensors: 2,
        BootRatio: 20,
        WindowCycles: 400,
        PeriodWindows: 100,
        BucketWindows: 1000,
        DispatchReset: 15,
        RingDepth: 64
    }
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  core_in_t      [  Cfg.NumCores-1:0] core_i,
    output core_out_t     [  Cfg.NumCores-1:0] core_o,
    output vr_req_t       [Cfg.NumDomains-1:0] vr_req_o,
    input  vr_rsp_t       [Cfg.NumDomains-1:0] vr_rsp_i,
    output cg_req_t       [Cfg.NumDomains-1:0] cg_req_o,
    input  cg_rsp_t       [Cfg.NumDomains-1:0] cg_rsp_i,
    input  temp_t         [Cfg.NumSensors-1:0] sensor_i,
    input  logic                               prochot_ni,
    input  pwr_t                               plat_pwr_limit_i,
    input  cur_t                               plat_cur_limit_i,
    input  axi_lite_req_t                      axi_req_i,
    output axi_lite_rsp_t                      axi_rsp_o,
    output logic                               irq_o,
    output d2d_tx_req_t                        d2d_tx_req_o,
    input  d2d_tx_rsp_t                        d2d_tx_rsp_i,
    input  d2d_rx_t                            d2d_rx_i
);

  kpc_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_i          (core_i),
      .core_o          (core_o),
      .vr_req_o        (vr_req_o),
      .vr_rsp_i        (vr_rsp_i),
      .cg_req_o        (cg_req_o),
      .cg_rsp_i        (cg_rsp_i),
      .sensor_i        (sensor_i),
      .prochot_ni      (prochot_ni),
      .plat_pwr_limit_i(plat_pwr_limit_i),
      .plat_cur_limit_i(plat_cur_limit_i),
      .axi_req_i       (axi_req_i),
      .axi_rsp_o       (axi_rsp_o),
      .irq_o           (irq_o),
      .d2d_tx_req_o    (d2d_tx_req_o),
      .d2d_tx_rsp_i    (d2d_tx_rsp_i),
      .d2d_rx_i        (d2d_rx_i)
  );

endmodule
