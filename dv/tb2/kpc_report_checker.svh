// Report contents against the secondary's state

// Grant read by an allocation, a range where the read is not defined
typedef struct {
  longint lo;
  longint hi;
} kpc_grant_range_t;

// Expected contents of one report, taken in the cycle it was sent
typedef struct {
  longint unsigned  cycle;
  d2d_msg_t         msg;
  d2d_tag_t         tag;
  longint           latest;
  kpc_grant_range_t holding;
  bit               bounded;
  longint           guar;
  longint           demand;
} kpc_report_expect_t;

class kpc_report_checker extends kpc_link_observer;
  kpc_die_env die;   // the secondary

  // The uncapped draw is known only once its write has completed, so a
  // report is checked this many cycles after it was sent
  longint unsigned check_delay = 256;

  // State of the secondary at the start of the cycle being sampled
  longint           latest_grant = 0;
  d2d_tag_t         latest_tag = '0;
  kpc_grant_range_t published = '{lo: 0, hi: 0};
  kpc_grant_range_t running_grant = '{lo: 0, hi: 0};
  bit               running = 1'b0;
  bit               tainted = 1'b0;    // the running allocation does not bound the die when it publishes
  bit               bounded = 1'b0;
  bit               current = 1'b0;    // a boundary allocation published and no strobe since it started
  longint           guar = 0;
  longint           demand = 0;
  int unsigned      role = D2dRoleStandalone;

  // Grant delivered in the cycle being sampled
  bit               grant_arriving = 1'b0;
  d2d_msg_t         arriving;

  kpc_report_expect_t pending[$];

  // Figures
  int unsigned checked = 0;
  int unsigned unbounded_reports = 0;
  int unsigned above_latest = 0;     // holding above the latest grant received
  int unsigned open_range = 0;       // holding range left open by a standalone allocation
  int unsigned grants_taken = 0;

  function new(kpc_die_env secondary);
    super.new("reports");
    die = secondary;
  endfunction

  // Grant read by an allocation that starts now
  function kpc_grant_range_t read_grant();
    if (role == D2dRoleSecondary) return '{lo: latest_grant, hi: latest_grant};
    return '{lo: 0, hi: latest_grant};
  endfunction

  function void clear();
    latest_grant = 0;
    latest_tag = '0;
    published = '{lo: 0, hi: 0};
    running_grant = '{lo: 0, hi: 0};
    running = 1'b0;
    tainted = 1'b0;
    bounded = 1'b0;
    current = 1'b0;
    guar = 0;
    demand = 0;
    role = D2dRoleStandalone;
    grant_arriving = 1'b0;
  endfunction

  // Take the report with the state as it stands in its cycle
  virtual function void sent(kpc_link_msg_t m);
    kpc_report_expect_t e;
    if (m.from != 1 || m.msg.kind != MsgReport) return;
    e.cycle = m.sent;
    e.msg = m.msg;
    e.tag = latest_tag;
    e.latest = latest_grant;
    e.holding.lo = latest_grant;
    e.holding.hi = latest_grant;
    if (published.lo > e.holding.lo) e.holding.lo = published.lo;
    if (published.hi > e.holding.hi) e.holding.hi = published.hi;
    if (running && running_grant.lo > e.holding.lo) e.holding.lo = running_grant.lo;
    if (running && running_grant.hi > e.holding.hi) e.holding.hi = running_grant.hi;
    e.bounded = bounded && die.probe.cap_en === 1'b1;
    e.guar = guar;
    e.demand = demand;
    pending.push_back(e);
  endfunction

  virtual function void delivered(kpc_link_msg_t m, longint unsigned cycle);
    if (m.from != 0 || m.msg.kind != MsgGrant) return;
    if (die.in_reset() || die.regs.act.role != D2dRoleSecondary) return;
    grant_arriving = 1'b1;
    arriving = m.msg;
  endfunction

  // Follow the secondary through the sampled cycle. A publish is taken
  // before a start, since a cut may start in the cycle of done.
  function void sample(longint unsigned cycle);
    virtual kpc_die_probe_if p = die.probe;
    bit cap = p.cap_en === 1'b1;

    if (die.in_reset()) begin
      clear();
      check_pending(cycle);
      return;
    end

    // Publish
    if (p.done === 1'b1 || p.cut_done === 1'b1) begin
      published = running_grant;
      if (cap && running && !tainted) bounded = 1'b1;
      running = 1'b0;
      guar = p.claim_guar;
      demand = p.claim_total;
      if (p.done === 1'b1) current = 1'b1;
    end

    // Capping off ends the bound and spoils the running allocation
    if (!cap) begin
      bounded = 1'b0;
      tainted = 1'b1;
    end

    // Start of a boundary allocation or a cut
    if (p.period === 1'b1) begin
      current = 1'b0;
      if (cap) begin
        running = 1'b1;
        tainted = 1'b0;
        running_grant = read_grant();
      end
    end else if (p.cut === 1'b1 && cap && p.busy !== 1'b1 && current) begin
      running = 1'b1;
      tainted = 1'b0;
      running_grant = read_grant();
    end

    // Grant taken at the end of the cycle
    if (grant_arriving) begin
      latest_grant = arriving.value;
      latest_tag = arriving.tag;
      grants_taken++;
    end
    grant_arriving = 1'b0;

    // Role activation, in force from the next cycle
    if (die.regs.act.role == D2dRoleSecondary && role != D2dRoleSecondary) begin
      bounded = 1'b0;
      tainted = 1'b1;
    end
    role = die.regs.act.role;

    check_pending(cycle);
  endfunction

  // Check the reports that are old enough
  function void check_pending(longint unsigned cycle);
    while (pending.size() > 0 && pending[0].cycle + check_delay <= cycle) check_report(pending.pop_front());
  endfunction

  function void check_report(kpc_report_expect_t e);
    longint uncapped = die.regs.uncapped_at(e.cycle);
    longint lo = e.holding.lo;
    longint hi = e.holding.hi;
    longint value = e.msg.value;
    string what;
    string state = e.bounded ? "bounded" : "not bounded";
    if (!e.bounded) begin
      unbounded_reports++;
      if (uncapped > lo) lo = uncapped;
      if (uncapped > hi) hi = uncapped;
    end
    if (lo != hi) open_range++;
    what = (lo == hi) ? $sformatf("%0.4f W", watts(lo)) : $sformatf("%0.4f to %0.4f W", watts(lo), watts(hi));
    checked++;
    checks++;
    if (e.msg.tag != e.tag) error($sformatf("report in cycle %0d has tag %0d, the latest grant received has tag %0d", e.cycle,
                                            e.msg.tag, e.tag));
    checks++;
    if (value < lo || value > hi)
      error($sformatf("report in cycle %0d holds %0.4f W, expected %s (latest grant %0.4f W, published and running grants up to %0.4f W, %s, uncapped draw %0.4f W)",
                      e.cycle, watts(value), what, watts(e.latest), watts(e.holding.hi), state, watts(uncapped)));
    else if (value > e.latest && e.bounded) above_latest++;
    checks++;
    if (longint'(e.msg.guar) != e.guar || longint'(e.msg.demand) != e.demand)
      error($sformatf("report in cycle %0d claims %0.4f W guaranteed and %0.4f W demand, the secondary's last publish gave %0.4f and %0.4f W",
                    e.cycle, watts(e.msg.guar), watts(e.msg.demand), watts(e.guar), watts(e.demand)));
  endfunction

  virtual function void report();
    foreach (pending[i]) check_report(pending[i]);
    pending.delete();
    super.report();
  endfunction

  function void figures(string tag);
    $display("FIGURE %s: %0d reports checked for tag, holding and claims, %0d of them not bounded, %0d holding above the latest grant, %0d with an open holding range, %0d grants taken by the secondary",
             tag, checked, unbounded_reports, above_latest, open_range, grants_taken);
  endfunction
endclass
