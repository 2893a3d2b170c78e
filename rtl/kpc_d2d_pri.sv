// Primary side of the die-to-die exchange

module kpc_d2d_pri
  import kpc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      active_i,
    input  logic      link_i,
    input  logic      link_fall_i,
    input  d2d_regs_t regs_i,
    input  pwr_t      socket_pre_i,
    input  pwr_t      socket_i,
    input  logic      socket_change_i,
    // Allocator
    input  logic      boundary_i,
    input  logic      cut_ok_i,
    input  logic      alloc_done_i,
    input  logic      cut_done_i,
    input  pwr_t      claim_guar_i,
    input  pwr_t      claim_total_i,
    output pwr_t      die_limit_o,
    output logic      cut_o,
    // Sideband
    input  logic      report_i,
    input  d2d_msg_t  report_msg_i,
    input  logic      grant_sent_i,
    output logic      grant_valid_o,
    output d2d_msg_t  grant_msg_o,
    // Status and events
    output logic      peer_valid_o,
    output logic      outstanding_o,
    output logic      oversub_o,
    output d2d_tag_t  grant_tag_o,
    output pwr_t      reservation_o,
    output pwr_t      holding_o,
    output pwr_t      grant_o,
    output pwr_t      peer_guar_o,
    output pwr_t      peer_demand_o,
    output logic      grant_sent_o,
    output logic      resend_o,
    output logic      silent_o,
    output logic      oversub_evt_o
);

  localparam int unsigned DiffW = PwrW + 1;
  localparam int unsigned ResendCountW = SilentCountW + 1;

  typedef logic [DiffW-1:0] diff_t;

  // Saturating S - x
  function automatic pwr_t limit_from(pwr_t socket, pwr_t reservation);
    diff_t diff;
    diff = diff_t'(socket) - diff_t'(reservation);
    return diff[PwrW] ? '0 : diff[PwrW-1:0];
  endfunction

  logic                             active_q;
  logic                             activate;
  logic                             report;

  // Reservation and the limit S - R
  pwr_t                             reservation_q;
  pwr_t                             limit_q;
  pwr_t                             reservation_d;
  pwr_t                             limit_d;

  // Reservations read by the running and the published allocation
  logic                             run_valid_q;
  pwr_t                             run_res_q;
  pwr_t                             pub_res_q;
  pwr_t                             in_force_q;
  logic                             run_valid_d;
  pwr_t                             run_res_d;
  pwr_t                             pub_res_d;
  pwr_t                             run_bound;
  pwr_t                             newest_res;
  logic                             cut_req;

  // Peer claims and the latest report
  logic                             peer_valid_q;
  d2d_tag_t                         report_tag_q;
  pwr_t                             peer_hold_q;
  pwr_t                             peer_guar_q;
  pwr_t                             peer_demand_q;
  pwr_t                             own_guar_q;
  pwr_t                             own_demand_q;

  // Outstanding grant, transmit buffer and resends
  d2d_tag_t                         tag_q;
  d2d_tag_t                         out_tag_q;
  logic                             out_valid_q;
  pwr_t                             out_value_q;
  logic                             buffer_q;
  logic                             raise_q;
  time_t                            timer_q;
  silent_count_t                    resend_count_q;

  // Latest split result waiting for its grant decision
  logic                             decide_q;
  pwr_t                             share_q;
  pwr_t                             band_lo_q;
  pwr_t                             band_hi_q;
  logic                             oversub_q;

  logic                             split_start;
  logic                             split_abort;
  logic                             split_busy;
  logic                             split_done;
  pwr_t                             split_share;
  pwr_t                             split_band_lo;
  pwr_t                             split_band_hi;
  logic                             split_oversub;

  logic                             ack;
  logic                             report_raises;
  logic                             fall_raises;
  pwr_t                             current;
  logic                             need;
  logic                             may_decide;
  logic                             raise;
  logic                             send;
  logic                             resend_due;
  logic                             resend;
  d2d_tag_t                         next_tag;
  logic                             keep_result;
  logic                             peer_valid_d;
  logic          [ResendCountW-1:0] resend_count_next;

  assign activate = active_i && !active_q;
  assign report   = report_i && active_i && !activate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active_i;
    end
  end

  // Acknowledgement and the compares that pick the new R
  assign ack = report && peer_valid_q && out_valid_q && (report_msg_i.tag == out_tag_q) &&
      (report_msg_i.value == out_value_q);
  assign report_raises = report_msg_i.value > reservation_q;
  assign fall_raises = regs_i.peer_reserve > reservation_q;

  // Grant decision on the held split result
  assign current = out_valid_q ? out_value_q : reservation_q;
  assign need = raise_q || (current < band_lo_q) || (current > band_hi_q);
  assign next_tag = tag_q + 1'b1;
  assign may_decide = active_i && !activate && link_i && peer_valid_q && decide_q && !report_i &&
      !socket_change_i;
  assign raise = may_decide && need && (share_q > reservation_q);
  assign send = may_decide && need && (share_q <= reservation_q) && (share_q <= in_force_q) &&
      (next_tag != report_tag_q);

  // Resend the outstanding grant unless a report acknowledges it or a new grant goes
  assign resend_due = active_i && link_i && out_valid_q && (timer_q == '0);
  assign resend = resend_due && !ack && !send;

  // New R, and S - R from the same candidates so that the limit follows R in the same cycle
  always_comb begin
    reservation_d = reservation_q;
    limit_d       = limit_from(socket_pre_i, reservation_q);
    if (!active_i) begin
      reservation_d = '1;
      limit_d       = '0;
    end else if (activate || (link_fall_i && fall_raises)) begin
      reservation_d = regs_i.peer_reserve;
      limit_d       = limit_from(socket_pre_i, regs_i.peer_reserve);
    end else if (link_fall_i) begin
      reservation_d = reservation_q;
    end else if (report) begin
      if (!peer_valid_q || ack || !out_valid_q || report_raises) begin
        reservation_d = report_msg_i.value;
        limit_d       = limit_from(socket_pre_i, report_msg_i.value);
      end
    end else if (raise) begin
      reservation_d = share_q;
      limit_d       = limit_from(socket_pre_i, share_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation_q <= '1;
      limit_q       <= '0;
    end else begin
      reservation_q <= reservation_d;
      limit_q       <= limit_d;
    end
  end

  // Request a cut while R is above the R of the newest run, which a boundary or cut then reads
  assign newest_res = run_valid_q ? run_res_q : pub_res_q;
  assign cut_req = active_i && !activate && (reservation_q > newest_res);
  assign cut_o = cut_req && cut_ok_i;

  // Record the R that each allocation or cut read, and the least of those in force. Budgets
  // published outside the primary role reserved nothing for the peer, so they count as having
  // read 0.
  always_comb begin
    run_valid_d = run_valid_q;
    run_res_d   = run_res_q;
    pub_res_d   = pub_res_q;
    if (!active_i) begin
      run_valid_d = 1'b0;
      pub_res_d   = '0;
    end else begin
      // A publish and the next boundary can share a cycle
      if ((alloc_done_i || cut_done_i) && run_valid_q) begin
        run_valid_d = 1'b0;
        pub_res_d   = run_res_q;
      end
      if (boundary_i || cut_o) begin
        run_valid_d = 1'b1;
        run_res_d   = reservation_q;
      end
    end
  end

  assign run_bound = run_valid_d ? run_res_d : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_res_q   <= '0;
      pub_res_q   <= '0;
      in_force_q  <= '0;
    end else begin
      run_valid_q <= run_valid_d;
      run_res_q   <= run_res_d;
      pub_res_q   <= pub_res_d;
      in_force_q  <= (run_bound < pub_res_d) ? run_bound : pub_res_d;
    end
  end

  // Peer claims, the latest report and this die's own claims
  assign peer_valid_d = active_i && !activate && link_i && (peer_valid_q || report);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_valid_q  <= 1'b0;
      report_tag_q  <= '0;
      peer_hold_q   <= '0;
      peer_guar_q   <= '0;
      peer_demand_q <= '0;
      own_guar_q    <= '0;
      own_demand_q  <= '0;
    end else begin
      peer_valid_q <= peer_valid_d;
      if (!active_i) begin
        report_tag_q  <= '0;
        peer_hold_q   <= '0;
        peer_guar_q   <= '0;
        peer_demand_q <= '0;
        own_guar_q    <= '0;
        own_demand_q  <= '0;
      end else begin
        if (report) begin
          report_tag_q  <= report_msg_i.tag;
          peer_hold_q   <= report_msg_i.value;
          peer_guar_q   <= report_msg_i.guar;
          peer_demand_q <= report_msg_i.demand;
        end
        if (alloc_done_i) begin
          own_guar_q   <= claim_guar_i;
          own_demand_q <= claim_total_i;
        end
      end
    end
  end

  // Tag counter, outstanding grant and transmit buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= '0;
      out_tag_q   <= '0;
      out_valid_q <= 1'b0;
      out_value_q <= '0;
      buffer_q    <= 1'b0;
      raise_q     <= 1'b0;
    end else if (!active_i) begin
      tag_q       <= '0;
      out_tag_q   <= '0;
      out_valid_q <= 1'b0;
      out_value_q <= '0;
      buffer_q    <= 1'b0;
      raise_q     <= 1'b0;
    end else if (activate || !link_i) begin
      out_valid_q <= 1'b0;
      buffer_q    <= 1'b0;
      raise_q     <= 1'b0;
    end else begin
      if (report && !peer_valid_q) begin
        tag_q <= report_msg_i.tag;
      end else if (send) begin
        tag_q <= next_tag;
      end

      if (send) begin
        out_tag_q   <= next_tag;
        out_valid_q <= 1'b1;
        out_value_q <= share_q;
      end else if (ack) begin
        out_valid_q <= 1'b0;
      end

      if (ack) begin
        buffer_q <= 1'b0;
      end else if (send || resend) begin
        buffer_q <= 1'b1;
      end else if (grant_sent_i) begin
        buffer_q <= 1'b0;
      end

      if (send) begin
        raise_q <= 1'b0;
      end else if (raise) begin
        raise_q <= 1'b1;
      end
    end
  end

  // Resend timer and the resends since the latest report, silent when the count is reached
  assign resend_count_next = ResendCountW'(resend_count_q) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q        <= '0;
      resend_count_q <= '0;
    end else if (!active_i || activate || !link_i) begin
      timer_q        <= '0;
      resend_count_q <= '0;
    end else begin
      // Load the interval at each send, so that a write applies from the next count
      if (send || resend) begin
        timer_q <= (regs_i.resend_interval == '0) ? '0 : regs_i.resend_interval - 1'b1;
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end

      if (report || send) begin
        resend_count_q <= '0;
      end else if (resend && (resend_count_q != '1)) begin
        resend_count_q <= resend_count_q + 1'b1;
      end
    end
  end

  // Run the split on every report, publish and change of S while the peer claims are valid
  assign split_start = active_i && !activate && link_i && peer_valid_d &&
      (report_i || alloc_done_i || socket_change_i);
  assign split_abort = !active_i || activate || !link_i;

  kpc_d2d_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (split_start),
      .abort_i      (split_abort),
      .socket_i     (socket_i),
      .guar_own_i   (own_guar_q),
      .demand_own_i (own_demand_q),
      .guar_peer_i  (peer_guar_q),
      .demand_peer_i(peer_demand_q),
      .weight_own_i (regs_i.weight_primary),
      .weight_peer_i(regs_i.weight_secondary),
      .step_i       (regs_i.grant_step),
      .busy_o       (split_busy),
      .done_o       (split_done),
      .share_o      (split_share),
      .band_lo_o    (split_band_lo),
      .band_hi_o    (split_band_hi),
      .oversub_o    (split_oversub)
  );

  // Hold the finished split for the decision, which a report or a change of S discards
  assign keep_result = split_done && active_i && !activate && link_i && !report_i &&
      !socket_change_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q  <= 1'b0;
      share_q   <= '0;
      band_lo_q <= '0;
      band_hi_q <= '0;
      oversub_q <= 1'b0;
    end else begin
      if (keep_result) begin
        decide_q  <= 1'b1;
        share_q   <= split_share;
        band_lo_q <= split_band_lo;
        band_hi_q <= split_band_hi;
      end else if (!may_decide || send || !need) begin
        decide_q <= 1'b0;
      end

      if (!active_i) begin
        oversub_q <= 1'b0;
      end else if (keep_result) begin
        oversub_q <= split_oversub;
      end
    end
  end

  assign die_limit_o = limit_q;
  assign grant_valid_o = buffer_q;
  assign grant_msg_o = '{
          kind: MsgGrant,
          tag: out_tag_q,
          value: out_value_q,
          guar: '0,
          demand: '0
      };
  assign peer_valid_o = peer_valid_q;
  assign outstanding_o = out_valid_q;
  assign oversub_o = oversub_q;
  assign grant_tag_o = out_tag_q;
  assign reservation_o = reservation_q;
  assign holding_o = peer_hold_q;
  assign grant_o = out_value_q;
  assign peer_guar_o = peer_guar_q;
  assign peer_demand_o = peer_demand_q;
  assign grant_sent_o = send;
  assign resend_o = resend;
  assign silent_o = resend && (resend_count_next == ResendCountW'(regs_i.silent_count));
  assign oversub_evt_o = keep_result && split_oversub;

  logic unused;
  assign unused = ^{regs_i.role, regs_i.uncapped_draw, report_msg_i.kind};

  // Assertions
`ifndef SYNTHESIS
  // Largest grant sent since the last acknowledgement
  pwr_t unacked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unacked_q <= '0;
    end else if (!active_i || activate || !link_i || ack) begin
      unacked_q <= '0;
    end else if (grant_valid_o && grant_sent_i && (out_value_q > unacked_q)) begin
      unacked_q <= out_value_q;
    end
  end

  a_limit_follows_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> limit_q == limit_from(
      socket_i, reservation_q
  ));

  a_limit_within_socket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i |-> limit_q == '0 || diff_t'(limit_q) + diff_t'(reservation_q) <= diff_t'(socket_i));

  a_reservation_covers_unacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> reservation_q >= unacked_q);

  a_reservation_covers_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i && out_valid_q |-> reservation_q >= out_value_q);

  // The waiting grant is the one outstanding grant
  a_buffer_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_q |-> out_valid_q);

  a_no_grant_without_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !peer_valid_q |-> !out_valid_q && !buffer_q && !send && !raise);

  a_send_within_in_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send |-> share_q <= reservation_q && share_q <= in_force_q);

  a_send_tag_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> next_tag != report_tag_q);

  // A cut only raises the R of the newest run, and never meets a boundary
  a_cut_above_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_o |-> active_i && reservation_q > newest_res && !boundary_i);

  a_in_force_within_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> in_force_q <= newest_res);

  // Budgets in force below R with no run pending keep a cut requested
  a_cut_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i && !activate && !run_valid_q && in_force_q < reservation_q |-> cut_req);

  // The publish of a cut changes no claims and starts no split
  a_cut_keeps_claims :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i && cut_done_i && !alloc_done_i |=> !active_i || $stable(
      {own_guar_q, own_demand_q}
  ));

  a_cut_no_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_done_i && !alloc_done_i && !report_i && !socket_change_i |-> !split_start);

  a_split_idle_without_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !peer_valid_q && !report_i |-> !split_busy || split_abort);
`endif

endmodule
