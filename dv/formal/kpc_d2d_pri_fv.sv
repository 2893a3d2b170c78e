// Exchange primary proof harness

module kpc_d2d_pri_fv
  import kpc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      active_i,
    input logic      link_i,
    input d2d_regs_t regs_i,
    input pwr_t      socket_pre_i,
    input logic      socket_change_i,
    input logic      boundary_i,
    input logic      cut_ok_i,
    input logic      alloc_done_i,
    input logic      cut_done_i,
    input pwr_t      claim_guar_i,
    input pwr_t      claim_total_i,
    input logic      report_i,
    input d2d_msg_t  report_msg_i,
    input logic      ready_i
);

  localparam int unsigned SumW = PwrW + 2;

  typedef logic [SumW-1:0] sum_t;

  logic     first_q = 1'b1;
  logic     active_q;
  logic     grant_valid_q;
  logic     link_q;
  pwr_t     socket_q;
  logic     link_fall;
  logic     grant_sent;

  pwr_t     die_limit;
  logic     grant_valid;
  d2d_msg_t grant_msg;
  logic     peer_valid;
  logic     outstanding;
  d2d_tag_t grant_tag;
  pwr_t     reservation;
  pwr_t     grant_value;
  logic     cut;

  // Drive S, the link fall and the transfer as the exchange unit does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      grant_valid_q <= 1'b0;
      link_q        <= 1'b0;
      socket_q      <= '0;
    end else begin
      active_q      <= active_i;
      grant_valid_q <= grant_valid;
      link_q        <= link_i;
      socket_q      <= socket_pre_i;
    end
  end

  assign link_fall  = link_q && !link_i;
  assign grant_sent = grant_valid && link_i && ready_i && active_i;

  kpc_d2d_pri u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_i),
      .link_i         (link_i),
      .link_fall_i    (link_fall),
      .regs_i         (regs_i),
      .socket_pre_i   (socket_pre_i),
      .socket_i       (socket_q),
      .socket_change_i(socket_change_i),
      .boundary_i     (boundary_i),
      .cut_ok_i       (cut_ok_i),
      .alloc_done_i   (alloc_done_i),
      .cut_done_i     (cut_done_i),
      .claim_guar_i   (claim_guar_i),
      .claim_total_i  (claim_total_i),
      .die_limit_o    (die_limit),
      .cut_o          (cut),
      .report_i       (report_i),
      .report_msg_i   (report_msg_i),
      .grant_sent_i   (grant_sent),
      .grant_valid_o  (grant_valid),
      .grant_msg_o    (grant_msg),
      .peer_valid_o   (peer_valid),
      .outstanding_o  (outstanding),
      .oversub_o      (),
      .grant_tag_o    (grant_tag),
      .reservation_o  (reservation),
      .holding_o      (),
      .grant_o        (grant_value),
      .peer_guar_o    (),
      .peer_demand_o  (),
      .grant_sent_o   (),
      .resend_o       (),
      .silent_o       (),
      .oversub_evt_o  ()
  );

  // Start in reset, and take reports only with the link up in the primary role
  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (report_i) assume (link_i && active_i);
  end

  // Peer-claims-valid flag, tag counter and latest report tag of the specification
  logic     activate;
  logic     forget;
  logic     flag_q;
  d2d_tag_t tag_q;
  d2d_tag_t report_tag_q;

  assign activate = active_i && !active_q;
  assign forget   = !active_i || activate || !link_i;

  // Outstanding grant and the largest grant offered since the last acknowledgement
  logic     out_valid_q;
  d2d_tag_t out_tag_q;
  pwr_t     out_value_q;
  pwr_t     unacked_q;
  logic     cur_valid;
  d2d_tag_t cur_tag;
  pwr_t     cur_value;
  logic     ack;
  logic     new_grant;
  pwr_t     unacked;

  always_comb begin
    cur_valid = out_valid_q || grant_valid;
    cur_tag = grant_valid ? grant_msg.tag : out_tag_q;
    cur_value = grant_valid ? grant_msg.value : out_value_q;
    ack = report_i && !activate && cur_valid && report_msg_i.tag == cur_tag &&
        report_msg_i.value == cur_value;
    new_grant = grant_valid && !(out_valid_q && grant_msg.tag == out_tag_q);
    unacked = (grant_valid && grant_msg.value > unacked_q) ? grant_msg.value : unacked_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q       <= 1'b0;
      tag_q        <= '0;
      report_tag_q <= '0;
      out_valid_q  <= 1'b0;
      out_tag_q    <= '0;
      out_value_q  <= '0;
      unacked_q    <= '0;
    end else begin
      flag_q <= active_i && !activate && link_i && (flag_q || report_i);
      if (!active_i) begin
        tag_q        <= '0;
        report_tag_q <= '0;
      end else begin
        if (report_i && !activate) report_tag_q <= report_msg_i.tag;
        if (report_i && !activate && !flag_q) begin
          tag_q <= report_msg_i.tag;
        end else if (new_grant) begin
          tag_q <= grant_msg.tag;
        end
      end
      if (forget || ack) begin
        out_valid_q <= 1'b0;
        unacked_q   <= '0;
      end else begin
        if (grant_valid) begin
          out_valid_q <= 1'b1;
          out_tag_q   <= grant_msg.tag;
          out_value_q <= grant_msg.value;
        end
        unacked_q <= unacked;
      end
    end
  end

  // Reservations read by the running and the published allocation or cut, and the least in
  // force. Budgets published outside the primary role reserved nothing, so they count as having
  // read 0.
  logic run_valid_q;
  logic run_cut_q;
  pwr_t run_res_q;
  pwr_t pub_res_q;
  pwr_t in_force;
  pwr_t newest_res;
  logic publish;

  assign publish = run_valid_q && (run_cut_q ? cut_done_i : alloc_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_cut_q   <= 1'b0;
      run_res_q   <= '0;
      pub_res_q   <= '0;
    end else if (!active_i) begin
      run_valid_q <= 1'b0;
      pub_res_q   <= '0;
    end else begin
      if (publish) begin
        run_valid_q <= 1'b0;
        pub_res_q   <= run_res_q;
      end
      if (boundary_i || cut) begin
        run_valid_q <= 1'b1;
        run_cut_q   <= cut;
        run_res_q   <= reservation;
      end
    end
  end

  assign in_force   = (run_valid_q && run_res_q < pub_res_q) ? run_res_q : pub_res_q;
  assign newest_res = run_valid_q ? run_res_q : pub_res_q;

  // Allocations and cuts follow the allocator's handshake, a cut never starts with a boundary,
  // and the role changes with no allocation running
  always_comb begin
    if (boundary_i) assume (active_i && (!run_valid_q || publish));
    if (cut_ok_i) assume (!boundary_i && (!run_valid_q || publish));
    if (alloc_done_i) assume (run_valid_q && !run_cut_q && !cut_done_i);
    if (cut_done_i) assume (run_valid_q && run_cut_q);
    if (activate) assume (!run_valid_q && !boundary_i);
  end

  // A cut starts exactly when R is above the R of the newest run and the start conditions hold
  always_comb begin
    if (rst_ni && !first_q) begin
      if (cut) begin
        a_pri_cut_above_newest : assert (active_i && !activate && reservation > newest_res);
      end
      if (cut_ok_i && active_i && !activate && reservation > newest_res) begin
        a_pri_cut_taken : assert (cut);
      end
      if (!cut_ok_i) begin
        a_pri_cut_ok : assert (!cut);
      end
    end
  end

  // Primary's limit within S less R
  sum_t limit_sum;
  sum_t exposure;
  pwr_t limit_expected;

  always_comb begin
    limit_sum = sum_t'(die_limit) + sum_t'(reservation);
    exposure = sum_t'(die_limit) + sum_t'(unacked);
    limit_expected = (reservation > socket_q) ? '0 : socket_q - reservation;
  end

  always_comb begin
    if (rst_ni && !first_q && active_i) begin
      a_pri_limit_within_socket : assert (die_limit == '0 || limit_sum <= sum_t'(socket_q));
      a_pri_limit_exact : assert (die_limit == limit_expected);
      a_pri_exposure : assert (die_limit == '0 || exposure <= sum_t'(socket_q));
    end
  end

  // R covers every grant offered since the last acknowledgement
  always_comb begin
    if (rst_ni && !first_q && active_i) begin
      a_pri_reservation_covers : assert (reservation >= unacked);
    end
  end

  // One outstanding grant, and a superseded or acknowledged grant is never offered again
  always_comb begin
    if (rst_ni && !first_q && grant_valid) begin
      a_pri_offered_outstanding :
      assert (outstanding && grant_msg.tag == grant_tag && grant_msg.value == grant_value);
      a_pri_grant_kind :
      assert (grant_msg.kind == MsgGrant && grant_msg.guar == '0 && grant_msg.demand == '0);
      if (out_valid_q && grant_msg.tag == out_tag_q) begin
        a_pri_resend_same : assert (grant_msg.value == out_value_q);
      end
      if (new_grant) begin
        a_pri_grant_in_force : assert (grant_msg.value <= in_force);
        a_pri_new_tag : assert (grant_msg.tag == tag_q + 1'b1);
        a_pri_tag_window : assert (grant_msg.tag != report_tag_q);
      end
    end
    if (rst_ni && !first_q && active_i) begin
      a_pri_outstanding_status : assert (outstanding == cur_valid);
    end
  end

  // Nothing granted while the peer claims are not valid
  always_comb begin
    if (rst_ni && !first_q) begin
      a_pri_peer_valid : assert (peer_valid == flag_q);
      if (grant_valid || outstanding) begin
        a_pri_no_grant_without_peer : assert (flag_q);
      end
      if (u_dut.u_split.start_i) begin
        a_pri_no_split_without_peer : assert (flag_q || report_i);
      end
      if (forget) begin
        a_pri_split_stopped : assert (u_dut.u_split.abort_i);
      end
    end
  end

  // Tie the primary's registers to the harness state, so that short induction suffices
  d2d_tag_t tag_now;

  assign tag_now = new_grant ? grant_msg.tag : tag_q;

  always_comb begin
    if (rst_ni && !first_q) begin
      l_pri_active : assert (u_dut.active_q == active_q);
      l_pri_in_force :
      assert (u_dut.in_force_q == in_force && u_dut.run_valid_q == run_valid_q &&
              u_dut.pub_res_q == pub_res_q && (!run_valid_q || u_dut.run_res_q == run_res_q));
      l_pri_out_valid : assert (u_dut.out_valid_q == cur_valid);
      if (out_valid_q) begin
        l_pri_out_latest : assert (out_tag_q == tag_q && unacked_q >= out_value_q);
      end else begin
        l_pri_unacked_idle : assert (unacked_q == '0);
      end
      if (out_valid_q && !new_grant) begin
        l_pri_out : assert (u_dut.out_tag_q == out_tag_q && u_dut.out_value_q == out_value_q);
      end
      if (active_i) begin
        l_pri_tag : assert (u_dut.tag_q == tag_now);
        l_pri_report_tag : assert (u_dut.report_tag_q == report_tag_q);
        if (u_dut.out_valid_q) begin
          l_pri_out_covered : assert (reservation >= u_dut.out_value_q);
        end
      end
    end
  end

  // Reach a grant, its acknowledgement, a resend, a lower grant and a raise of R by a split
  pwr_t reservation_q;
  logic quiet_q;

  always_ff @(posedge clk_i) begin
    reservation_q <= reservation;
    quiet_q       <= rst_ni && active_i && !activate && link_i && !report_i;
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      c_pri_raise : cover (active_i && quiet_q && reservation > reservation_q);
      c_pri_grant : cover (grant_sent);
      c_pri_ack : cover (ack && grant_msg.value != '0);
      c_pri_resend :
      cover (grant_valid && !grant_valid_q && out_valid_q && grant_msg.tag == out_tag_q);
      c_pri_lower : cover (new_grant && out_valid_q && grant_msg.value < out_value_q);
      c_pri_cut : cover (cut && pub_res_q != '0);
      c_pri_cut_publish : cover (publish && run_cut_q && pub_res_q < run_res_q);
      c_pri_in_force_above : cover (active_i && in_force > reservation);
    end
  end

endmodule
