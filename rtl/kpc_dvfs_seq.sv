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
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_t                           tick_i,
    input  glob_regs_t                      glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0] dom_i,
    input  vf_table_t                       vf_min_i,
    input  logic                            ratio_valid_i,
    input  ratio_t     [Cfg.NumDomains-1:0] dom_ratio_i,
    input  logic       [Cfg.NumDomains-1:0] dom_warn_i,
    input  logic       [Cfg.NumDomains-1:0] dom_floor_i,
    input  logic       [Cfg.NumDomains-1:0] dom_stretch_i,
    input  logic       [Cfg.NumDomains-1:0] peak_thr_i,
    input  vr_rsp_t    [Cfg.NumDomains-1:0] vr_rsp_i,
    input  cg_rsp_t    [Cfg.NumDomains-1:0] cg_rsp_i,
    output vr_req_t    [Cfg.NumDomains-1:0] vr_req_o,
    output cg_req_t    [Cfg.NumDomains-1:0] cg_req_o,
    output dom_state_t [Cfg.NumDomains-1:0] dom_state_o,
    output logic       [Cfg.NumDomains-1:0] dom_held_o,
    output logic       [Cfg.NumDomains-1:0] timeout_o,
    output logic                            active_o
);

  localparam int unsigned ND = Cfg.NumDomains;

  logic active_q;
  logic active_next;
  logic raise_q;
  logic start;
  logic switch_table;
  logic launch_en;
  logic [ND-1:0] dom_idle;
  logic [ND-1:0] dom_ready;
  vf_table_t vf_act_q;
  logic unused_tick;

  // Only the period strobe is used
  assign unused_tick = tick_i.window ^ tick_i.bucket;

  // Follow the enable, leave only when every domain is idle
  assign active_next = glob_i.dvfs_en || (active_q && !(&dom_idle));

  // Switch to the programmed table once every rail covers it
  assign start = glob_i.dvfs_en && !active_q;
  assign switch_table = glob_i.dvfs_en && (start || raise_q) && (&dom_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      raise_q  <= 1'b0;
      vf_act_q <= '0;
    end else begin
      active_q <= active_next;
      if (switch_table) begin
        raise_q  <= 1'b0;
        vf_act_q <= vf_min_i;
      end else if (start) begin
        raise_q <= 1'b1;
      end else if (!active_next) begin
        raise_q <= 1'b0;
      end
    end
  end

  assign launch_en = active_q && glob_i.dvfs_en;
  assign active_o  = active_q && !raise_q;

  for (genvar d = 0; d < ND; d++) begin : g_dom
    kpc_dvfs_fsm #(
        .Cfg     (Cfg),
        .vr_req_t(vr_req_t),
        .cg_req_t(cg_req_t)
    ) u_fsm (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .launch_en_i  (launch_en),
        .period_i     (tick_i.period),
        .vf_min_i     (vf_act_q),
        .vf_prog_i    (vf_min_i),
        .raise_i      (raise_q),
        .vf_guard_i   (glob_i.vf_guard),
        .hs_timeout_i (glob_i.hs_timeout),
        .therm_ceil_i (dom_i[d].therm_ceil),
        .therm_floor_i(dom_i[d].therm_floor),
        .ratio_valid_i(ratio_valid_i),
        .pi_ratio_i   (dom_ratio_i[d]),
        .warn_i       (dom_warn_i[d]),
        .floor_i      (dom_floor_i[d]),
        .stretch_i    (dom_stretch_i[d]),
        .peak_i       (peak_thr_i[d]),
        .ack_i        (vr_rsp_i[d].ack),
        .lock_i       (cg_rsp_i[d].lock),
        .vr_req_o     (vr_req_o[d]),
        .cg_req_o     (cg_req_o[d]),
        .state_o      (dom_state_o[d]),
        .held_o       (dom_held_o[d]),
        .timeout_o    (timeout_o[d]),
        .idle_o       (dom_idle[d]),
        .ready_o      (dom_ready[d])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  a_active_leaves_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(active_q) |-> $past(&dom_idle))
  else $error("kpc_dvfs_seq: disabled with a handshake open");

  // Skip the first cycle after reset, because the enable was seen in reset
  a_active_follows_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      glob_i.dvfs_en && rst_ni
  ) |-> active_q)
  else $error("kpc_dvfs_seq: enable not followed");

  a_table_only_at_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !switch_table |=> $stable(vf_act_q))
  else $error("kpc_dvfs_seq: active table changed outside a switch");

  a_status_after_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(active_o) |-> $past(switch_table))
  else $error("kpc_dvfs_seq: active status rose without a table switch");

  a_prog_held_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      active_o || glob_i.dvfs_en
  ) |-> $stable(
      vf_min_i
  ))
  else $error("kpc_dvfs_seq: programmed table written while enabled or active");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
