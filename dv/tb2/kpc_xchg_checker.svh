// Exchange message checker and grant reference

// Split inputs in force from a cycle on
typedef struct {
  longint unsigned from;
  kpc_split_in_t   in;
  bit              peer;   // secondary claims come from a report
} kpc_split_hist_t;

// Messages of one control period of the primary
typedef struct {
  longint unsigned start;
  int unsigned     grants;
  int unsigned     resends;
  int unsigned     reports;
} kpc_msg_period_t;

class kpc_xchg_checker extends kpc_link_observer;
  kpc_die_env  dies[2];
  kpc_budget_monitor monitor;

  // A grant may be computed from inputs that were in force up to this many
  // cycles before it is sent
  longint unsigned grant_window = 4_000;
  real tolerance = 0.01;   // of S

  // Split inputs
  kpc_split_in_t   cur;
  kpc_split_hist_t hist[$];
  bit              peer_valid = 1'b0;   // a report has come since reset, role activation or link-down
  bit              primary_claims = 1'b0;

  // Grants
  bit          have_grant = 1'b0;
  d2d_tag_t    last_tag;
  longint      last_value;
  longint unsigned last_grant_cycle = 0;
  int unsigned grants = 0;
  int unsigned resends = 0;
  int unsigned grants_checked = 0;
  d2d_tag_t    tag_counter = '0;
  d2d_tag_t    report_tag = '0;      // tag of the latest report the primary took
  bit          acked = 1'b0;
  longint unsigned ack_cycle = 0;
  longint unsigned last_send_cycle = 0;
  longint unsigned last_queue_cycle = 0;
  real         worst_grant_err = 0.0;   // fraction of S
  longint unsigned worst_grant_age = 0;  // cycles from the end of the matching inputs to the send
  longint unsigned worst_grant_cycle = 0;

  // Reports
  int unsigned reports_sent = 0;
  int unsigned reports_rx = 0;
  d2d_msg_t    last_report;
  longint unsigned last_report_cycle = 0;
  longint unsigned first_report_after_up = 0;
  longint unsigned link_up_cycle = 0;
  bit          waiting_first_report = 1'b0;
  longint unsigned report_cycles[$];
  d2d_msg_t    report_msgs[$];
  longint unsigned grant_cycles[$];
  d2d_tag_t    grant_tags[$];
  longint unsigned resend_cycles[$];
  longint unsigned resend_queued[$];   // cycle in which each resend's valid rose
  longint unsigned report_rx_cycles[$];

  // Latest grant the secondary has received, and one received in this cycle
  longint      latest_grant = 0;
  longint      arriving_grant = 0;
  bit          grant_arriving = 1'b0;
  int unsigned boundaries_checked = 0;
  int unsigned cuts_checked = 0;

  // Reservation R of the primary from the messages, link-downs, resets and
  // role activations. A raise for a grant sends nothing, so it is taken from
  // the die-limit port S - R and checked against the reference split.
  longint      r_model = 'hFF_FFFF;
  longint      r_read = 0;             // R read by the newest allocation or cut of the primary
  bit          r_read_valid = 1'b0;    // an allocation in the role has started since the activation
  bit          cut_request = 1'b0;     // R rose above r_read since the newest start
  longint unsigned request_cycle = 0;
  int unsigned request_ready = 0;      // cycles the request has met the start conditions
  bit          request_late = 1'b0;
  longint unsigned r_rise_cycle = 0;   // cycle at whose end R last rose
  longint      r_rise_from = 0;
  string       r_rise_cause = "";
  bit          out_valid = 1'b0;       // grant outstanding as the primary counts it
  d2d_tag_t    out_tag = '0;
  longint      out_value = 0;
  bit          out_acked = 1'b0;       // out_tag and out_value were acknowledged
  kpc_link_msg_t rx_now[$];            // reports delivered in the cycle being sampled
  bit          fell_now = 1'b0;
  longint      socket_hist[3];         // S in this cycle and the two before
  int unsigned cut_slack = 8;          // cycles a requested cut may wait with its start conditions met

  // Figures of the primary cut and of R
  int unsigned port_checks = 0;
  int unsigned raises = 0;
  int unsigned primary_cuts = 0;
  int unsigned primary_cuts_fallen = 0;   // started after R fell back to the read R or below
  int unsigned primary_cut_ignored = 0;
  longint unsigned worst_cut_wait = 0;     // cycles from the request to the start
  longint unsigned worst_cut_ready = 0;    // cycles with the start conditions met before the start
  int unsigned primary_cut_publishes = 0;
  int unsigned last_cuts0 = 0;
  longint unsigned now_cycle = 0;
  longint unsigned activation_cycle = 0;

  // Message counts per control period of the primary
  kpc_msg_period_t periods[$];
  kpc_msg_period_t period_now;

  // Role of each die in the last cycle, to see a role become active
  int unsigned last_role[2];

  function new(kpc_die_env die0, kpc_die_env die1, kpc_budget_monitor monitor);
    super.new("xchg");
    dies[0] = die0;
    dies[1] = die1;
    this.monitor = monitor;
    cur.socket = 'hFF_FFFF;
    cur.guar_primary = 0;
    cur.demand_primary = 0;
    cur.guar_secondary = 0;
    cur.demand_secondary = 0;
    cur.weight_primary = 1;
    cur.weight_secondary = 1;
    period_now = '{start: 0, grants: 0, resends: 0, reports: 0};
    foreach (last_role[i]) last_role[i] = D2dRoleStandalone;
    foreach (socket_hist[i]) socket_hist[i] = 'hFF_FFFF;
  endfunction

  // Record the split inputs in force from this cycle
  function void push_inputs(longint unsigned cycle);
    kpc_split_hist_t h;
    h.from = cycle;
    h.in = cur;
    h.peer = peer_valid;
    hist.push_back(h);
    // Keep the entries that can still be in a grant's window
    while (hist.size() > 2 && hist[1].from + grant_window < cycle) void'(hist.pop_front());
  endfunction

  // Reset, role activation or link-down: no valid claims, no grant outstanding
  function void invalidate_peer(longint unsigned cycle);
    peer_valid = 1'b0;
    have_grant = 1'b0;
    push_inputs(cycle);
  endfunction

  // Follow the primary's allocator, S and the weights in one sampled cycle
  function void sample(longint unsigned cycle);
    virtual kpc_die_probe_if p = dies[0].probe;
    bit changed = 1'b0;
    int unsigned role0 = dies[0].regs.act.role;
    bit was_primary = last_role[0] == D2dRolePrimary;

    // Check R through the port, then the starts of this cycle, then apply its events
    for (int i = 2; i > 0; i--) socket_hist[i] = socket_hist[i-1];
    socket_hist[0] = monitor.socket;
    // The specification leaves open whether R takes the peer reserve at the
    // end of the activation strobe or of the cycle after it, so that cycle is skipped
    if (was_primary && role0 == D2dRolePrimary && !dies[0].in_reset() && cycle > activation_cycle + 1) check_port(cycle);
    primary_starts(cycle, was_primary);
    if (!dies[0].in_reset() && was_primary && p.cut_done === 1'b1) begin
      primary_cut_publishes++;
      checks++;
      if (longint'(p.claim_guar) != cur.guar_primary || longint'(p.claim_total) != cur.demand_primary)
        error($sformatf("primary cut published in cycle %0d with claims %0.3f/%0.3f W, its last publish had %0.3f/%0.3f W",
                        cycle, watts(p.claim_guar), watts(p.claim_total), watts(cur.guar_primary),
                        watts(cur.demand_primary)));
    end
    outstanding_grant(cycle);
    foreach (rx_now[i]) take_report(rx_now[i], cycle);
    rx_now.delete();
    if (fell_now && !dies[0].in_reset() && was_primary) begin
      raise_r((r_model > dies[0].regs.act.peer_reserve) ? r_model : dies[0].regs.act.peer_reserve, cycle, "link-down");
      out_valid = 1'b0;
      out_acked = 1'b0;
    end
    fell_now = 1'b0;

    if (dies[0].in_reset()) begin
      if (peer_valid || primary_claims) begin
        primary_claims = 1'b0;
        tag_counter = '0;
        cur.guar_primary = 0;
        cur.demand_primary = 0;
        invalidate_peer(cycle);
      end
      r_model = 'hFF_FFFF;
      r_read_valid = 1'b0;
      cut_request = 1'b0;
      out_valid = 1'b0;
      out_acked = 1'b0;
    end
    // A role change clears the peer's claims, and the primary's own claims
    // count as 0 until its first publish in the role
    if (role0 != last_role[0] && (role0 == D2dRolePrimary || last_role[0] == D2dRolePrimary)) begin
      cur.guar_primary = 0;
      cur.demand_primary = 0;
      invalidate_peer(cycle);
      // Capping is off at a role change, so no allocation or cut follows before the next boundary
      r_model = dies[0].regs.act.peer_reserve;
      activation_cycle = cycle;
      r_read_valid = 1'b0;
      cut_request = 1'b0;
      out_valid = 1'b0;
      out_acked = 1'b0;
    end
    last_role[0] = role0;
    last_role[1] = dies[1].regs.act.role;

    if (!dies[0].in_reset() && (p.done === 1'b1 || p.cut_done === 1'b1)) begin
      if (cur.guar_primary != longint'(p.claim_guar) || cur.demand_primary != longint'(p.claim_total)) changed = 1'b1;
      cur.guar_primary = p.claim_guar;
      cur.demand_primary = p.claim_total;
      primary_claims = 1'b1;
    end
    if (monitor.socket != cur.socket) begin
      cur.socket = monitor.socket;
      changed = 1'b1;
    end
    if (dies[0].regs.act.weight_primary != cur.weight_primary ||
        dies[0].regs.act.weight_secondary != cur.weight_secondary) begin
      cur.weight_primary = dies[0].regs.act.weight_primary;
      cur.weight_secondary = dies[0].regs.act.weight_secondary;
      changed = 1'b1;
    end
    if (changed) push_inputs(cycle);

    resend_due(cycle);

    if (!dies[0].in_reset() && p.period === 1'b1) begin
      periods.push_back(period_now);
      period_now = '{start: cycle, grants: 0, resends: 0, reports: 0};
    end
    request_cut(cycle + 1);
    secondary_sample(cycle);
  endfunction

  // R from the port in a cycle: S as it stood in the cycle before, less the die limit
  function longint port_r(longint socket_value, longint limit);
    return (limit == 0) ? socket_value : socket_value - limit;
  endfunction

  // The die limit of the primary is S - R, 0 when R exceeds S, with S of the
  // cycle before. The mirror loads the socket-limit register one cycle early
  // and the platform input is sampled at the edge, so S of this cycle and of
  // the two before are taken.
  function void check_port(longint unsigned cycle);
    longint limit = longint'(dies[0].probe.die_limit);
    longint seen;
    bit plausible;
    port_checks++;
    foreach (socket_hist[i]) begin
      longint want = (socket_hist[i] > r_model) ? socket_hist[i] - r_model : 0;
      if (limit == want) return;
    end
    seen = port_r(socket_hist[1], limit);
    plausible = seen > r_model && peer_valid && split_gives(seen);
    checks++;
    if (!plausible)
      error($sformatf("primary die limit %0.3f W in cycle %0d gives R %0.3f W, the model of R from the messages is %0.3f W (S %0.3f W)",
                      watts(limit), cycle, watts(seen), watts(r_model), watts(socket_hist[1])));
    else raises++;
    // Follow the port from here on, a raise took effect at the end of the cycle before
    if (seen > r_model) raise_r(seen, cycle - 1, plausible ? "a split above R" : "an unexplained rise");
    else r_model = seen;
    request_cut(cycle);
  endfunction

  // A raise sets R to G: some input set in the grant window splits to it
  function bit split_gives(longint value);
    foreach (hist[i]) begin
      longint unsigned ends = (i + 1 < hist.size()) ? hist[i+1].from : now_cycle + 1;
      kpc_split_out_t out;
      real err;
      if (!hist[i].peer || ends + grant_window < now_cycle) continue;
      out = kpc_split_ref::split(hist[i].in);
      err = real'(value) - out.grant;
      if (err < 0.0) err = -err;
      if (err <= tolerance * real'(hist[i].in.socket)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void raise_r(longint value, longint unsigned cycle, string cause);
    if (value > r_model) begin
      r_rise_cycle = cycle;
      r_rise_from = r_model;
      r_rise_cause = cause;
    end
    r_model = value;
  endfunction

  // Request a cut when R stands above the R of the newest start, from a cycle on
  function void request_cut(longint unsigned from);
    if (!r_read_valid || cut_request || r_model <= r_read || dies[0].in_reset()) return;
    cut_request = 1'b1;
    request_cycle = from;
    request_ready = 0;
    request_late = 1'b0;
  endfunction

  // Starts of the primary's allocator in a cycle, against R before its events
  function void primary_starts(longint unsigned cycle, bit was_primary);
    virtual kpc_die_probe_if p = dies[0].probe;
    kpc_die_limits lim = monitor.limits[0];
    kpc_timebase_watch tb = monitor.timebase[0];
    longint unsigned next = tb.last_strobe + tb.period_in_force;
    bit started = lim.cuts != last_cuts0;
    bit room = tb.strobe_seen && cycle + 2048 <= next;
    bit can_start;
    last_cuts0 = lim.cuts;
    now_cycle = cycle;
    if (dies[0].in_reset() || !was_primary) return;

    // Boundary
    if (p.period === 1'b1 && p.cap_en === 1'b1) begin
      r_read = r_model;
      r_read_valid = 1'b1;
      cut_request = 1'b0;
      return;
    end

    // Cut
    if (p.cut === 1'b1 && !started) begin
      primary_cut_ignored++;
      checks++;
      if (p.busy === 1'b1) error($sformatf("primary cut requested in cycle %0d while its allocator is busy", cycle));
    end
    if (started) begin
      primary_cuts++;
      checks++;
      if (!cut_request)
        error($sformatf("primary cut in cycle %0d with R %0.3f W, and R has not risen above the %0.3f W that its newest allocation read",
                        cycle, watts(r_model), watts(r_read)));
      else if (r_model <= r_read) primary_cuts_fallen++;
      checks++;
      if (!room)
        error($sformatf("primary cut in cycle %0d, %0d cycles before the boundary in cycle %0d", cycle, next - cycle, next));
      if (cut_request && cycle - request_cycle > worst_cut_wait) worst_cut_wait = cycle - request_cycle;
      if (cut_request && request_ready > worst_cut_ready) worst_cut_ready = request_ready;
      r_read = r_model;
      cut_request = 1'b0;
      return;
    end

    // A request must start in the first cycle that allows it, with a few cycles of slack
    can_start = p.cap_en === 1'b1 && p.period !== 1'b1 && p.busy !== 1'b1 && lim.current && room;
    if (cut_request && cycle >= request_cycle && can_start) begin
      request_ready++;
      checks++;
      if (request_ready > cut_slack && !request_late) begin
        request_late = 1'b1;
        error($sformatf("primary cut requested by R rising to %0.3f W (from %s, read R %0.3f W) in cycle %0d has not started by cycle %0d, with its start conditions met for %0d cycles",
                        watts(r_model), r_rise_cause, watts(r_read), request_cycle, cycle, request_ready));
      end
    end
  endfunction

  // A new grant shows on the primary's transmit port in the cycle after its decision
  function void outstanding_grant(longint unsigned cycle);
    d2d_tx_req_t req = dies[0].vif.d2d_tx_req;
    if (dies[0].quiet() || last_role[0] != D2dRolePrimary) return;
    if (req.valid !== 1'b1 || req.msg.kind != MsgGrant) return;
    // A copy of the acknowledged grant may still show while the buffer drops it
    if ((out_valid || out_acked) && req.msg.tag == out_tag && longint'(req.msg.value) == out_value) return;
    out_valid = 1'b1;
    out_acked = 1'b0;
    out_tag = req.msg.tag;
    out_value = req.msg.value;
  endfunction

  // A report taken by the primary in a cycle, after the grants decided before it
  function void take_report(kpc_link_msg_t m, longint unsigned cycle);
    longint holding = m.msg.value;
    reports_rx++;
    report_rx_cycles.push_back(cycle);
    if (!peer_valid) tag_counter = m.msg.tag;
    if (have_grant && !acked && m.msg.tag == last_tag && longint'(m.msg.value) == last_value) begin
      acked = 1'b1;
      ack_cycle = cycle;
    end

    // Reservation table
    if (!peer_valid) begin
      r_model = holding;
      out_valid = 1'b0;
    end else if (out_valid && m.msg.tag == out_tag && holding == out_value) begin
      r_model = holding;
      out_valid = 1'b0;
      out_acked = 1'b1;
    end else if (out_valid) begin
      if (holding > r_model) raise_r(holding, cycle, "a report");
    end else begin
      if (holding > r_model) raise_r(holding, cycle, "a report");
      else r_model = holding;
    end

    report_tag = m.msg.tag;
    peer_valid = 1'b1;
    cur.guar_secondary = m.msg.guar;
    cur.demand_secondary = m.msg.demand;
    push_inputs(cycle);
  endfunction

  // An outstanding grant must be queued again one resend interval after its
  // last send while the link stays up, with a cycle of slack
  function void resend_due(longint unsigned cycle);
    kpc_link_model link = monitor.link;
    longint unsigned due = last_queue_cycle + dies[0].regs.act.resend_interval;
    if (!have_grant || acked || dies[0].quiet() || dies[0].regs.act.role != D2dRolePrimary) return;
    if (!link.link_up || link.last_rise > last_queue_cycle || cycle != due + 2) return;
    checks++;
    if (link.valid_since[0] < due - 1)
      error($sformatf("grant tag %0d queued in cycle %0d not resent by cycle %0d, resend interval %0d", last_tag,
                      last_queue_cycle, cycle, dies[0].regs.act.resend_interval));
  endfunction

  // The secondary's allocator reads the latest grant as it stands at the start
  // of its strobe cycle, and a cut reads it too. Compare the limit L that the
  // allocator forms, since the secondary's own socket limit also bounds it.
  function void secondary_sample(longint unsigned cycle);
    virtual kpc_die_probe_if p = dies[1].probe;
    bit active = dies[1].regs.act.role == D2dRoleSecondary;
    longint socket1 = dies[1].regs.act.socket_limit;
    longint seen, want;
    if (dies[1].in_reset()) begin
      latest_grant = 0;
      grant_arriving = 1'b0;
      return;
    end
    seen = kpc_die_limits::min3(socket1, longint'(p.plat_pwr_limit), longint'(p.die_limit));
    want = kpc_die_limits::min3(socket1, longint'(p.plat_pwr_limit), latest_grant);
    if (active && p.period === 1'b1 && p.cap_en === 1'b1) begin
      boundaries_checked++;
      checks++;
      if (seen != want)
        error($sformatf("secondary boundary in cycle %0d reads a die limit of %0.3f W (L %0.3f W), the latest grant is %0.3f W (L %0.3f W)",
                        cycle, watts(p.die_limit), watts(seen), watts(latest_grant), watts(want)));
    end else if (active && p.cut === 1'b1 && p.cap_en === 1'b1 && p.busy !== 1'b1) begin
      longint unsigned next = monitor.timebase[1].last_strobe + monitor.timebase[1].period_in_force;
      cuts_checked++;
      checks++;
      if (seen != want)
        error($sformatf("secondary cut in cycle %0d reads a die limit of %0.3f W (L %0.3f W), the latest grant is %0.3f W (L %0.3f W)",
                        cycle, watts(p.die_limit), watts(seen), watts(latest_grant), watts(want)));
      checks++;
      if (monitor.timebase[1].strobe_seen && cycle + 2048 > next)
        error($sformatf("secondary cut in cycle %0d, %0d cycles before the boundary in cycle %0d", cycle, next - cycle, next));
    end
    if (grant_arriving) latest_grant = arriving_grant;
    grant_arriving = 1'b0;
  endfunction

  virtual function void link_changed(bit up, longint unsigned cycle);
    if (!up) begin
      invalidate_peer(cycle);
      fell_now = 1'b1;
    end
    else begin
      link_up_cycle = cycle;
      waiting_first_report = 1'b1;
    end
  endfunction

  virtual function void sent(kpc_link_msg_t m);
    int unsigned role = dies[m.from].regs.act.role;
    checks++;
    if (role == D2dRoleStandalone) begin
      error($sformatf("die %0d sent a message as a standalone die in cycle %0d", m.from, m.sent));
      return;
    end
    if (m.msg.kind == MsgGrant) begin
      checks++;
      if (role != D2dRolePrimary) error($sformatf("die %0d sent a grant as a secondary in cycle %0d", m.from, m.sent));
      checks++;
      if (m.msg.guar != 0 || m.msg.demand != 0)
        error($sformatf("grant in cycle %0d carries guar %0d and demand %0d, expected 0", m.sent, m.msg.guar, m.msg.demand));
      grant_sent(m);
    end else begin
      checks++;
      if (role != D2dRoleSecondary) error($sformatf("die %0d sent a report as a primary in cycle %0d", m.from, m.sent));
      reports_sent++;
      period_now.reports++;
      report_cycles.push_back(m.sent);
      report_msgs.push_back(m.msg);
      last_report = m.msg;
      last_report_cycle = m.sent;
      if (waiting_first_report) begin
        first_report_after_up = m.sent;
        waiting_first_report = 1'b0;
      end
    end
  endfunction

  virtual function void delivered(kpc_link_msg_t m, longint unsigned cycle);
    if (m.msg.kind == MsgGrant && m.from == 0 && dies[1].regs.act.role == D2dRoleSecondary && !dies[1].quiet()) begin
      grant_arriving = 1'b1;
      arriving_grant = m.msg.value;
    end
    if (m.msg.kind != MsgReport || m.from != 1) return;
    if (dies[0].regs.act.role != D2dRolePrimary || dies[0].quiet()) return;
    rx_now.push_back(m);
  endfunction

  // Check a grant against the reference split of every input set in force in its window
  function void grant_sent(kpc_link_msg_t m);
    real best = 1.0e30;
    kpc_split_in_t best_in;
    real best_ref = 0.0;
    longint unsigned best_age = 0;
    bit any = 1'b0;
    longint value = m.msg.value;
    if (have_grant && m.msg.tag == last_tag && value == last_value) begin
      resends++;
      period_now.resends++;
      resend_cycles.push_back(m.sent);
      resend_queued.push_back(m.queued);
      checks++;
      if (acked && m.sent > ack_cycle)
        error($sformatf("grant tag %0d resent in cycle %0d after its acknowledgement arrived in cycle %0d", m.msg.tag, m.sent,
                        ack_cycle));
      // Measure from the cycles in which valid rose, so that ready stalls do not count
      checks++;
      if (m.queued + 1 < last_queue_cycle + dies[0].regs.act.resend_interval)
        error($sformatf("grant tag %0d resent in cycle %0d, %0d cycles after the last send, resend interval %0d", m.msg.tag,
                        m.sent, m.queued - last_queue_cycle, dies[0].regs.act.resend_interval));
      last_send_cycle = m.sent;
      last_queue_cycle = m.queued;
      return;
    end
    checks++;
    if (peer_valid && m.msg.tag != d2d_tag_t'(tag_counter + 1))
      error($sformatf("grant in cycle %0d has tag %0d, the tag counter is %0d", m.sent, m.msg.tag, tag_counter));
    checks++;
    if (peer_valid && m.msg.tag == report_tag)
      error($sformatf("grant in cycle %0d has tag %0d, the tag of the latest report received", m.sent, m.msg.tag));
    tag_counter = m.msg.tag;
    acked = 1'b0;
    last_send_cycle = m.sent;
    last_queue_cycle = m.queued;
    grants++;
    period_now.grants++;
    grant_cycles.push_back(m.sent);
    grant_tags.push_back(m.msg.tag);
    have_grant = 1'b1;
    last_tag = m.msg.tag;
    last_value = value;
    last_grant_cycle = m.sent;
    checks++;
    if (!peer_valid) begin
      error($sformatf("grant %0.3f W tag %0d in cycle %0d sent with no report since the primary's reset, role activation or link-down",
                      watts(value), m.msg.tag, m.sent));
      return;
    end
    foreach (hist[i]) begin
      longint unsigned ends = (i + 1 < hist.size()) ? hist[i+1].from : m.sent + 1;
      kpc_split_out_t out;
      real err;
      if (!hist[i].peer || ends + grant_window < m.sent || hist[i].from > m.sent) continue;
      out = kpc_split_ref::split(hist[i].in);
      err = (real'(value) - out.grant);
      if (err < 0.0) err = -err;
      err = err / real'(hist[i].in.socket);
      any = 1'b1;
      if (err <= best) begin
        best = err;
        best_in = hist[i].in;
        best_ref = out.grant;
        best_age = (i + 1 < hist.size()) ? m.sent - hist[i+1].from : 0;
      end
    end
    grants_checked++;
    checks++;
    if (!any) begin
      error($sformatf("grant %0.3f W in cycle %0d: no report in the %0d cycles before it", watts(value), m.sent, grant_window));
      return;
    end
    if (best > worst_grant_err) begin
      worst_grant_err = best;
      worst_grant_cycle = m.sent;
    end
    if (best <= tolerance && best_age > worst_grant_age) worst_grant_age = best_age;
    if (best > tolerance)
      error($sformatf("grant %0.3f W tag %0d in cycle %0d is %0.2f%% of S from the reference %0.3f W (%s)",
                      watts(value), m.msg.tag, m.sent, 100.0 * best, watts(longint'(best_ref)),
                      kpc_split_ref::image(best_in)));
  endfunction

  // First report or new grant sent at or after a cycle, 0 when none
  function longint unsigned first_report_after(longint unsigned cycle);
    foreach (report_cycles[i]) if (report_cycles[i] >= cycle) return report_cycles[i];
    return 0;
  endfunction

  function d2d_msg_t report_at(longint unsigned cycle);
    foreach (report_cycles[i]) if (report_cycles[i] == cycle) return report_msgs[i];
    return '0;
  endfunction

  function longint unsigned first_grant_after(longint unsigned cycle);
    foreach (grant_cycles[i]) if (grant_cycles[i] >= cycle) return grant_cycles[i];
    return 0;
  endfunction

  function d2d_tag_t grant_tag_at(longint unsigned cycle);
    foreach (grant_cycles[i]) if (grant_cycles[i] == cycle) return grant_tags[i];
    return '0;
  endfunction

  // Latest reference split of the inputs in force
  function kpc_split_out_t reference();
    return kpc_split_ref::split(cur);
  endfunction

  // Largest message counts over the whole periods that started at or after a cycle
  function void steady_counts(longint unsigned from, output int unsigned max_grants, output int unsigned max_reports,
                              output int unsigned max_resends, output int unsigned n);
    max_grants = 0;
    max_reports = 0;
    max_resends = 0;
    n = 0;
    foreach (periods[i]) begin
      if (periods[i].start < from || periods[i].start == 0) continue;
      n++;
      if (periods[i].grants > max_grants) max_grants = periods[i].grants;
      if (periods[i].reports > max_reports) max_reports = periods[i].reports;
      if (periods[i].resends > max_resends) max_resends = periods[i].resends;
    end
  endfunction

  // Largest message counts over the whole periods that lie between two cycles
  function void window_counts(longint unsigned from, longint unsigned to, output int unsigned max_grants,
                              output int unsigned max_reports, output int unsigned max_resends, output int unsigned n);
    max_grants = 0;
    max_reports = 0;
    max_resends = 0;
    n = 0;
    foreach (periods[i]) begin
      longint unsigned ends = (i + 1 < periods.size()) ? periods[i+1].start : period_now.start;
      if (periods[i].start < from || periods[i].start == 0 || ends > to) continue;
      n++;
      if (periods[i].grants > max_grants) max_grants = periods[i].grants;
      if (periods[i].reports > max_reports) max_reports = periods[i].reports;
      if (periods[i].resends > max_resends) max_resends = periods[i].resends;
    end
  endfunction

  function void figures(string tag);
    $display("FIGURE %s: primary R followed through the die-limit port in %0d cycles with %0d raises; %0d primary cuts (%0d after R fell back), %0d cut requests ignored by the allocator, %0d cut publishes, longest wait from R's rise to the cut %0d cycles, at most %0d cycles with the start conditions met (slack %0d)",
             tag, port_checks, raises, primary_cuts, primary_cuts_fallen, primary_cut_ignored, primary_cut_publishes,
             worst_cut_wait, worst_cut_ready, cut_slack);
    $display("FIGURE %s: %0d grants checked against the reference split, worst %0.3f%% of S at cycle %0d (target at most %0.1f%%), inputs at most %0d cycles old; %0d grants, %0d resends, %0d reports sent, %0d received; %0d secondary boundaries and %0d cuts checked against the latest grant",
             tag, grants_checked, 100.0 * worst_grant_err, worst_grant_cycle, 100.0 * tolerance, worst_grant_age, grants,
             resends, reports_sent, reports_rx, boundaries_checked, cuts_checked);
  endfunction
endclass
