// Exchange test base: bring-up, status reads and the measurements of the targets

typedef struct {
  int unsigned role;
  bit          link_up;
  bit          peer_valid;
  bit          outstanding;
  bit          oversub;
  longint      reservation;
  longint      holding;
  longint      grant;
  int unsigned grant_tag;
  longint      peer_guar;
  longint      peer_demand;
} d2d_status_view_t;

// Reports from the secondary as the primary's port receives them
class d2d_delivery_log extends kpc_link_observer;
  longint unsigned sent_cycles[$];
  longint unsigned delivered_cycles[$];
  d2d_msg_t        msgs[$];

  function new();
    super.new("delivery_log");
  endfunction

  virtual function void delivered(kpc_link_msg_t m, longint unsigned cycle);
    if (m.from != 1 || m.msg.kind != MsgReport) return;
    sent_cycles.push_back(m.sent);
    delivered_cycles.push_back(cycle);
    msgs.push_back(m.msg);
  endfunction

  // Index of the first report delivered at or after a cycle, -1 when none
  function int first_delivered(longint unsigned cycle);
    foreach (delivered_cycles[i]) if (delivered_cycles[i] >= cycle) return i;
    return -1;
  endfunction

  // Index of the first delivered report that was sent at or after a cycle, -1 when none
  function int first_sent(longint unsigned cycle);
    foreach (sent_cycles[i]) if (sent_cycles[i] >= cycle) return i;
    return -1;
  endfunction
endclass

class d2d_test_base extends kpc_tb2_test_base;
  longint socket = 100 * 1024;
  longint demand[2][DieParts];
  longint guarantee[2][DieParts];
  real    tolerance = 0.01;

  function new(kpc_tb2_env env, string name);
    super.new(env, name);
    foreach (demand[i, p]) begin
      demand[i][p] = w(30.0);
      guarantee[i][p] = w(10.0);
    end
  endfunction

  // Reset, program both dies and start the exchange
  task automatic exchange_up(int unsigned weight_primary = 1, int unsigned weight_secondary = 1,
                             longint uncapped_draw = -1);
    bring_up(socket, demand[0], guarantee[0], demand[1], guarantee[1], weight_primary, weight_secondary,
             uncapped_draw);
  endtask

  // Change the demands of one die, away from its boundary, and return the
  // cycle of the boundary at which they take effect
  task automatic step_demands(int unsigned die, longint values[DieParts], output longint unsigned active);
    set_demands(die, values);
    demand[die] = values;
    wait_boundary(die, active);
  endtask

  task automatic read_status(int unsigned die, output d2d_status_view_t v);
    logic [31:0] d;
    rd(die, RegD2dStatus, d);
    v.role = d[D2dStatusRole+:2];
    v.link_up = d[D2dStatusLinkUp];
    v.peer_valid = d[D2dStatusPeerValid];
    v.outstanding = d[D2dStatusOutstanding];
    v.oversub = d[D2dStatusOversub];
    rd(die, RegD2dReservation, d);
    v.reservation = d[23:0];
    rd(die, RegD2dHolding, d);
    v.holding = d[23:0];
    rd(die, RegD2dGrant, d);
    v.grant = d[23:0];
    v.grant_tag = d[D2dGrantTag+:2];
    rd(die, RegD2dPeerGuarantee, d);
    v.peer_guar = d[23:0];
    rd(die, RegD2dPeerDemand, d);
    v.peer_demand = d[23:0];
  endtask

  function string status_image(d2d_status_view_t v);
    return $sformatf("role %0d link %0b peer valid %0b outstanding %0b oversub %0b, R %0.3f W, holding %0.3f W, grant %0.3f W tag %0d, peer claims %0.3f/%0.3f W",
                     v.role, v.link_up, v.peer_valid, v.outstanding, v.oversub, watts(v.reservation),
                     watts(v.holding), watts(v.grant), v.grant_tag, watts(v.peer_guar), watts(v.peer_demand));
  endfunction

  // Inputs of the split from the registers the test wrote
  function kpc_split_in_t expected_inputs();
    kpc_split_in_t in;
    in.socket = env.monitor.socket;
    in.guar_primary = expected_guar(0);
    in.demand_primary = expected_demand(0);
    in.guar_secondary = expected_guar(1);
    in.demand_secondary = expected_demand(1);
    in.weight_primary = env.dies[0].regs.act.weight_primary;
    in.weight_secondary = env.dies[0].regs.act.weight_secondary;
    return in;
  endfunction

  // Guaranteed claim: the guarantees of the partitions in use, whatever they demand
  function longint expected_guar(int unsigned die);
    return env.dies[die].regs.guar_claim();
  endfunction

  // Total claim with no leakage and every core mapped: the demand of each
  // partition that takes part, or its floor claim at weight 0
  function longint expected_demand(int unsigned die);
    longint total = 0;
    kpc_die_mirror r = env.dies[die].regs;
    for (int unsigned p = 0; p < r.act.parts_in_use && p < DieParts; p++) begin
      if (r.part_cores(p) == 0) continue;
      if (r.act.part_weight[p] == 0) total += (r.act.demand[p] < r.act.guarantee[p]) ? r.act.demand[p] : r.act.guarantee[p];
      else total += r.act.demand[p];
    end
    return total;
  endfunction

  // Both dies' published limits at the reference split of the registers' claims
  function bit at_reference(output real err_primary, output real err_secondary);
    kpc_split_out_t ref_split = kpc_split_ref::split(expected_inputs());
    real s = real'(env.monitor.socket);
    real sec_socket = real'(env.dies[1].regs.act.socket_limit);
    real want_secondary = (ref_split.grant < sec_socket) ? ref_split.grant : sec_socket;
    err_primary = (real'(env.monitor.limits[0].limit_published) - ref_split.primary) / s;
    err_secondary = (real'(env.monitor.limits[1].limit_published) - want_secondary) / s;
    if (err_primary < 0.0) err_primary = -err_primary;
    if (err_secondary < 0.0) err_secondary = -err_secondary;
    return err_primary <= tolerance && err_secondary <= tolerance && !env.monitor.limits[0].running &&
           !env.monitor.limits[1].running;
  endfunction

  // Wait until both limits are at the reference split and stay there for
  // hold cycles, at most limit cycles from the start; return the first cycle
  // of the stretch that held, or 0 when none did
  task automatic wait_reference(longint unsigned from, longint unsigned limit, longint unsigned hold,
                                output longint unsigned reached);
    real ep, es;
    longint unsigned since = 0;
    bit in_run = 1'b0;
    reached = 0;
    while (env.cycle < from + limit + hold) begin
      @(env.sampled);
      if (at_reference(ep, es)) begin
        if (!in_run) since = env.cycle;
        in_run = 1'b1;
        if (env.cycle >= since + hold) begin
          reached = since;
          return;
        end
      end else in_run = 1'b0;
    end
  endtask

  function string reference_image();
    kpc_split_in_t in = expected_inputs();
    kpc_split_out_t out = kpc_split_ref::split(in);
    return $sformatf("reference split %0.3f W primary, %0.3f W secondary (%s); limits in force %0.3f and %0.3f W",
                     watts(longint'(out.primary)), watts(longint'(out.grant)), kpc_split_ref::image(in),
                     watts(env.monitor.limits[0].limit_published), watts(env.monitor.limits[1].limit_published));
  endfunction

  // Messages per control period over the periods that started at or after a cycle
  function void message_figures(string tag, longint unsigned from);
    int unsigned g, r, rs, n;
    env.xchg.steady_counts(from, g, r, rs, n);
    check(n > 0, $sformatf("%s: no whole control period to count messages in", tag));
    check(g <= 1 && r <= 2, $sformatf("%s: %0d grants and %0d reports in one control period in steady state", tag, g, r));
    $display("FIGURE %s: at most %0d grants and %0d reports per control period over %0d steady periods (target at most 1 and 2), %0d resends at most",
             tag, g, r, n, rs);
  endfunction

  // First cycle from which both sums stay within S until a cycle, 0 when they never do
  task automatic wait_within(longint unsigned last, output longint unsigned settled);
    settled = 0;
    while (env.cycle < last) begin
      @(env.sampled);
      if (env.monitor.last_applies && (env.monitor.last_limit_sum > env.monitor.socket ||
                                       env.monitor.last_budget_sum > env.monitor.socket)) settled = 0;
      else if (settled == 0) settled = env.cycle;
    end
  endtask

  // Final figures of the monitor, the grant checker and the report checker
  function void final_figures(string tag);
    env.monitor.figures(tag);
    env.xchg.figures(tag);
    env.reports.figures(tag);
    check(env.monitor.cycles_checked > 0, $sformatf("%s: the sum was never checked", tag));
    check(env.xchg.reports_sent > 0, $sformatf("%s: no report was sent", tag));
  endfunction

  // Wait until no counted exchange event has come for a number of cycles, at most until a cycle
  task automatic wait_counters_quiet(longint unsigned quiet, longint unsigned last);
    while (env.cycle < last && env.cycle < env.counters.last_event() + quiet) @(env.sampled);
  endtask

  // Read the four exchange counters of both dies against the bench's counts.
  // An event in the settle cycles before a read may not be in the counter
  // yet, and none after the read can be, so a read after that many quiet
  // cycles is exact. Where the link stalls or falls, a grant or resend can be
  // counted without a transfer, and sends_floor makes the bench's counts of
  // those a lower bound.
  task automatic check_counters(string when, bit sends_floor, output int unsigned exact);
    longint unsigned settle = 1000;
    exact = 0;
    for (int unsigned die = 0; die < 2; die++)
      for (int unsigned index = CntGrantSent; index <= CntLinkDown; index++) begin
        logic [31:0] data;
        longint unsigned read_at, lo, hi;
        bit floor_only = sends_floor && die == 0 && (index == CntGrantSent || index == CntResend);
        string more = floor_only ? " or more" : "";
        rd(die, counter_addr(index), data);
        read_at = env.dies[die].axi.last_read.hs_cycle;
        lo = env.counters.count(die, index, (read_at > settle) ? read_at - settle : 0);
        hi = env.counters.count(die, index, read_at + 8);
        if (lo == hi && !floor_only) exact++;
        check(longint'(data) >= lo && (floor_only || longint'(data) <= hi),
              $sformatf("%s: die %0d counter %0d reads %0d in cycle %0d, the bench counts %0d to %0d%s", when, die, index,
                        data, read_at, lo, hi, more));
      end
    progress($sformatf("%s: counters 128 to 131 of both dies checked, %0d of 8 exact", when, exact));
  endtask

  // Claims in the primary's status and in the primary's last publish against the registers
  task automatic check_claims(string when);
    d2d_status_view_t v;
    read_status(0, v);
    check(v.peer_guar == expected_guar(1) && v.peer_demand == expected_demand(1),
          $sformatf("%s: peer claims %0.3f/%0.3f W on the primary, expected %0.3f/%0.3f W from the secondary's registers",
                    when, watts(v.peer_guar), watts(v.peer_demand), watts(expected_guar(1)), watts(expected_demand(1))));
    check(env.xchg.cur.guar_primary == expected_guar(0) && env.xchg.cur.demand_primary == expected_demand(0),
          $sformatf("%s: primary claims %0.3f/%0.3f W at its last publish, expected %0.3f/%0.3f W from its registers",
                    when, watts(env.xchg.cur.guar_primary), watts(env.xchg.cur.demand_primary),
                    watts(expected_guar(0)), watts(expected_demand(0))));
  endtask
endclass
