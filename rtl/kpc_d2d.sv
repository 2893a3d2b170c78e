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

  logic     live_q;
  logic     link;
  logic     link_q;
  logic     link_rise;
  logic     link_fall;
  logic     is_pri;
  logic     is_sec;
  logic     active;
  logic     active_q;
  pwr_t     socket;
  pwr_t     socket_q;
  logic     socket_change;
  logic     report_rx;
  logic     grant_rx;
  logic     sent;
  logic     cut_ok;

  // Primary side
  pwr_t     pri_limit;
  logic     pri_cut;
  logic     grant_valid;
  d2d_msg_t grant_msg;
  logic     pri_peer_valid;
  logic     pri_outstanding;
  logic     pri_oversub;
  d2d_tag_t pri_tag;
  pwr_t     pri_reservation;
  pwr_t     pri_holding;
  pwr_t     pri_grant;
  pwr_t     pri_peer_guar;
  pwr_t     pri_peer_demand;
  logic     pri_grant_sent;
  logic     pri_resend;
  logic     pri_silent;
  logic     pri_oversub_evt;

  // Secondary side
  pwr_t     sec_limit;
  logic     sec_cut;
  logic     report_valid;
  d2d_msg_t report_msg;
  d2d_tag_t sec_tag;
  pwr_t     sec_grant;
  pwr_t     sec_holding;

  assign is_pri = (regs_i.role == RolePrimary);
  assign is_sec = (regs_i.role == RoleSecondary);
  assign active = is_pri || is_sec;

  // Treat the first cycle after reset as reset, and the link as down in both
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      link_q   <= 1'b0;
      active_q <= 1'b0;
      socket_q <= '0;
    end else begin
      live_q   <= 1'b1;
      link_q   <= link;
      active_q <= active;
      socket_q <= socket;
    end
  end

  assign link = live_q && rx_i.link_up;
  assign link_rise = link && !link_q;
  assign link_fall = link_q && !link;

  // S, the lesser of the socket-limit register and the platform limit
  assign socket = (glob_i.socket_limit < plat_pwr_limit_i) ? glob_i.socket_limit : plat_pwr_limit_i;
  assign socket_change = socket != socket_q;

  // Take only the kind this role expects
  assign report_rx = link && rx_i.valid && (rx_i.msg.kind == MsgReport) && is_pri;
  assign grant_rx = link && rx_i.valid && (rx_i.msg.kind == MsgGrant) && is_sec;

  // Cut start conditions, shared by both roles
  kpc_d2d_cut u_cut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .period_i        (tick_i.period),
      .cap_en_i        (glob_i.cap_en),
      .window_cycles_i (glob_i.window_cycles),
      .period_windows_i(glob_i.period_windows),
      .alloc_busy_i    (alloc_busy_i),
      .alloc_done_i    (alloc_done_i),
      .ok_o            (cut_ok)
  );

  kpc_d2d_pri u_pri (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (is_pri),
      .link_i         (link),
      .link_fall_i    (link_fall),
      .regs_i         (regs_i),
      .socket_pre_i   (socket),
      .socket_i       (socket_q),
      .socket_change_i(socket_change),
      .boundary_i     (tick_i.period && glob_i.cap_en),
      .cut_ok_i       (cut_ok),
      .alloc_done_i   (alloc_done_i),
      .cut_done_i     (cut_done_i),
      .claim_guar_i   (claim_guar_i),
      .claim_total_i  (claim_total_i),
      .die_limit_o    (pri_limit),
      .cut_o          (pri_cut),
      .report_i       (report_rx),
      .report_msg_i   (rx_i.msg),
      .grant_sent_i   (sent && is_pri),
      .grant_valid_o  (grant_valid),
      .grant_msg_o    (grant_msg),
      .peer_valid_o   (pri_peer_valid),
      .outstanding_o  (pri_outstanding),
      .oversub_o      (pri_oversub),
      .grant_tag_o    (pri_tag),
      .reservation_o  (pri_reservation),
      .holding_o      (pri_holding),
      .grant_o        (pri_grant),
      .peer_guar_o    (pri_peer_guar),
      .peer_demand_o  (pri_peer_demand),
      .grant_sent_o   (pri_grant_sent),
      .resend_o       (pri_resend),
      .silent_o       (pri_silent),
      .oversub_evt_o  (pri_oversub_evt)
  );

  kpc_d2d_sec u_sec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (is_sec),
      .link_i         (link),
      .link_rise_i    (link_rise),
      .period_i       (tick_i.period),
      .cap_en_i       (glob_i.cap_en),
      .uncapped_draw_i(regs_i.uncapped_draw),
      .alloc_busy_i   (alloc_busy_i),
      .cut_ok_i       (cut_ok),
      .alloc_done_i   (alloc_done_i),
      .cut_done_i     (cut_done_i),
      .claim_guar_i   (claim_guar_i),
      .claim_total_i  (claim_total_i),
      .die_limit_o    (sec_limit),
      .cut_o          (sec_cut),
      .grant_i        (grant_rx),
      .grant_value_i  (rx_i.msg.value),
      .grant_tag_i    (rx_i.msg.tag),
      .report_sent_i  (sent && is_sec),
      .report_valid_o (report_valid),
      .report_msg_o   (report_msg),
      .grant_tag_o    (sec_tag),
      .grant_o        (sec_grant),
      .holding_o      (sec_holding)
  );

  // Allocator limit, all ones when standalone
  always_comb begin
    unique case (regs_i.role)
      RolePrimary:   die_limit_o = pri_limit;
      RoleSecondary: die_limit_o = sec_limit;
      default:       die_limit_o = '1;
    endcase
  end

  assign cut_o = (is_pri && pri_cut) || (is_sec && sec_cut);

  // Transmit port, valid only with the link up
  always_comb begin
    tx_req_o = '0;
    if (is_pri) begin
      tx_req_o.valid = link && grant_valid;
      tx_req_o.msg   = grant_msg;
    end else if (is_sec) begin
      tx_req_o.valid = link && report_valid;
      tx_req_o.msg   = report_msg;
    end
  end

  assign sent = tx_req_o.valid && tx_rsp_i.ready;

  // Status of the role in force
  always_comb begin
    status_o         = '0;
    status_o.role    = regs_i.role;
    status_o.link_up = link;
    if (is_pri) begin
      status_o.peer_valid        = pri_peer_valid;
      status_o.grant_outstanding = pri_outstanding;
      status_o.oversub           = pri_oversub;
      status_o.grant_tag         = pri_tag;
      status_o.reservation       = pri_reservation;
      status_o.holding           = pri_holding;
      status_o.grant             = pri_grant;
      status_o.peer_guar         = pri_peer_guar;
      status_o.peer_demand       = pri_peer_demand;
    end else if (is_sec) begin
      status_o.grant_tag = sec_tag;
      status_o.holding   = sec_holding;
      status_o.grant     = sec_grant;
    end
  end

  // Events, link_lost on a fall while the role was active
  always_comb begin
    evt_o           = '0;
    evt_o.link_down = active && !link;
    evt_o.link_lost = active_q && link_fall;
    if (is_pri) begin
      evt_o.grant_sent = pri_grant_sent;
      evt_o.resend     = pri_resend;
      evt_o.report_rx  = report_rx;
      evt_o.silent     = pri_silent;
      evt_o.oversub    = pri_oversub_evt;
    end
  end

  logic unused;
  assign unused = ^{Cfg.NumCores, tick_i.window, tick_i.bucket};

  // Assertions
`ifndef SYNTHESIS
  a_quiet_link_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link |-> !tx_req_o.valid);

  a_standalone_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active |-> die_limit_o == '1 && !cut_o && !tx_req_o.valid && status_o.reservation == '0);

  a_grant_from_primary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_req_o.valid && tx_req_o.msg.kind == MsgGrant |-> is_pri);

  a_report_from_secondary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_req_o.valid && tx_req_o.msg.kind == MsgReport |-> is_sec);

  a_grant_unused_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_req_o.valid && is_pri |-> tx_req_o.msg.guar == '0 && tx_req_o.msg.demand == '0);

  a_primary_within_socket :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_pri |-> die_limit_o <= socket_q);

  a_cut_allocator_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_o |-> active && glob_i.cap_en && !alloc_busy_i && !tick_i.period);
`endif

endmodule
