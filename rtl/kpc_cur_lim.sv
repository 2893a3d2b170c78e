// Rail current limits

module kpc_cur_lim
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type vr_req_t = kpc_pkg::vr_req_t,
    parameter type vr_rsp_t = kpc_pkg::vr_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_t                           tick_i,
    input  glob_regs_t                      glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0] dom_i,
    input  vcode_t     [Cfg.NumDomains-1:0] boot_vcode_i,
    input  dom_state_t [Cfg.NumDomains-1:0] dom_state_i,
    input  vr_req_t    [Cfg.NumDomains-1:0] vr_req_i,
    input  vr_rsp_t    [Cfg.NumDomains-1:0] vr_rsp_i,
    input  est_rec_t                        est_i,
    input  cur_t                            plat_cur_limit_i,
    output logic       [Cfg.NumDomains-1:0] peak_thr_o,
    output logic       [Cfg.NumDomains-1:0] sust_active_o,
    output pwr_t       [Cfg.NumDomains-1:0] dom_cap_o,
    output pwr_t       [Cfg.NumDomains-1:0] dom_sust_pwr_o,
    output cur_t       [Cfg.NumDomains-1:0] dom_cur_o
);

  localparam int unsigned ND = Cfg.NumDomains;

  cur_t     [ND-1:0] peak_limit;
  cur_t     [ND-1:0] sust_limit;
  pwr_t     [ND-1:0] cap_min;
  pwr_t     [ND-1:0] cap_max;
  vcode_t   [ND-1:0] vcode;
  vcode_t   [ND-1:0] check_vcode;
  logic     [ND-1:0] rail_thr;
  dom_idx_t          next_dom;
  logic              eval_valid;
  dom_idx_t          eval_dom;
  cur_t              eval_cur;
  logic              sock_thr;
  logic              win_valid;
  cur_t     [ND-1:0] win_cur;
  logic              unused_tick;

  // Only the window and bucket strobes are used
  assign unused_tick = tick_i.period;

  for (genvar d = 0; d < ND; d++) begin : g_fields
    assign peak_limit[d] = dom_i[d].peak_limit;
    assign sust_limit[d] = dom_i[d].sust_limit;
    assign cap_min[d]    = dom_i[d].cap_min;
    assign cap_max[d]    = dom_i[d].cap_max;
    assign vcode[d]      = dom_state_i[d].vcode;
  end

  kpc_cur_lim_rail #(
      .Cfg     (Cfg),
      .vr_req_t(vr_req_t),
      .vr_rsp_t(vr_rsp_t)
  ) u_rail (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .est_i           (est_i),
      .peak_limit_i    (peak_limit),
      .vcode_i         (vcode),
      .boot_vcode_i    (boot_vcode_i),
      .vr_req_i        (vr_req_i),
      .vr_rsp_i        (vr_rsp_i),
      .plat_cur_limit_i(plat_cur_limit_i),
      .peak_hyst_i     (glob_i.peak_hyst),
      .thr_o           (rail_thr),
      .check_vcode_o   (check_vcode),
      .next_dom_o      (next_dom),
      .eval_valid_o    (eval_valid),
      .eval_dom_o      (eval_dom),
      .eval_cur_o      (eval_cur)
  );

  kpc_cur_lim_sock #(
      .Cfg(Cfg)
  ) u_sock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .window_i        (tick_i.window),
      .next_dom_i      (next_dom),
      .eval_valid_i    (eval_valid),
      .eval_dom_i      (eval_dom),
      .eval_cur_i      (eval_cur),
      .plat_cur_limit_i(plat_cur_limit_i),
      .peak_hyst_i     (glob_i.peak_hyst),
      .thr_o           (sock_thr),
      .dom_cur_o       (dom_cur_o),
      .win_valid_o     (win_valid),
      .win_cur_o       (win_cur)
  );

  kpc_cur_lim_sust #(
      .Cfg(Cfg)
  ) u_sust (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bucket_i        (tick_i.bucket),
      .cur_valid_i     (win_valid),
      .cur_i           (win_cur),
      .sust_window_i   (glob_i.sust_window),
      .bucket_windows_i(glob_i.bucket_windows),
      .sust_limit_i    (sust_limit),
      .cap_min_i       (cap_min),
      .cap_max_i       (cap_max),
      .vcode_i         (check_vcode),
      .dom_cap_o       (dom_cap_o),
      .dom_sust_pwr_o  (dom_sust_pwr_o),
      .sust_active_o   (sust_active_o)
  );

  // Either check throttles the domain
  assign peak_thr_o = rail_thr | {ND{sock_thr}};

  // Assertions
`ifndef SYNTHESIS
  a_peak_is_or :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_thr_o == (rail_thr | {ND{sock_thr}}));

  a_sock_flag_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sock_thr |-> &peak_thr_o);
`endif

endmodule
