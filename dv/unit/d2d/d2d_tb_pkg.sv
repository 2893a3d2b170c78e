// Die-to-die exchange testbench classes

package d2d_tb_pkg;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam longint PwrOnes = 64'hFFFFFF;
  localparam longint Watt = 1024;
  localparam int CutGuard = 2048;
  localparam int AllocMax = 1024;

  // Longest time from a split event to the grant or raise it gives
  localparam int SplitWindow = 300;

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint sat_sub(longint a, longint b);
    return (a > b) ? a - b : 0;
  endfunction

  function automatic longint pick(longint lo, longint hi);
    if (hi <= lo) return lo;
    return lo + longint'($urandom_range(32'(hi - lo), 0));
  endfunction

  function automatic bit chance(int per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic string watts(longint v);
    return $sformatf("%0d (%0.2f W)", v, real'(v) / 1024.0);
  endfunction

  `include "d2d_cover.svh"

  // Ports and inputs of one die in one cycle
  class die_obs;
    longint      cycle;
    bit          rst_n;
    bit          period;
    bit          cap_en;
    longint      socket;
    longint      plat;
    longint      s;
    d2d_regs_t   regs;
    longint      die_limit;
    bit          cut;
    bit          busy;
    bit          done;
    bit          cut_done;
    longint      claim_guar;
    longint      claim_total;
    d2d_tx_req_t tx;
    bit          ready;
    d2d_rx_t     rx;
    d2d_status_t status;
    d2d_evt_t    evt;
    longint      remaining;
    bit          cut_taken;
    bit          cut_ok;

    function void copy(die_obs o);
      cycle = o.cycle;
      rst_n = o.rst_n;
      period = o.period;
      cap_en = o.cap_en;
      socket = o.socket;
      plat = o.plat;
      s = o.s;
      regs = o.regs;
      die_limit = o.die_limit;
      cut = o.cut;
      busy = o.busy;
      done = o.done;
      cut_done = o.cut_done;
      claim_guar = o.claim_guar;
      claim_total = o.claim_total;
      tx = o.tx;
      ready = o.ready;
      rx = o.rx;
      status = o.status;
      evt = o.evt;
      remaining = o.remaining;
      cut_taken = o.cut_taken;
      cut_ok = o.cut_ok;
      after_reset = o.after_reset;
    endfunction

    bit          after_reset;

    // The first cycle after a reset counts as link-down
    function bit link();
      return rx.link_up && !after_reset;
    endfunction

    function bit sent();
      return rst_n && tx.valid && ready && rx.link_up;
    endfunction

    function bit received();
      return rst_n && link() && rx.valid;
    endfunction
  endclass

  // Split of S from the two dies' claims. A result that needs no division is exact; where the
  // specification leaves the share open (a weight of 0 with surplus left), it gives the range.
  class split_result;
    real g;
    bit  exact;
    bit  defined;
    real lo;
    real hi;
    bit  oversub;
    real guar_s;
    real guar_p;
  endclass

  function automatic split_result split_ref(longint s, longint gp, longint dp, longint gs,
                                            longint ds, int wp, int ws);
    split_result r;
    longint      x;
    longint      up;
    longint      us;
    longint      rest;
    real         share_s;
    real         share_p;
    r = new();
    r.defined = 1'b1;
    r.exact = 1'b0;
    r.oversub = 1'b0;

    // Cut both guarantees by a common fraction
    if (gp + gs > s) begin
      r.oversub = 1'b1;
      r.guar_s = real'(gs) * real'(s) / real'(gp + gs);
      r.guar_p = real'(s) - r.guar_s;
      r.g = r.guar_s;
      r.exact = (gs == 0 || gp == 0);
      r.lo = r.g;
      r.hi = r.g;
      return r;
    end
    r.guar_s = real'(gs);
    r.guar_p = real'(gp);
    x = s - gp - gs;
    up = max2(0, dp - gp);
    us = max2(0, ds - gs);

    // Weighted max-min over the unmet demands, then the rest by weight
    if (wp > 0 && ws > 0) begin
      if (up + us <= x) begin
        rest = x - up - us;
        r.g = real'(gs + us) + real'(rest) * real'(ws) / real'(wp + ws);
        r.exact = (rest == 0);
      end else begin
        share_s = real'(x) * real'(ws) / real'(wp + ws);
        share_p = real'(x) - share_s;
        if (share_s >= real'(us)) r.g = real'(gs + us);
        else if (share_p >= real'(up)) r.g = real'(gs + x - up);
        else r.g = real'(gs) + share_s;
      end
      r.lo = r.g;
      r.hi = r.g;
      return r;
    end

    // A die of weight 0 takes no share while the other die still wants some
    r.exact = 1'b1;
    if (wp == 0 && ws == 0) begin
      r.lo = real'(gs);
      r.hi = real'(gs + x);
    end else if (ws == 0) begin
      r.lo = real'(gs);
      r.hi = (up >= x || us == 0) ? real'(gs) : real'(gs + min2(us, x - up));
    end else begin
      r.hi = real'(gs + x);
      r.lo = (us >= x || up == 0) ? real'(gs + x) : real'(gs + us + max2(0, x - us - up));
    end
    r.g = r.lo;
    r.defined = (r.lo == r.hi);
    return r;
  endfunction

  // Split inputs from one split event on
  class snapshot;
    longint cycle;
    bit     start;
    longint s;
    longint gp;
    longint dp;
    longint gs;
    longint ds;
    int     wp;
    int     ws;

    function split_result split();
      return split_ref(s, gp, dp, gs, ds, wp, ws);
    endfunction

    function string describe();
      return $sformatf(
          "S %0d, primary guarantee %0d demand %0d, secondary guarantee %0d demand %0d, weights %0d/%0d",
          s, gp, dp, gs, ds, wp, ws);
    endfunction
  endclass

  // Allocator of one die at the exchange ports
  class alloc_model;
    string  name;
    bench_tally tally;
    bit     running;
    bit     is_cut;
    longint finish;
    longint limit_run;
    longint limit_pub;
    bit     pub_valid;
    bit     read_socket;
    bit     cut_ok;
    longint guar_run;
    longint total_run;
    longint guar_pub;
    longint total_pub;
    longint guar_next;
    longint total_next;
    int     dur_min;
    int     dur_max;
    int     cut_min;
    int     cut_max;
    bit     cut_taken;
    int     cuts_ignored;
    int     cuts_taken;
    int     allocations;

    function new(string name, bench_tally tally);
      this.name = name;
      this.tally = tally;
      dur_min = 60;
      dur_max = AllocMax;
      cut_min = 40;
      cut_max = AllocMax;
      guar_next = 0;
      total_next = 0;
      cuts_ignored = 0;
      cuts_taken = 0;
      allocations = 0;
      reset();
    endfunction

    function void reset();
      running = 1'b0;
      is_cut = 1'b0;
      pub_valid = 1'b0;
      limit_pub = 0;
      cut_ok = 1'b0;
      guar_pub = 0;
      total_pub = 0;
      read_socket = 1'b0;
      cut_taken = 1'b0;
    endfunction

    // Outputs in cycle now
    function bit busy(longint now);
      return running && now < finish;
    endfunction

    function bit done(longint now);
      return running && !is_cut && now == finish;
    endfunction

    function bit cut_done(longint now);
      return running && is_cut && now == finish;
    endfunction

    function longint claim_guar(longint now);
      return (running && now == finish) ? guar_run : guar_pub;
    endfunction

    function longint claim_total(longint now);
      return (running && now == finish) ? total_run : total_pub;
    endfunction

    // Advance over cycle o.cycle
    function void step(die_obs o);
      longint now;
      now = o.cycle;
      cut_taken = 1'b0;
      if (!o.rst_n) begin
        reset();
        return;
      end

      // Take the active socket limit in the cycle after the strobe
      if (read_socket) begin
        limit_run = min2(limit_run, o.socket);
        read_socket = 1'b0;
      end

      // Publish
      if (running && now == finish) begin
        running = 1'b0;
        limit_pub = limit_run;
        pub_valid = 1'b1;
        guar_pub = guar_run;
        total_pub = total_run;
        if (!is_cut) cut_ok = 1'b1;
      end

      if (o.period) begin
        if (running) begin
          if (is_cut) tally.fail($sformatf("%s: period strobe met a running cut", name));
          else tally.fail($sformatf("%s: period strobe met a running allocation", name));
          running = 1'b0;
        end
        cut_ok = 1'b0;
        if (o.cap_en) begin
          running = 1'b1;
          is_cut = 1'b0;
          finish = now + pick(dur_min, dur_max);
          limit_run = min2(o.plat, o.die_limit);
          read_socket = 1'b1;
          guar_run = guar_next;
          total_run = total_next;
          allocations++;
        end
      end else if (o.cut) begin
        if (running) tally.fail($sformatf("%s: cut requested while the allocator is busy", name));
        else if (o.cap_en && cut_ok) begin
          running = 1'b1;
          is_cut = 1'b1;
          finish = now + pick(cut_min, cut_max);
          limit_run = min2(o.socket, min2(o.plat, o.die_limit));
          guar_run = guar_pub;
          total_run = total_pub;
          cut_taken = 1'b1;
          cuts_taken++;
        end else cuts_ignored++;
      end
    endfunction
  endclass

  // Shadowed and direct registers of one die, as its kpc_cfg would drive them
  class die_regs;
    d2d_regs_t pend;
    d2d_regs_t act;
    d2d_regs_t pend_next;
    longint    socket_pend;
    longint    socket_act;
    longint    socket_next;
    bit        cap_en;

    function new();
      reset();
    endfunction

    function void reset();
      pend = '0;
      pend.role = RoleStandalone;
      pend.weight_primary = 8'd1;
      pend.weight_secondary = 8'd1;
      pend.peer_reserve = pwr_t'(PwrOnes);
      pend.uncapped_draw = pwr_t'(PwrOnes);
      pend.grant_step = pwr_t'(1024);
      pend.resend_interval = time_t'(4000);
      pend.silent_count = silent_count_t'(8);
      act = pend;
      pend_next = pend;
      cap_en = 1'b0;
    endfunction

    // Load the active copies at the end of a strobe cycle
    function void clock(bit strobe);
      if (strobe) begin
        act.role = pend.role;
        act.weight_primary = pend.weight_primary;
        act.weight_secondary = pend.weight_secondary;
        act.peer_reserve = pend.peer_reserve;
        act.grant_step = pend.grant_step;
        socket_act = socket_pend;
      end
      pend = pend_next;
      socket_pend = socket_next;
      act.uncapped_draw = pend_next.uncapped_draw;
      act.resend_interval = pend_next.resend_interval;
      act.silent_count = pend_next.silent_count;
    endfunction
  endclass

  // One direction of the sideband adapter
  class link_dir;
    d2d_msg_t msgs   [$];
    longint   arrive [$];
    longint   sent_at[$];
    longint   last_arrive;
    int       lat_min;
    int       lat_max;
    int       drop_per_mille;
    longint   drops;
    longint   carried;

    function new();
      lat_min = 2;
      lat_max = 10;
      drop_per_mille = 0;
      drops = 0;
      carried = 0;
      last_arrive = 0;
    endfunction

    function void flush();
      msgs.delete();
      arrive.delete();
      sent_at.delete();
    endfunction

    // Take a message from the sender, or lose it
    function bit push(d2d_msg_t m, longint now, bit force_drop);
      longint at;
      if (force_drop || chance(drop_per_mille)) begin
        drops++;
        return 1'b0;
      end
      at = max2(now + pick(lat_min, lat_max), last_arrive + 1);
      last_arrive = at;
      msgs.push_back(m);
      arrive.push_back(at);
      sent_at.push_back(now);
      carried++;
      return 1'b1;
    endfunction

    function bit head(longint now, output d2d_msg_t m, output longint sent);
      m = '0;
      sent = 0;
      if (msgs.size() == 0 || arrive[0] > now) return 1'b0;
      m = msgs[0];
      sent = sent_at[0];
      return 1'b1;
    endfunction

    function void pop();
      void'(msgs.pop_front());
      void'(arrive.pop_front());
      void'(sent_at.pop_front());
    endfunction

    function longint max_value();
      longint v;
      v = 0;
      foreach (msgs[i]) v = max2(v, longint'(msgs[i].value));
      return v;
    endfunction
  endclass

  // Expected one-cycle pulses, each in the cycle of its event or the next. An event that is
  // known only a cycle late may find its pulse already recorded.
  class pulse_check;
    string      what;
    bench_tally tally;
    longint     due  [$];
    longint     early[$];
    longint     seen;

    function new(string what, bench_tally tally);
      this.what = what;
      this.tally = tally;
      seen = 0;
    endfunction

    function void expect_at(longint cycle);
      foreach (early[i])
        if (early[i] == cycle || early[i] == cycle + 1) begin
          early.delete(i);
          return;
        end
      due.push_back(cycle);
    endfunction

    function void clear();
      due.delete();
      early.delete();
    endfunction

    function void step(longint now, bit pulse);
      tally.checks++;
      if (pulse) begin
        seen++;
        if (due.size() != 0 && due[0] <= now && now <= due[0] + 1) void'(due.pop_front());
        else early.push_back(now);
      end
      while (due.size() != 0 && due[0] + 1 < now) begin
        tally.fail($sformatf("%s missing for the event of cycle %0d", what, due[0]));
        void'(due.pop_front());
      end
      while (early.size() != 0 && early[0] + 1 < now) begin
        tally.fail($sformatf("%s pulsed in cycle %0d without its event", what, early[0]));
        void'(early.pop_front());
      end
    endfunction
  endclass

  // Primary: reservation, grants, resends and events against the specification
  class primary_checker;
    string            name;
    bench_tally       tally;
    d2d_cover         cov;
    int               die;
    bit               active;
    bit               act_cycle;
    bit               fresh;
    longint           now;

    longint           r;
    bit               flag;
    bit               out_v;
    int               out_tag;
    longint           out_val;
    int               tag_ctr;
    int               rtag;
    bit               raise;
    longint           last_val;
    int               last_tag;
    longint           peer_guar;
    longint           peer_dem;
    longint           own_guar;
    longint           own_dem;
    longint           r_pub;
    bit               r_pub_v;
    longint           r_run;
    bit               run_v;
    bit               tx_wait;
    longint           grant_cycle;
    longint           grant_left;
    longint           last_resend;
    int               resends;
    int               since_report;
    bit               resend_missed;
    longint           count_interval;
    bit               silent_unsure;
    snapshot          snaps         [$];
    longint           last_s;
    int               last_wp;
    int               last_ws;

    // State as it stood after the previous cycle, for the decisions taken in it
    longint           d_r;
    bit               d_ok;
    bit               d_flag;
    bit               d_link;
    bit               d_report;
    int               d_tag_ctr;
    int               d_rtag;
    bit               d_out_v;
    longint           d_out_val;
    bit               d_raise;
    longint           d_rif;
    longint           d_step;
    longint           last_publish;

    // Cut of the primary after a rise of R
    bit               cut_req;
    longint           cut_req_at;
    bit               cut_room;
    longint           cuts;
    longint           cut_started;
    longint           cut_published;
    longint           cut_dropped;

    // Liveness of a needed grant
    bit               need_check;
    longint           need_since;
    longint           need_bound;

    // Wrong-kind messages that a test sends on purpose
    bit               wrong_kind_ok;

    pulse_check       grant_sent;
    pulse_check       report_rx;
    pulse_check       link_lost;
    pulse_check       silent;

    real              worst_err;
    string            worst_text;
    longint           grants;
    longint           raises;
    longint           exact_grants;
    longint           approx_grants;
    longint           bound_grants;
    bit               raise_held;
    bit               tag_held;

    function new(string name, int die, bench_tally tally, d2d_cover cov);
      this.name = name;
      this.die = die;
      this.tally = tally;
      this.cov = cov;
      grant_sent = new({name, ": grant_sent event"}, tally);
      report_rx = new({name, ": report_rx event"}, tally);
      link_lost = new({name, ": link_lost event"}, tally);
      silent = new({name, ": silent event"}, tally);
      need_check = 1'b1;
      need_bound = 20000;
      wrong_kind_ok = 1'b0;
      worst_err = 0.0;
      grants = 0;
      raises = 0;
      exact_grants = 0;
      approx_grants = 0;
      bound_grants = 0;
      raise_held = 1'b0;
      tag_held = 1'b0;
      cuts = 0;
      cut_started = -1;
      cut_published = -1;
      cut_dropped = -1;
      reset_state();
      active = 1'b0;
    endfunction

    function void fail(string what);
      tally.fail($sformatf("%s: %s", name, what));
    endfunction

    // Die reset: tag counter and last grant 0 as well
    function void reset_state();
      tag_ctr = 0;
      rtag = 0;
      last_val = 0;
      last_tag = 0;
      peer_guar = 0;
      peer_dem = 0;
      own_guar = 0;
      own_dem = 0;
      r_pub_v = 1'b0;
      run_v = 1'b0;
      last_publish = -10;
      snaps.delete();
      activate(PwrOnes);
    endfunction

    // Role activation: R to the peer reservation, peer claims invalid, nothing outstanding
    function void activate(longint reserve);
      r = reserve;
      r_pub = 0;
      r_pub_v = 1'b1;
      run_v = 1'b0;
      cut_req = 1'b0;
      cut_room = 1'b0;
      flag = 1'b0;
      out_v = 1'b0;
      out_tag = 0;
      out_val = 0;
      raise = 1'b0;
      tx_wait = 1'b0;
      resends = 0;
      since_report = 0;
      resend_missed = 1'b0;
      silent_unsure = 1'b0;
      d_ok = 1'b0;
      need_since = -1;
      grant_sent.clear();
      report_rx.clear();
      link_lost.clear();
      silent.clear();
    endfunction

    // Least R read by the published and the running allocation
    function longint rif();
      longint v;
      v = PwrOnes + 1;
      if (r_pub_v) v = min2(v, r_pub);
      if (run_v) v = min2(v, r_run);
      return v;
    endfunction

    // R read by the running allocation or cut, otherwise by the published one
    function longint newest();
      if (run_v) return r_run;
      if (r_pub_v) return r_pub;
      return 0;
    endfunction

    // Request a cut when R has risen above the R of the newest run, and drop the request when
    // R falls back to it
    function void rise(longint from);
      if (r <= newest()) begin
        if (cut_req) cov.hit(CovPriCutFallBack);
        cut_req = 1'b0;
        return;
      end
      if (r <= from) return;
      if (!cut_req) begin
        cut_req_at = now;
        cut_room = 1'b0;
      end
      cut_req = 1'b1;
    endfunction

    // Split inputs from a cycle on. A report, a publish or a change of S starts a split;
    // new weights alone do not, but a split that runs across the change may read them.
    function void add_snapshot(longint cycle, longint s, int wp, int ws, bit start);
      snapshot sn;
      int      keep;
      sn = new();
      sn.cycle = cycle;
      sn.start = start;
      sn.s = s;
      sn.gp = own_guar;
      sn.dp = own_dem;
      sn.gs = peer_guar;
      sn.ds = peer_dem;
      sn.wp = wp;
      sn.ws = ws;
      snaps.push_back(sn);

      // Keep the last start that every later split decision may still come from
      keep = 0;
      foreach (snaps[i]) if (snaps[i].start && snaps[i].cycle <= cycle - SplitWindow) keep = i;
      repeat (keep) void'(snaps.pop_front());
    endfunction

    function snapshot latest();
      if (snaps.size() == 0) return null;
      return snaps[$];
    endfunction

    // Snapshots a split finishing at cycle d may come from
    function void candidates(longint d, output snapshot c[$]);
      int first;
      c.delete();
      first = 0;
      foreach (snaps[i]) if (snaps[i].start && snaps[i].cycle <= d - SplitWindow) first = i;
      foreach (snaps[i]) if (i >= first && snaps[i].cycle <= d) c.push_back(snaps[i]);
    endfunction

    // A split that needs a division may be off by 1% of S
    function real tolerance(longint s);
      real t;
      t = real'(s) / 100.0;
      return (t < 1.0) ? 1.0 : t;
    endfunction

    function real slack(split_result sr, longint s);
      return sr.exact ? 0.5 : tolerance(s);
    endfunction

    // Check a decided value against the split; 1 when a candidate matches
    function bit split_matches(longint g, longint d, string what, output snapshot match);
      snapshot     c       [$];
      split_result sr;
      real         best;
      string       text;
      bit          found;
      candidates(d, c);
      match = null;
      found = 1'b0;
      best = 1.0e30;
      text = "";
      foreach (c[i]) begin
        real err;
        sr = c[i].split();
        err = 0.0;
        if (real'(g) < sr.lo) err = sr.lo - real'(g);
        if (real'(g) > sr.hi) err = real'(g) - sr.hi;
        if (err <= slack(sr, c[i].s)) begin
          if (!found || err < best) begin
            best = err;
            match = c[i];
          end
          found = 1'b1;
          if (c[i].s > 0 && err / real'(c[i].s) > worst_err) begin
            worst_err = err / real'(c[i].s);
            worst_text = $sformatf("%s %0d in cycle %0d, %s", what, g, d, c[i].describe());
          end
        end
        if (sr.defined) text = {text, $sformatf(" [%s: split %0.1f]", c[i].describe(), sr.g)};
        else text = {text, $sformatf(" [%s: split %0.1f to %0.1f]", c[i].describe(), sr.lo, sr.hi)};
      end
      tally.checks++;
      if (found) begin
        sr = match.split();
        if (!sr.defined) bound_grants++;
        else if (sr.exact) exact_grants++;
        else approx_grants++;
      end else if (c.size() == 0) fail($sformatf("%s %0d with no split inputs", what, g));
      else fail($sformatf("%s %0d matches no split of%s", what, g, text));
      return found;
    endfunction

    // Whether a die's guaranteed claim needs a grant away from prev
    function bit guar_needs(split_result sr, longint prev, longint s, real tol);
      return (real'(prev) + tol < sr.guar_s) || (real'(s - prev) + tol < sr.guar_p);
    endfunction

    // Validate a grant decided in the previous cycle
    function void new_grant(die_obs o, die_obs p);
      int          tag;
      longint      g;
      longint      prev;
      snapshot     match;
      split_result sr;
      tag = int'(o.status.grant_tag);
      g = longint'(o.status.grant);
      tally.checks += 8;
      grants++;
      if (!d_ok) fail($sformatf("grant %0d decided in the cycle the role became active", g));
      if (!d_flag) fail($sformatf("grant %0d decided with the peer claims invalid", g));
      if (!d_link) fail($sformatf("grant %0d decided while link-up was low", g));
      if (d_report)
        fail($sformatf("grant %0d queued in the cycle in which a report arrived", g));
      if (tag != (d_tag_ctr + 1) % 4)
        fail($sformatf("grant tag %0d, expected the tag counter %0d plus 1", tag, d_tag_ctr));
      if (tag == d_rtag)
        fail($sformatf("grant tag %0d equals the tag of the latest report", tag));
      if (g > d_r) fail($sformatf("grant %s above R %s", watts(g), watts(d_r)));
      if (g > d_rif)
        fail($sformatf("grant %s above the reservation in force %s", watts(g), watts(d_rif)));
      if (split_matches(g, p.cycle, "grant", match)) begin
        sr = match.split();
        prev = d_out_v ? d_out_val : d_r;
        if (!d_raise && sr.defined && (g > prev ? g - prev : prev - g) <= d_step &&
            !guar_needs(sr, prev, match.s, -tolerance(match.s)))
          fail($sformatf("grant %s within the grant step %0d of %s, no raise or guarantee need",
                         watts(g), d_step, watts(prev)));
      end
      if (out_v) cov.hit(CovGrantSupersede);
      else cov.hit(CovGrantNew);
      if (g < d_r) cov.hit(CovGrantBelowR);
      if (g == d_r) cov.hit(CovGrantAtR);
      if (d_raise) cov.hit(CovGrantAfterRaise);
      if (p.cycle == last_publish + 1) cov.hit(CovGrantAtPublish);
      out_v = 1'b1;
      out_tag = tag;
      out_val = g;
      last_val = g;
      last_tag = tag;
      tag_ctr = tag;
      raise = 1'b0;
      tx_wait = 1'b1;
      grant_cycle = p.cycle;
      grant_left = -1;
      resends = 0;
      since_report = 0;
      resend_missed = 1'b0;
      silent_unsure = 1'b0;
      start_count(longint'(p.regs.resend_interval));
      grant_sent.expect_at(p.cycle);
    endfunction

    // Validate a raise of R decided in the previous cycle
    function void new_raise(die_obs o, die_obs p);
      longint  g;
      snapshot match;
      g = longint'(o.status.reservation);
      raises++;
      tally.checks += 4;
      if (!d_ok) fail("R raised in the cycle the role became active");
      if (!d_flag) fail($sformatf("R raised to %0d with the peer claims invalid", g));
      if (!d_link) fail($sformatf("R raised to %0d while link-up was low", g));
      if (d_report) fail($sformatf("R raised to %0d in the cycle in which a report arrived", g));
      void'(split_matches(g, p.cycle, "raise of R to", match));
      cov.hit(CovRaise);
      if (out_v) cov.hit(CovRaiseOutstanding);
      begin
        longint from;
        from = r;
        r = g;
        rise(from);
      end
      raise = 1'b1;
    endfunction

    // The interval is read at each send and resend, so a write applies from the next count
    function void start_count(longint interval);
      count_interval = interval;
    endfunction

    // Cycle of the next resend
    function longint resend_due();
      return ((resends == 0) ? grant_cycle : last_resend) + count_interval;
    endfunction

    // Check cycle o, with p the previous cycle
    function void step(die_obs o, die_obs p);
      bit     report;
      bit     ack;
      longint hold;
      int     tag;
      bit     link;
      longint s;
      now = o.cycle;

      if (!o.rst_n) begin
        reset_state();
        active = 1'b0;
        return;
      end
      if (o.regs.role != RolePrimary) begin
        if (active) reset_state();
        active = 1'b0;
        return;
      end

      // Activate the role
      if (!active) begin
        active = 1'b1;
        activate(longint'(o.regs.peer_reserve));
        cov.hit(CovRolePrimary, die);
        last_s = o.s;
        last_wp = int'(o.regs.weight_primary);
        last_ws = int'(o.regs.weight_secondary);
        start_count(longint'(o.regs.resend_interval));
        act_cycle = 1'b1;
      end else act_cycle = 1'b0;
      link = o.link();
      s = o.s;
      if (o.regs.silent_count != p.regs.silent_count && out_v) silent_unsure = 1'b1;

      // Decisions of the previous cycle, seen in the status
      if (!act_cycle) begin
        if (longint'(o.status.reservation) > r && d_ok) new_raise(o, p);
        if (o.status.grant_outstanding && (!out_v || int'(o.status.grant_tag) != out_tag))
          new_grant(o, p);
      end

      // Status against the model
      tally.checks += 6;
      if (!act_cycle) begin
        if (longint'(o.status.reservation) != r) begin
          fail($sformatf("R is %s, expected %s", watts(o.status.reservation), watts(r)));
          r = longint'(o.status.reservation);
        end
        if (o.status.peer_valid != flag)
          fail($sformatf("peer-claims-valid flag %0d, expected %0d", o.status.peer_valid, flag));
        if (o.status.grant_outstanding != out_v) begin
          fail($sformatf("grant outstanding %0d, expected %0d", o.status.grant_outstanding, out_v));
          out_v = o.status.grant_outstanding;
        end
        if (out_v && longint'(o.status.grant) != out_val)
          fail($sformatf("outstanding grant %0d, expected %0d", o.status.grant, out_val));
        if (!out_v && (longint'(o.status.grant) != last_val || int'(o.status.grant_tag) != last_tag))
          fail($sformatf("last grant %0d tag %0d, expected %0d tag %0d", o.status.grant,
                         o.status.grant_tag, last_val, last_tag));
        if (flag && (longint'(o.status.peer_guar) != peer_guar ||
                     longint'(o.status.peer_demand) != peer_dem))
          fail($sformatf("peer claims %0d/%0d, expected %0d/%0d", o.status.peer_guar,
                         o.status.peer_demand, peer_guar, peer_dem));
        if (o.status.role != RolePrimary) fail("status role is not primary");
        if (o.status.link_up != link) fail("status link-up differs from the port");
      end
      if (!flag && out_v) fail("grant outstanding with the peer claims invalid");

      // The boundary reads S - R with R as it stands at the start of the strobe cycle and S as
      // it stood in the cycle before
      if (o.period && !act_cycle) begin
        tally.checks++;
        if (longint'(o.die_limit) != sat_sub(p.s, r))
          fail($sformatf("die limit %s at the boundary, expected S %s - R %s",
                         watts(o.die_limit), watts(p.s), watts(r)));
        if (o.cap_en) begin
          cov.hit(CovPrimaryBoundary);
          if (r > s) cov.hit(CovPrimaryAtZero);
        end
      end
      if (!act_cycle) check_cut(o, p);

      // Transmit port
      tally.checks += 2;
      if (o.tx.valid && !link) fail("tx valid while link-up is low");
      if (o.sent()) begin
        if (o.tx.msg.kind != MsgGrant) fail("primary sent a report");
        else begin
          cov.hit(CovMsgGrant);
          if (o.tx.msg.guar != 0 || o.tx.msg.demand != 0) fail("grant with nonzero unused fields");
          if (!out_v) fail($sformatf("grant %0d sent with none outstanding", o.tx.msg.value));
          else if (int'(o.tx.msg.tag) != out_tag || longint'(o.tx.msg.value) != out_val)
            fail($sformatf("sent grant %0d tag %0d, outstanding %0d tag %0d", o.tx.msg.value,
                           o.tx.msg.tag, out_val, out_tag));
          if (!tx_wait) fail("grant sent with nothing waiting");
          if (out_v && grant_left < 0) grant_left = now;
        end
        tx_wait = 1'b0;
      end else if (tx_wait && link && o.ready && !o.tx.valid)
        fail("waiting grant not offered with link-up and ready high");

      // Receive port
      report = 1'b0;
      ack = 1'b0;
      if (o.received()) begin
        if (o.rx.msg.kind != MsgReport) begin
          if (!wrong_kind_ok) fail("primary received a grant");
          cov.hit(CovMsgWrongKind);
        end else begin
          report = 1'b1;
          hold = longint'(o.rx.msg.value);
          tag = int'(o.rx.msg.tag);
          ack = flag && out_v && tag == out_tag && hold == out_val;
        end
      end

      // Resend and silent peer
      if (o.evt.resend) begin
        longint gap;
        tally.checks++;
        if (!out_v || !link) fail("resend with no grant outstanding or the link down");
        else if (ack) fail("resend in the cycle of the acknowledgement");
        else begin
          gap = now - ((resends == 0) ? grant_cycle : last_resend);
          if (gap != count_interval)
            fail($sformatf("resend %0d cycles after the %s, interval %0d at the start of the count",
                           gap, resends == 0 ? "grant was sent" : "last resend", count_interval));
          cov.hit(CovResend);
          if (report) cov.hit(CovRxWithResend);
          resends++;
          if (report) since_report = 0;
          since_report++;
          if (since_report == int'(o.regs.silent_count) && !silent_unsure) silent.expect_at(now);
          last_resend = now;
          tx_wait = 1'b1;
          start_count(longint'(o.regs.resend_interval));
        end
      end else if (out_v && link && !ack && !resend_missed && now > resend_due()) begin
        fail($sformatf("no resend %0d cycles after the %s (interval %0d)",
                       now - (resends == 0 ? grant_cycle : last_resend),
                       resends == 0 ? "grant" : "last resend", o.regs.resend_interval));
        resend_missed = 1'b1;
      end
      if (report) report_rx.expect_at(now);
      if (p.rst_n && p.link() && !link && p.regs.role == RolePrimary && !act_cycle)
        link_lost.expect_at(now);
      grant_sent.step(now, o.evt.grant_sent);
      report_rx.step(now, o.evt.report_rx);
      link_lost.step(now, o.evt.link_lost);
      if (silent_unsure) silent.clear();
      else silent.step(now, o.evt.silent);
      tally.checks++;
      if (o.evt.link_down != !link)
        fail($sformatf("link_down event %0d with link-up %0d", o.evt.link_down, link));
      if (o.evt.silent) cov.hit(CovSilent);
      check_oversub(o);

      // Save the state for the decisions of this cycle
      d_ok = !act_cycle;
      d_r = r;
      d_flag = flag;
      d_link = link;
      d_report = report;
      d_tag_ctr = tag_ctr;
      d_rtag = rtag;
      d_out_v = out_v;
      d_out_val = out_val;
      d_raise = raise;
      d_rif = rif();
      d_step = longint'(o.regs.grant_step);
      if (raise && d_rif < r && !raise_held) begin
        raise_held = 1'b1;
        cov.hit(CovRaiseWaits);
      end
      if (!raise) raise_held = 1'b0;

      // Publish, of a boundary allocation or a cut
      if (o.done || o.cut_done) begin
        last_publish = now;
        if (run_v) begin
          r_pub = r_run;
          r_pub_v = 1'b1;
        end
        if (o.cut_done) cut_published = now;
        run_v = 1'b0;
      end
      if (o.done) begin
        own_guar = o.claim_guar;
        own_dem = o.claim_total;
      end

      // A boundary or a cut reads the newest R and drops the request
      if (o.period) begin
        if (cut_req) begin
          cov.hit(CovPriCutDropped);
          if (cut_room) cov.hit(CovPriCutRoom);
          cut_dropped = now;
        end
        cut_req = 1'b0;
      end
      if (o.period && o.cap_en) begin
        r_run = r;
        run_v = 1'b1;
      end
      if (o.cut) cut_req = 1'b0;
      if (o.cut_taken) begin
        r_run = r;
        run_v = 1'b1;
        cuts++;
        cut_started = now;
      end

      // Link-down
      if (!link) begin
        if (p.link()) begin
          if (tx_wait) cov.hit(CovDownTransfer);
          if (out_v) cov.hit(CovDownOutstanding);
          else if (raise) cov.hit(CovDownRaise);
          else if (flag) cov.hit(CovDownIdle);
        end
        r = max2(r, longint'(o.regs.peer_reserve));
        flag = 1'b0;
        out_v = 1'b0;
        raise = 1'b0;
        tx_wait = 1'b0;
        end else if (report) begin
        cov.hit(CovMsgReport);
        if (!flag) begin
          r = hold;
          tag_ctr = tag;
          flag = 1'b1;
          cov.hit(CovRxFirst);
        end else if (ack) begin
          r = hold;
          out_v = 1'b0;
          tx_wait = 1'b0;
          cov.hit(CovRxAck);
        end else if (out_v) begin
          r = max2(r, hold);
          cov.hit(CovRxNoAck);
          if (tag == out_tag) cov.hit(CovRxTagOtherHolding);
        end else begin
          r = hold;
          cov.hit(CovRxNoGrant);
        end
        rtag = tag;
        peer_guar = longint'(o.rx.msg.guar);
        peer_dem = longint'(o.rx.msg.demand);
        since_report = 0;
      end
      rise(d_r);

      // Record the split inputs
      if (s != last_s || snaps.size() == 0)
        add_snapshot(now, s, int'(o.regs.weight_primary), int'(o.regs.weight_secondary), 1'b1);
      else if (int'(o.regs.weight_primary) != last_wp || int'(o.regs.weight_secondary) != last_ws)
        add_snapshot(now, s, int'(o.regs.weight_primary), int'(o.regs.weight_secondary), 1'b0);
      if (report || o.done)
        add_snapshot(now + 1, s, int'(o.regs.weight_primary), int'(o.regs.weight_secondary), 1'b1);
      last_s = s;
      last_wp = int'(o.regs.weight_primary);
      last_ws = int'(o.regs.weight_secondary);

      check_need(o);
    endfunction

    // A cut starts in the first cycle the start conditions hold while a request waits, and
    // reads S - R with R as it stands at the start of the cycle
    function void check_cut(die_obs o, die_obs p);
      tally.checks++;
      if (o.cut) begin
        tally.checks += 6;
        if (!cut_req)
          fail($sformatf("cut with no rise of R waiting (R %0d, newest run read %0d)", r,
                         newest()));
        if (!o.cap_en) fail("cut with capping disabled");
        if (o.busy) fail("cut while the allocator is busy");
        if (o.period) fail("cut in a period strobe cycle");
        if (o.remaining < CutGuard)
          fail($sformatf("cut with %0d cycles left before the boundary", o.remaining));
        if (!o.cut_taken && o.cap_en && !o.busy && !o.period)
          fail("cut before a boundary allocation published in this period");
        if (longint'(o.die_limit) != sat_sub(p.s, r) && longint'(o.die_limit) != sat_sub(o.s, r))
          fail($sformatf("die limit %s at the cut, expected S %s - R %s", watts(o.die_limit),
                         watts(o.s), watts(r)));
        cov.hit(CovPriCut);
        return;
      end
      if (!cut_req || !o.cap_en || o.busy || o.period || !o.cut_ok) return;
      if (o.remaining < CutGuard) begin
        cut_room = 1'b1;
        return;
      end
      fail($sformatf("cut not started with the allocator idle (R %s risen in cycle %0d above %s, %0d cycles left)",
                     watts(r), cut_req_at, watts(newest()), o.remaining));
      cut_req = 1'b0;
    endfunction

    // Oversubscription status and event against the latest settled split
    function void check_oversub(die_obs o);
      snapshot     sn;
      split_result sr;
      sn = latest();
      if (o.evt.oversub) cov.hit(CovOversub);
      if (!flag || sn == null || sn.cycle > now - SplitWindow) return;
      sr = sn.split();
      tally.checks++;
      if (o.status.oversub != sr.oversub)
        fail($sformatf("oversub status %0d, expected %0d for %s", o.status.oversub, sr.oversub,
                       sn.describe()));
      if (o.evt.oversub && !sr.oversub) fail("oversubscription event with the claims fitting");
    endfunction

    // A grant that the latest split needs must come
    function void check_need(die_obs o);
      snapshot     sn;
      split_result sr;
      longint      prev;
      bit          need;
      real         tol;
      sn = latest();
      need = 1'b0;
      if (flag && o.link() && o.cap_en && sn != null && sn.cycle <= now - SplitWindow) begin
        sr = sn.split();
        tol = slack(sr, sn.s);
        prev = out_v ? out_val : r;
        if (sr.defined)
          need = raise || (real'(prev) > sr.g + tol + real'(o.regs.grant_step)) ||
              (real'(prev) + tol + real'(o.regs.grant_step) < sr.g) ||
              guar_needs(sr, prev, sn.s, tol);
      end
      if (need && !raise && (tag_ctr + 1) % 4 == rtag) begin
        if (!tag_held) cov.hit(CovGrantTagHeld);
        tag_held = 1'b1;
      end else tag_held = 1'b0;
      if (!need || !need_check) begin
        need_since = -1;
        return;
      end
      if (need_since < 0) need_since = now;
      if (now - need_since > need_bound) begin
        fail($sformatf(
             "a grant was needed for %0d cycles and none came (R %0d, grant %0d %0s, split %0.1f of %s)",
             now - need_since, r, out_val, out_v ? "outstanding" : "acknowledged", sn.split().g,
             sn.describe()));
        need_since = now;
      end
    endfunction

    // Restart the liveness bound after a disturbance
    function void disturb();
      need_since = -1;
    endfunction
  endclass

  // Secondary: grants taken, holding, cuts and reports against the specification
  class secondary_checker;
    string      name;
    bench_tally tally;
    d2d_cover   cov;
    alloc_model alloc;
    bit         active;
    longint     now;

    longint     latest_val;
    int         latest_tag;
    longint     pub_grant;
    bit         pub_unknown;
    longint     run_grant;
    bit         busy;
    bit         run_is_cut;
    int         run_epoch;
    bit         run_capped;
    bit         bounded;
    int         epoch;
    bit         report_wait;
    bit         cut_wait;
    bit         stale_since_reset;
    longint     guar_pub;
    longint     total_pub;
    longint     reports;
    longint     cuts;
    bit         wrong_kind_ok;
    longint     ud;
    pulse_check link_lost;
    int         die;

    function new(string name, int die, bench_tally tally, d2d_cover cov, alloc_model alloc);
      this.name = name;
      this.die = die;
      this.tally = tally;
      this.cov = cov;
      this.alloc = alloc;
      link_lost = new({name, ": link_lost event"}, tally);
      reports = 0;
      cuts = 0;
      wrong_kind_ok = 1'b0;
      reset_state();
      active = 1'b0;
    endfunction

    function void fail(string what);
      tally.fail($sformatf("%s: %s", name, what));
    endfunction

    function void reset_state();
      latest_val = 0;
      latest_tag = 0;
      pub_grant = 0;
      pub_unknown = 1'b0;
      busy = 1'b0;
      bounded = 1'b0;
      epoch = 0;
      report_wait = 1'b0;
      cut_wait = 1'b0;
      stale_since_reset = 1'b0;
      guar_pub = 0;
      total_pub = 0;
      link_lost.clear();
    endfunction

    function longint holding();
      return max2(max2(pub_grant, busy ? run_grant : 0), latest_val);
    endfunction

    // Limit the budgets in force allow, for the safety rule
    function longint in_force();
      return busy ? max2(pub_grant, run_grant) : pub_grant;
    endfunction

    function void queue_report(d2d_cov_e cause);
      report_wait = 1'b1;
      cov.hit(cause);
    endfunction

    function void step(die_obs o, die_obs p);
      bit     link;
      longint g;
      longint limit;
      longint old_latest;
      now = o.cycle;
      if (!o.rst_n) begin
        reset_state();
        active = 1'b0;
        return;
      end
      if (o.regs.role != RoleSecondary) begin
        if (o.done || o.cut_done) stale_since_reset = 1'b1;
        active = 1'b0;
        return;
      end
      link = o.link();
      ud = longint'(o.regs.uncapped_draw);

      // Activate the role
      if (!active) begin
        active = 1'b1;
        busy = alloc.running;
        bounded = 1'b0;
        epoch++;
        pub_unknown = stale_since_reset;
        cut_wait = 1'b0;
        guar_pub = alloc.guar_pub;
        total_pub = alloc.total_pub;
        cov.hit(CovRoleSecondary, die);
        if (link) queue_report(CovCauseRole);
        return;
      end

      // Limit the allocator reads
      tally.checks += 3;
      if ((o.period && o.cap_en) || o.cut) begin
        if (longint'(o.die_limit) != latest_val)
          fail($sformatf("die limit %s at the %s, latest grant %s", watts(o.die_limit),
                         o.period ? "boundary" : "cut", watts(latest_val)));
      end
      if (o.cut) begin
        cuts++;
        if (!o.cap_en) fail("cut with capping disabled");
        if (o.busy) fail("cut while the allocator is busy");
        if (o.period) fail("cut in a period strobe cycle");
        if (o.remaining < CutGuard)
          fail($sformatf("cut with %0d cycles left before the boundary", o.remaining));
        if (!cut_wait) fail($sformatf("cut with no lower grant waiting (latest %0d, published %0d)",
                                      latest_val, pub_grant));
        cov.hit(CovCut);
        if (o.done) cov.hit(CovCutAtPublish);
      end

      // A waiting cut starts in the first cycle the allocator can take it
      if (cut_wait && !o.cut && o.cap_en && !o.busy && !o.period && o.cut_ok &&
          o.remaining >= CutGuard) begin
        fail($sformatf("cut not started with the allocator idle (grant %0d, published %0d, %0d cycles left)",
                       latest_val, pub_grant, o.remaining));
        cut_wait = 1'b0;
      end

      // Status
      tally.checks += 3;
      if (longint'(o.status.grant) != latest_val || int'(o.status.grant_tag) != latest_tag)
        fail($sformatf("status grant %0d tag %0d, latest %0d tag %0d", o.status.grant,
                       o.status.grant_tag, latest_val, latest_tag));
      if (pub_unknown ? longint'(o.status.holding) < lower_reported() :
                        longint'(o.status.holding) != reported())
        fail($sformatf("status holding %0d, expected %0d", o.status.holding, reported()));
      if (o.status.role != RoleSecondary) fail("status role is not secondary");
      if (o.status.link_up != link) fail("status link-up differs from the port");
      if (o.status.reservation != 0 || o.status.peer_valid || o.status.grant_outstanding ||
          o.status.oversub || o.status.peer_guar != 0 || o.status.peer_demand != 0)
        fail("status shows a primary field on the secondary");

      // Report leaving
      tally.checks += 2;
      if (o.tx.valid && !link) fail("tx valid while link-up is low");
      if (o.sent()) begin
        reports++;
        if (o.tx.msg.kind != MsgReport) fail("secondary sent a grant");
        else begin
          longint v;
          v = longint'(o.tx.msg.value);
          if (!report_wait) fail("report sent with no report event");
          if (int'(o.tx.msg.tag) != latest_tag)
            fail($sformatf("report tag %0d, latest grant tag %0d", o.tx.msg.tag, latest_tag));
          if (pub_unknown) begin
            if (v < lower_reported())
              fail($sformatf("report holding %s below %s", watts(v), watts(lower_reported())));
          end else if (v != reported())
            fail($sformatf("report holding %s, expected %s (%s)", watts(v), watts(reported()),
                           bounded ? "bounded" : "not bounded"));
          if (longint'(o.tx.msg.guar) != guar_pub || longint'(o.tx.msg.demand) != total_pub)
            fail($sformatf("report claims %0d/%0d, published %0d/%0d", o.tx.msg.guar,
                           o.tx.msg.demand, guar_pub, total_pub));
          if (!bounded) cov.hit(CovReportUnbounded);
        end
        report_wait = 1'b0;
      end else if (report_wait && link && o.ready && !o.tx.valid)
        fail("waiting report not offered with link-up and ready high");

      // Events
      tally.checks++;
      if (o.evt.grant_sent || o.evt.resend || o.evt.report_rx || o.evt.silent || o.evt.oversub)
        fail("primary event on the secondary");
      if (o.evt.link_down != !link) fail("link_down event differs from link-up");
      if (p.rst_n && p.link() && !link && p.regs.role == RoleSecondary) link_lost.expect_at(now);
      link_lost.step(now, o.evt.link_lost);

      // Publish first
      if (o.done || o.cut_done) begin
        if (busy) begin
          pub_grant = run_grant;
          pub_unknown = 1'b0;
        end
        busy = 1'b0;
        guar_pub = o.claim_guar;
        total_pub = o.claim_total;
        if (o.cap_en && run_capped && run_epoch == epoch) bounded = 1'b1;
        if (link) queue_report(o.done ? CovCausePublish : CovCauseCutPublish);
        else if (o.cut_done) cov.hit(CovCutLinkDown);
      end

      // Boundary reads the grant as it stood
      old_latest = latest_val;
      if (o.period) begin
        if (cut_wait) cov.hit(CovCutDeferred);
        cut_wait = 1'b0;
        if (o.cap_en) begin
          busy = 1'b1;
          run_is_cut = 1'b0;
          run_grant = old_latest;
          run_epoch = epoch;
          run_capped = 1'b1;
        end else if (link) queue_report(CovCauseBoundaryUncapped);
      end
      if (o.cut_taken) begin
        busy = 1'b1;
        run_is_cut = 1'b1;
        run_grant = old_latest;
        run_epoch = epoch;
        run_capped = 1'b1;
      end
      if (o.cut) cut_wait = 1'b0;

      // Grant arriving
      if (o.received()) begin
        if (o.rx.msg.kind != MsgGrant) begin
          if (!wrong_kind_ok) fail("secondary received a report");
          cov.hit(CovMsgWrongKind);
        end else begin
          g = longint'(o.rx.msg.value);
          if (g == latest_val && int'(o.rx.msg.tag) == latest_tag) cov.hit(CovTakeRepeated);
          latest_val = g;
          latest_tag = int'(o.rx.msg.tag);
          queue_report(CovCauseGrant);
          if (o.period) cov.hit(CovTakeAtBoundary);
          if (o.done || o.cut_done) cov.hit(CovTakeAtPublish);
          limit = busy ? run_grant : pub_grant;
          if (o.cap_en && g < limit) begin
            cut_wait = 1'b1;
            cov.hit(CovTakeBelowLimit);
          end else if (g >= limit) begin
            if (cut_wait) cov.hit(CovCutCancelled);
            cut_wait = 1'b0;
            if (o.cap_en && g > limit) cov.hit(CovTakeAboveLimit);
          end
        end
      end

      // Capping, link and role events
      if (o.cap_en != p.cap_en) begin
        bounded = 1'b0;
        epoch++;
        cut_wait = 1'b0;
        if (link) queue_report(o.cap_en ? CovCauseCapEnable : CovCauseCapDisable);
      end
      if (link && !p.link()) queue_report(CovCauseLinkUp);
      if (!link) begin
        if (report_wait) cov.hit(CovReportFlushed);
        if (report_wait && p.link()) cov.hit(CovDownTransfer);
        report_wait = 1'b0;
        if (p.link() && busy && run_is_cut) cov.hit(CovDownCut);
      end
    endfunction

    function longint reported();
      return bounded ? holding() : max2(holding(), ud);
    endfunction

    function longint lower_reported();
      return max2(max2(busy ? run_grant : 0, latest_val), ud);
    endfunction
  endclass

  // Safety rule and reservation across the two dies
  class safety_checker;
    bench_tally       tally;
    d2d_cover         cov;
    primary_checker   pchk;
    secondary_checker schk;
    alloc_model       palloc;
    alloc_model       salloc;
    longint           now;

    bit               p_bounded;
    int               p_epoch;
    int               p_run_epoch;
    bit               s_capped;
    longint           rec_start;
    longint           rec_r;
    longint           pub_start;
    longint           pub_r;
    bit               pub_v;
    bit               rec_v;
    bit               cut_seen;
    longint           cut_lo;
    longint           cut_hi;
    longint           cut_checks;

    bit               fall_open;
    longint           fall_cycle;
    bit               fall_quiet;
    bit               uncap_open;
    longint           uncap_cycle;
    bit               heard;
    longint           heard_cycle;
    bit               uncap_quiet;
    longint           fall_bound;
    longint           uncap_bound;

    longint           rule_checks;
    longint           cover_checks;
    longint           windows_fall;
    longint           windows_uncap;
    longint           longest_fall;
    longint           longest_uncap;

    function new(bench_tally tally, d2d_cover cov);
      this.tally = tally;
      this.cov = cov;
      rule_checks = 0;
      cover_checks = 0;
      windows_fall = 0;
      windows_uncap = 0;
      longest_fall = 0;
      longest_uncap = 0;
      cut_checks = 0;
      fall_bound = 30000;
      uncap_bound = 12000;
      clear();
    endfunction

    function void bind_dies(primary_checker pchk, secondary_checker schk, alloc_model palloc,
                            alloc_model salloc);
      this.pchk = pchk;
      this.schk = schk;
      this.palloc = palloc;
      this.salloc = salloc;
      clear();
    endfunction

    function void clear();
      p_bounded = 1'b0;
      p_epoch = 0;
      s_capped = 1'b0;
      pub_v = 1'b0;
      rec_v = 1'b0;
      cut_seen = 1'b0;
      fall_open = 1'b0;
      uncap_open = 1'b0;
      heard = 1'b0;
    endfunction

    // A lost message, link-down or reset lengthens a window
    function void disturb();
      fall_quiet = 1'b0;
      uncap_quiet = 1'b0;
    endfunction

    function longint secondary_use(die_obs os);
      if (!schk.bounded) return longint'(os.regs.uncapped_draw);
      return salloc.running ? max2(salloc.limit_pub, salloc.limit_run) : salloc.limit_pub;
    endfunction

    // Check cycle now after the die checkers; report_sent is the send cycle of a report
    // delivered to the primary in this cycle, or -1
    function void step(die_obs op, die_obs pp, die_obs os, die_obs ps, longint report_sent,
                       longint in_flight);
      longint sec_use;
      longint lp;
      longint s;
      now = op.cycle;
      if (!op.rst_n || !os.rst_n || op.regs.role != RolePrimary ||
          os.regs.role != RoleSecondary) begin
        clear();
        return;
      end
      s = op.s;
      sec_use = secondary_use(os);

      // Primary bounded since its last capping change
      if (op.cap_en != pp.cap_en || pp.regs.role != RolePrimary) begin
        p_epoch++;
        p_bounded = 1'b0;
      end
      if (op.period && op.cap_en) begin
        rec_v = 1'b1;
        rec_start = now;
        rec_r = pchk.d_r;
        p_run_epoch = p_epoch;
      end

      // A run that started before this checker saw both roles counts for nothing
      if (op.done || op.cut_done) begin
        pub_start = rec_start;
        pub_r = rec_r;
        pub_v = rec_v;
        rec_v = 1'b0;
        if (op.done && op.cap_en && p_run_epoch == p_epoch) p_bounded = 1'b1;
      end

      // A cut of the primary publishes S - R of its read
      if (op.cut_done && cut_seen) begin
        cut_seen = 1'b0;
        cut_checks++;
        tally.checks++;
        if (palloc.limit_pub < cut_lo || palloc.limit_pub > cut_hi)
          tally.fail($sformatf("safety: primary limit %s after its cut, expected S - R %s of the R %s it read",
                               watts(palloc.limit_pub), watts(cut_hi), watts(pub_r)));
      end

      // A cut may start in the cycle of a publish
      if (op.cut_taken) begin
        cut_seen = 1'b1;
        rec_v = 1'b1;
        rec_start = now;
        rec_r = pchk.d_r;
        cut_lo = sat_sub(min2(op.s, pp.s), rec_r);
        cut_hi = sat_sub(max2(op.s, pp.s), rec_r);
      end
      if (schk.bounded) s_capped = 1'b1;

      // Windows open
      if (s < pp.s && pp.rst_n) begin
        if (!fall_open) windows_fall++;
        fall_open = 1'b1;
        fall_cycle = now;
        fall_quiet = 1'b1;
        if (palloc.running && !palloc.is_cut) cov.hit(CovFallInAlloc);
        if (salloc.running && salloc.is_cut) cov.hit(CovFallInCut);
        if (pchk.raise) cov.hit(CovFallRaise);
      end
      // A higher uncapped-draw bound counts only from the next report, like a disable, but
      // the specification gives no bound for that window
      if ((!os.cap_en && ps.cap_en) || (!schk.bounded &&
                                        os.regs.uncapped_draw > ps.regs.uncapped_draw)) begin
        windows_uncap++;
        uncap_open = 1'b1;
        uncap_cycle = now;
        heard = 1'b0;
        uncap_quiet = !os.cap_en && ps.cap_en;
        if (palloc.running) cov.hit(CovUncapInAlloc);
      end
      if (uncap_open && !heard) begin
        if (!op.link() || (report_sent >= 0 && report_sent > uncap_cycle)) begin
          heard = 1'b1;
          heard_cycle = now;
        end
      end

      // Windows close at a primary publish
      if ((op.done || op.cut_done) && pub_v) begin
        if (op.done && fall_open && pub_start > fall_cycle && pub_r >= sec_use && pub_r <= s) begin
          fall_open = 1'b0;
          longest_fall = max2(longest_fall, now - fall_cycle);
        end
        if (uncap_open && heard && pub_start > heard_cycle && pub_r >= sec_use) begin
          uncap_open = 1'b0;
          longest_uncap = max2(longest_uncap, now - uncap_cycle);
        end
      end

      // Windows end within their bounds when nothing is lost. An uncapped secondary acknowledges
      // no lower grant, so it lengthens a fall window.
      if (!schk.bounded) fall_quiet = 1'b0;
      tally.checks++;
      if (fall_open && fall_quiet && now - fall_cycle > fall_bound) begin
        tally.fail($sformatf("safety: fall window of cycle %0d still open after %0d cycles (R %0d, S %0d, secondary use %0d)",
                             fall_cycle, now - fall_cycle, pchk.r, s, sec_use));
        fall_quiet = 1'b0;
      end
      if (uncap_open && uncap_quiet && now - uncap_cycle > uncap_bound) begin
        tally.fail($sformatf("safety: uncapped window of cycle %0d still open after %0d cycles (R %0d, bound %0d)",
                             uncap_cycle, now - uncap_cycle, pchk.r, sec_use));
        uncap_quiet = 1'b0;
      end

      // Reservation covers the secondary's holding and every grant in flight
      if (pchk.active) begin
        longint need;
        need = max2(schk.holding(), in_flight);
        if (pchk.out_v) need = max2(need, pchk.out_val);

        // Without a report the primary can only count on the peer reservation
        if (!pchk.flag) need = min2(need, longint'(op.regs.peer_reserve));
        cover_checks++;
        tally.checks++;
        if (longint'(op.status.reservation) < need)
          tally.fail($sformatf("safety: R %s below a grant the secondary may take %s (holding %0d, in flight %0d)",
                               watts(op.status.reservation), watts(need), schk.holding(), in_flight));
      end

      // Limits in force within S
      if (!p_bounded || !s_capped || fall_open || uncap_open || !palloc.pub_valid) return;
      lp = palloc.limit_pub;
      rule_checks++;
      tally.checks++;
      if (schk.bounded) begin
        if (lp + sec_use > s)
          tally.fail($sformatf("safety: primary limit %s plus secondary limit %s above S %s",
                               watts(lp), watts(sec_use), watts(s)));
      end else if (lp + sec_use > s && lp != 0)
        tally.fail($sformatf("safety: primary limit %s plus uncapped draw %s above S %s",
                             watts(lp), watts(sec_use), watts(s)));
      else cov.hit(CovSafetyUnbounded);
    endfunction
  endclass

endpackage
