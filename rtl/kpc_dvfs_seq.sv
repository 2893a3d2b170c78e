// Voltage and frequency sequencer

module kpc_dvfs_seq
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type vr_req_t = kpc_pkg::vr_req_t,
    parameter type vr_rsp_t = kpc_pkg::vr_rsp_t,
    parameter type cg_req_t = kpc_pkg::cg_req_t,
    parameter type cg_rsp_t = kpc_pkg::cg_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tick_t                             tick_i,
    input  glob_regs_t                        glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0]   dom_i,
    input  vf_table_t                         vf_min_i,
    input  logic                              ratio_valid_i,
    input  ratio_t     [Cfg.NumDomains-1:0]   dom_ratio_i,
    input  logic       [Cfg.NumDomains-1:0]   dom_warn_i,
    input  logic       [Cfg.NumDomains-1:0]   dom_floor_i,
    input  logic       [Cfg.NumDomains-1:0]   dom_stretch_i,
    input  logic       [Cfg.NumDomains-1:0]   peak_thr_i,
    input  vr_rsp_t    [Cfg.NumDomains-1:0]   vr_rsp_i,
    input  cg_rsp_t    [Cfg.NumDomains-1:0]   cg_rsp_i,
    output vr_req_t    [Cfg.NumDomains-1:0]   vr_req_o,
    output cg_req_t    [Cfg.NumDomains-1:0]   cg_req_o,
    output dom_state_t [Cfg.NumDomains-1:0]   dom_state_o,
    output logic       [Cfg.NumDomains-1:0]   dom_held_o,
    output logic       [Cfg.NumDomains-1:0]   timeout_o,
    output logic                              active_o
);

  assign vr_req_o = '0;
  assign cg_req_o = '0;
  assign dom_state_o = '0;
  assign dom_held_o = '0;
  assign timeout_o = '0;
  assign active_o = '0;

endmodule
