// Energy, residency and interrupts

module kpc_telem
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type cnt_req_t = kpc_pkg::cnt_req_t,
    parameter type cnt_rsp_t = kpc_pkg::cnt_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_t                           tick_i,
    input  glob_regs_t                      glob_i,
    input  logic                            win_valid_i,
    input  pwr_t     [  Cfg.NumParts-1:0]   part_pwr_i,
    input  level_t   [  Cfg.NumCores-1:0]   stretch_i,
    input  disp_t    [  Cfg.NumCores-1:0]   dispatch_i,
    input  logic     [  Cfg.NumCores-1:0]   droop_evt_i,
    input  logic     [Cfg.NumDomains-1:0]   dom_therm_i,
    input  logic     [Cfg.NumDomains-1:0]   peak_thr_i,
    input  irq_vec_t                        irq_cause_i,
    input  irq_vec_t                        irq_clear_i,
    input  cnt_req_t                        cnt_req_i,
    output cnt_rsp_t                        cnt_rsp_o,
    output energy_t  [  Cfg.NumParts-1:0]   energy_o,
    output irq_vec_t                        irq_status_o,
    output logic                            irq_o
);

  assign cnt_rsp_o = '0;
  assign energy_o = '0;
  assign irq_status_o = '0;
  assign irq_o = '0;

endmodule
