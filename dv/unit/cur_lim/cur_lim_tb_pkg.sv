// Current-limit unit reference model

package cur_lim_tb_pkg;
  import kpc_pkg::*;

  localparam int NC = KpcDefaultCfg.NumCores;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;
  localparam int RingDepth = KpcDefaultCfg.RingDepth;
  // Fewest records the socket projection extrapolates from, two domains
  localparam int ProjMinRecords = (2 * CPD < NC) ? 2 * CPD : NC;
  // Fewest records a domain projection extrapolates from, outside and after a throttled window
  localparam int DomMinRecords = (CPD < 2) ? CPD : 2;
  localparam int DomMinRecordsThr = 1;

  // Fixed latencies of the specification, counted from the triggering cycle
  localparam int RailLatency = 4;
  localparam int SockEvalDelay = 3;
  localparam int WinDelay = 4;
  localparam int CapStartDelay = 12;
  localparam int CapStep = 37;
  localparam int AllowStoreDelay = 36;
  localparam int SustPwrDelay = 2;
  localparam longint unsigned PwrPerCurCode = 5242;

  // Port arrays of the unit
  typedef dom_regs_t [ND-1:0] dom_regs_pins_t;
  typedef dom_state_t [ND-1:0] dom_state_pins_t;
  typedef vcode_t [ND-1:0] vcode_pins_t;
  typedef vr_req_t [ND-1:0] vr_req_pins_t;
  typedef vr_rsp_t [ND-1:0] vr_rsp_pins_t;

  // Inputs of one cycle
  class cur_inputs;
    bit est_valid;
    int est_core;
    int est_total;
    int est_dyn;
    bit window;
    bit bucket;
    int vcode[ND];
    int boot_vcode[ND];
    bit vr_req[ND];
    int vr_code[ND];
    bit vr_ack[ND];
    int peak_limit[ND];
    int sust_limit[ND];
    int cap_min[ND];
    int cap_max[ND];
    int plat;
    int hyst;
    int sust_window;
    int bucket_windows;

    // Pin values of the registers, records, state and handshakes
    function glob_regs_t glob_pins();
      glob_regs_t pins;
      pins = '0;
      pins.peak_hyst = cur_t'(hyst);
      pins.sust_window = 7'(sust_window);
      pins.bucket_windows = 16'(bucket_windows);
      return pins;
    endfunction

    function est_rec_t est_pins();
      est_rec_t pins;
      pins.valid = est_valid;
      pins.core = core_idx_t'(est_core);
      pins.total = pwr_core_t'(est_total);
      pins.dyn = pwr_core_t'(est_dyn);
      return pins;
    endfunction

    function dom_regs_pins_t dom_regs_pins();
      dom_regs_pins_t pins;
      for (int d = 0; d < ND; d++) begin
        pins[d] = '0;
        pins[d].peak_limit = cur_t'(peak_limit[d]);
        pins[d].sust_limit = cur_t'(sust_limit[d]);
        pins[d].cap_min = pwr_t'(cap_min[d]);
        pins[d].cap_max = pwr_t'(cap_max[d]);
      end
      return pins;
    endfunction

    function dom_state_pins_t dom_state_pins();
      dom_state_pins_t pins;
      for (int d = 0; d < ND; d++) begin
        pins[d] = '0;
        pins[d].vcode = vcode_t'(vcode[d]);
        pins[d].ratio = ratio_t'(d);
      end
      return pins;
    endfunction

    function vcode_pins_t boot_vcode_pins();
      vcode_pins_t pins;
      for (int d = 0; d < ND; d++) pins[d] = vcode_t'(boot_vcode[d]);
      return pins;
    endfunction

    function vr_req_pins_t vr_req_pins();
      vr_req_pins_t pins;
      for (int d = 0; d < ND; d++) begin
        pins[d].req = vr_req[d];
        pins[d].code = vcode_t'(vr_code[d]);
      end
      return pins;
    endfunction

    function vr_rsp_pins_t vr_rsp_pins();
      vr_rsp_pins_t pins;
      for (int d = 0; d < ND; d++) pins[d].ack = vr_ack[d];
      return pins;
    endfunction
  endclass

  // Regulator handshakes as the sequencer runs them. A request driven with its
  // acknowledge in the last cycle was taken at the edge, so the state code now
  // shows the requested code and the request is down. With rate 0 only the
  // directed cases move the handshakes.
  class regulator;
    int rate;
    int wait_cycles[ND];

    function void step(cur_inputs in, vr_req_pins_t req, vr_rsp_pins_t rsp, bit boot_at_state);
      for (int d = 0; d < ND; d++) begin
        if (req[d].req && rsp[d].ack) begin
          in.vcode[d] = int'(req[d].code);
          in.vr_req[d] = 0;
          wait_cycles[d] = $urandom_range(0, 8);
        end else if (rate == 0) begin
          continue;
        end else if (wait_cycles[d] > 0) begin
          wait_cycles[d]--;
        end else if (in.vr_req[d]) begin
          in.vr_ack[d] = 1;
        end else if (in.vr_ack[d]) begin
          in.vr_ack[d] = 0;
        end else if ($urandom_range(0, 999) < rate) begin
          in.vr_req[d] = 1;
          in.vr_code[d] = $urandom_range(100, 255);
          if ($urandom_range(0, 49) == 0) in.vr_code[d] = $urandom_range(0, 99);
          wait_cycles[d] = $urandom_range(0, 60);
        end
      end
      // The older directed cases set the state code alone and keep their voltage
      if (boot_at_state) foreach (in.boot_vcode[d]) in.boot_vcode[d] = in.vcode[d];
    endfunction
  endclass

  typedef enum int {
    EvRail,
    EvCur,
    EvSock,
    EvSockEval,
    EvWin,
    EvClose,
    EvCapStart,
    EvAllowStore,
    EvSustShow
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    int dom;
    int value;
    bit set;
    bit clr;
    longint unsigned cap;
    longint unsigned limit_pwr;
    bit has_cap;
  } ev_t;

  // Socket evaluation of one record, compared in its cycle 3
  typedef struct {
    longint sum;
    longint base;
    longint count;
    // Domain projection times DomProjScale, with each record floor
    longint dom_proj;
    longint dom_proj_thr;
  } sock_eval_t;

  // A multiple of every record count of a domain, so that projections are whole
  function automatic longint dom_proj_scale();
    longint f = 1;
    for (int k = 2; k <= CPD; k++) f *= k;
    return f;
  endfunction

  localparam longint DomProjScale = dom_proj_scale();

  // Domain projection max(0, b + (c - b) * CPD / max(m, floor)) times DomProjScale
  function automatic longint dom_proj(longint c, longint b, int m, int floor);
    longint p;
    int k;
    if (m == 0) return DomProjScale * b;
    k = (m < floor) ? floor : m;
    p = DomProjScale * b + (c - b) * DomProjScale * CPD / k;
    return (p < 0) ? 0 : p;
  endfunction

  // Model written from the current-limit specification
  class cur_model;
    // Visible outputs
    bit rail[ND];
    bit sock;
    int dom_cur[ND];
    longint unsigned cap[ND];
    longint unsigned sust_pwr[ND];
    bit cap_valid[ND];
    bit sust[ND];

    // Stored allowances, current units
    longint unsigned allow[ND];
    bit allow_valid[ND];
    bit allow_active[ND];

    // Internal state
    bit known[ND];
    int total[NC];
    longint unsigned cycle;
    longint unsigned live_cur[ND];
    longint unsigned snap_cur[ND];
    longint unsigned acc[ND];
    longint unsigned sock_base;
    int sock_count;
    longint unsigned sock_dom_base[ND];
    int sock_dom_count[ND];
    bit sock_seen;
    bit sock_thr_last;
    longint unsigned sock_close_at[$];
    longint unsigned sock_close_sum[$];
    // Platform limit and hysteresis of the previous cycle, which the socket check reads
    int plat_prev;
    int hyst_prev;
    sock_eval_t sock_evals[longint unsigned];
    bit bucket_pend;
    int window_used;
    ev_t events[longint unsigned][$];

    // Coverage
    int n_rail_boot;
    int n_rail_lower;
    int n_rail_known;
    int n_take;
    int n_rail_set;
    int n_rail_clr;
    int n_rail_hold;
    int n_rail_vzero;
    int n_rail_vzero_clr;
    int n_sock_set;
    int n_sock_clr;
    int n_sock_proj_set;
    int n_sock_close_hold;
    int n_sock_close_over;
    int n_sock_set_wins;
    int n_sock_dom_set;
    int n_sock_thr_set;
    int n_cur_sat;
    int n_closes;
    int n_restart;
    int n_active;
    int n_cap_min;
    int n_cap_max;
    int n_cap_limit;
    int n_allow_limit;
    int n_full_ring;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (rail[d]) begin
        known[d] = 0;
        rail[d] = 0;
        dom_cur[d] = 0;
        cap[d] = 0;
        sust_pwr[d] = 0;
        cap_valid[d] = 0;
        sust[d] = 0;
        allow[d] = 0;
        allow_valid[d] = 0;
        allow_active[d] = 0;
        acc[d] = 0;
        snap_cur[d] = 0;
        live_cur[d] = 0;
      end
      foreach (total[c]) total[c] = 0;
      sock = 0;
      sock_base = 0;
      sock_count = 0;
      foreach (sock_dom_base[d]) begin
        sock_dom_base[d] = 0;
        sock_dom_count[d] = 0;
      end
      sock_seen = 0;
      sock_thr_last = 0;
      sock_close_at.delete();
      sock_close_sum.delete();
      plat_prev = 0;
      hyst_prev = 0;
      sock_evals.delete();
      cycle = 0;
      bucket_pend = 0;
      bucket_val.delete();
      window_used = 0;
      events.delete();
    endfunction

    function void schedule(longint unsigned at, ev_t ev);
      events[at].push_back(ev);
    endfunction

    function longint unsigned dom_power(int d);
      longint unsigned p = 0;
      for (int j = 0; j < CPD; j++) p += total[d*CPD+j];
      return p;
    endfunction

    function longint unsigned cap_out(int d, int cap_max);
      return cap_valid[d] ? cap[d] : longint'(cap_max);
    endfunction

    // Messages of the outputs that differ from the model
    string mismatches[$];

    // Compare every output with the model
    function void compare(logic [ND-1:0] peak_thr, cur_t [ND-1:0] dom_cur_pins,
                          pwr_t [ND-1:0] dom_cap, pwr_t [ND-1:0] dom_sust_pwr,
                          logic [ND-1:0] sust_active, bit check_caps, int driven_cap_max[ND]);
      for (int d = 0; d < ND; d++) begin
        if (peak_thr[d] !== (rail[d] | sock))
          mismatches.push_back($sformatf("peak_thr[%0d] %b expected rail %b socket %b", d,
                                         peak_thr[d], rail[d], sock));
        if (dom_cur_pins[d] !== cur_t'(dom_cur[d]))
          mismatches.push_back($sformatf("dom_cur[%0d] %0d expected %0d", d, dom_cur_pins[d],
                                         dom_cur[d]));
        if (check_caps && dom_cap[d] !== pwr_t'(cap_out(d, driven_cap_max[d])))
          mismatches.push_back($sformatf("dom_cap[%0d] %0d expected %0d", d, dom_cap[d],
                                         cap_out(d, driven_cap_max[d])));
        if (dom_sust_pwr[d] !== pwr_t'(sust_pwr[d]))
          mismatches.push_back($sformatf("dom_sust_pwr[%0d] %0d expected %0d", d, dom_sust_pwr[d],
                                         sust_pwr[d]));
        if (check_caps && sust_active[d] !== sust[d])
          mismatches.push_back($sformatf("sust_active[%0d] %b expected %b", d, sust_active[d],
                                         sust[d]));
      end
    endfunction

    // Apply results that become visible in this cycle
    function void show(cur_inputs in);
      bit sock_set;
      bit sock_clr;
      if (!events.exists(cycle)) return;
      sock_set = 0;
      sock_clr = 0;
      foreach (events[cycle][k]) begin
        ev_t ev = events[cycle][k];
        case (ev.kind)
          EvRail: begin
            if (ev.value != 0 && rail[ev.dom]) n_rail_vzero_clr++;
            if (ev.set) rail[ev.dom] = 1;
            else if (ev.clr) rail[ev.dom] = 0;
          end
          EvCur: dom_cur[ev.dom] = ev.value;
          // A set of the evaluation in a close cycle wins over the release
          EvSock: begin
            sock_set |= ev.set;
            sock_clr |= ev.clr;
          end
          EvSustShow: begin
            sust_pwr[ev.dom] = ev.limit_pwr;
            if (ev.has_cap) begin
              cap[ev.dom] = ev.cap;
              cap_valid[ev.dom] = 1;
              sust[ev.dom] = ev.set;
            end
          end
          default: ;
        endcase
      end
      if (sock_set && sock_clr && sock) n_sock_set_wins++;
      if (sock_set) sock = 1;
      else if (sock_clr) sock = 0;
    endfunction

    // Sum of the newest count buckets of domain d
    longint unsigned bucket_val[$][ND];

    function longint unsigned newest_sum(int d, int count);
      longint unsigned s = 0;
      for (int k = 0; k < count && k < bucket_val.size(); k++) s += bucket_val[k][d];
      return s;
    endfunction

    // Voltage code of every check: the boot code until the first acknowledge
    // is taken, then the state code, and the requested code while a request
    // is open and lower
    function int check_code(cur_inputs pins, int d);
      int base;
      base = known[d] ? pins.vcode[d] : pins.boot_vcode[d];
      if (pins.vr_req[d] && pins.vr_code[d] < base) return pins.vr_code[d];
      return base;
    endfunction

    // Inputs as the checks see them, the check code in place of the state code
    function cur_inputs check_view(cur_inputs pins);
      cur_inputs view;
      view = new pins;
      foreach (view.vcode[d]) view.vcode[d] = check_code(pins, d);
      if (pins.est_valid) begin
        int d = pins.est_core / CPD;
        if (!known[d]) n_rail_boot++;
        else n_rail_known++;
        if (view.vcode[d] < (known[d] ? pins.vcode[d] : pins.boot_vcode[d])) n_rail_lower++;
      end
      return view;
    endfunction

    // A rail is known from the edge that takes its first acknowledge
    function void take_acks(cur_inputs pins);
      foreach (known[d]) begin
        if (pins.vr_req[d] && pins.vr_ack[d]) begin
          known[d] = 1;
          n_take++;
        end
      end
    endfunction

    // Power of a current at a voltage code, rounded down
    function longint unsigned to_power(longint unsigned current, int code);
      return (current * longint'(code) * PwrPerCurCode) >> 16;
    endfunction

    // Process the inputs of this cycle, ahead of the clock edge
    function void edge_step(cur_inputs pins);
      cur_inputs in = check_view(pins);

      // Limit and allowance power of one domain per cycle, in index order from the first
      // cycle after reset, with the clamps of the same cycle
      begin
        ev_t lp;
        longint unsigned c;
        lp.kind = EvSustShow;
        lp.dom = int'(cycle % ND);
        lp.limit_pwr = to_power(in.sust_limit[lp.dom], in.vcode[lp.dom]);
        lp.has_cap = allow_valid[lp.dom];
        lp.set = allow_active[lp.dom];
        c = to_power(allow[lp.dom], in.vcode[lp.dom]);
        if (lp.has_cap) begin
          if (c < in.cap_min[lp.dom]) begin
            c = in.cap_min[lp.dom];
            n_cap_min++;
          end
          if (c > in.cap_max[lp.dom]) begin
            c = in.cap_max[lp.dom];
            n_cap_max++;
          end
          if (c > lp.limit_pwr) begin
            c = lp.limit_pwr;
            n_cap_limit++;
          end
        end
        lp.cap = c;
        schedule(cycle + SustPwrDelay, lp);
      end

      // Rail evaluation of a record
      if (in.est_valid) begin
        int d;
        longint unsigned p;
        longint unsigned lim;
        longint unsigned rel;
        ev_t ev;
        d = in.est_core / CPD;
        total[in.est_core] = in.est_total;
        p = dom_power(d);
        lim = (in.peak_limit[d] < in.plat) ? in.peak_limit[d] : in.plat;
        rel = (lim > in.hyst) ? lim - in.hyst : 0;
        // Domain current at the record's code, and the socket sum with it
        begin
          longint unsigned c;
          longint unsigned sum;
          ev_t se;
          if (in.vcode[d] == 0) begin
            c = 0;
          end else begin
            c = (25 * p) / (2 * in.vcode[d]);
            if (c > 65535) begin
              c = 65535;
              n_cur_sat++;
            end
          end
          live_cur[d] = c;
          sum = 0;
          foreach (live_cur[k]) sum += live_cur[k];
          // Records of the window so far, this one included, at most one per core
          if (sock_count < NC) sock_count++;
          if (sock_dom_count[d] < CPD) sock_dom_count[d]++;
          // Both domain projections, the floor is chosen in cycle 3
          begin
            sock_eval_t sv;
            sv.sum = longint'(sum);
            sv.base = longint'(sock_base);
            sv.count = sock_count;
            sv.dom_proj = 0;
            sv.dom_proj_thr = 0;
            for (int k = 0; k < ND; k++) begin
              sv.dom_proj += dom_proj(longint'(live_cur[k]), longint'(sock_dom_base[k]),
                                      sock_dom_count[k], DomMinRecords);
              sv.dom_proj_thr += dom_proj(longint'(live_cur[k]), longint'(sock_dom_base[k]),
                                          sock_dom_count[k], DomMinRecordsThr);
            end
            sock_evals[cycle + SockEvalDelay] = sv;
          end
          se.kind = EvSockEval;
          schedule(cycle + SockEvalDelay, se);
        end
        ev.kind = EvRail;
        ev.dom = d;
        ev.value = 0;
        // No voltage, no current: code 0 clears
        if (in.vcode[d] == 0) begin
          ev.set = 0;
          ev.clr = 1;
          ev.value = 1;
          n_rail_vzero++;
        end else begin
          ev.set = (25 * p > 2 * lim * in.vcode[d]);
          ev.clr = !ev.set && (25 * p <= 2 * rel * in.vcode[d]);
          if (ev.set) n_rail_set++;
          else if (ev.clr) n_rail_clr++;
          else n_rail_hold++;
        end
        schedule(cycle + RailLatency, ev);
      end

      // Window currents, every record up to the strobe included
      if (in.window) begin
        ev_t ev;
        foreach (snap_cur[d]) snap_cur[d] = live_cur[d];
        // The window's socket and domain currents are the bases of the next projections
        sock_base = 0;
        foreach (live_cur[d]) sock_base += live_cur[d];
        sock_count = 0;
        foreach (live_cur[d]) begin
          sock_dom_base[d] = live_cur[d];
          sock_dom_count[d] = 0;
        end
        sock_close_at.push_back(cycle + WinDelay);
        sock_close_sum.push_back(sock_base);
        ev.kind = EvWin;
        schedule(cycle + WinDelay, ev);
      end
      if (in.bucket) bucket_pend = 1;

      // Socket flag seen from one window close to the next, both included
      if (sock_close_at.size() > 0 && sock_close_at[0] == cycle) begin
        longint unsigned sw;
        longint unsigned rel;
        ev_t res;
        void'(sock_close_at.pop_front());
        sw = sock_close_sum.pop_front();
        sock_thr_last = sock_seen || sock;
        sock_seen = sock;
        // Release at the close once the window's sum is at the release limit of the cycle before
        rel = (plat_prev > hyst_prev) ? plat_prev - hyst_prev : 0;
        res.kind = EvSock;
        res.set = 0;
        res.clr = (sw <= rel);
        if (sock && res.clr) n_sock_clr++;
        if (sock && !res.clr && sw <= plat_prev) n_sock_close_hold++;
        if (sock && sw > plat_prev) n_sock_close_over++;
        schedule(cycle + 1, res);
      end else begin
        sock_seen = sock_seen || sock;
      end

      // Work due in this cycle
      if (events.exists(cycle)) begin
        foreach (events[cycle][k]) begin
          ev_t ev = events[cycle][k];
          case (ev.kind)
            // The limit is the platform limit of the cycle before the evaluation
            EvSockEval: begin
              longint lim;
              longint s;
              longint b;
              longint n;
              longint dp;
              bit proj_over;
              bit dom_over;
              sock_eval_t sv;
              ev_t res;
              sv = sock_evals[cycle];
              sock_evals.delete(cycle);
              lim = plat_prev;
              s = sv.sum;
              b = sv.base;
              n = (sv.count < ProjMinRecords) ? ProjMinRecords : sv.count;
              // Socket projection b + (s - b) * NC / max(n, 8), after a throttled window only
              proj_over = sock_thr_last && ((s - b) * NC > n * (lim - b));
              // Sum of the domain projections, its floor from the last window's flag
              dp = sock_thr_last ? sv.dom_proj_thr : sv.dom_proj;
              dom_over = dp > DomProjScale * lim;
              res.kind = EvSock;
              res.set = (s > lim) || dom_over || proj_over;
              res.clr = 0;
              if (res.set) n_sock_set++;
              if ((dom_over || proj_over) && s <= lim) n_sock_proj_set++;
              if (dom_over && s <= lim) n_sock_dom_set++;
              if (proj_over && !dom_over && s <= lim) n_sock_thr_set++;
              schedule(cycle + 1, res);
            end
            EvWin: begin
              ev_t cl;
              for (int d = 0; d < ND; d++) begin
                ev_t cu;
                acc[d] += snap_cur[d];
                if (acc[d] > 64'hFFFF_FFFF) acc[d] = 64'hFFFF_FFFF;
                cu.kind = EvCur;
                cu.dom = d;
                cu.value = int'(snap_cur[d]);
                schedule(cycle + 1, cu);
              end
              cl.kind = EvClose;
              schedule(cycle + 1, cl);
            end
            EvClose: begin
              if (bucket_pend) begin
                bucket_pend = 0;
                close_bucket(in);
              end
            end
            EvCapStart: begin
              longint unsigned l;
              longint unsigned nw;
              longint unsigned r;
              longint unsigned wln;
              longint unsigned h;
              longint unsigned q;
              ev_t st;
              l = in.sust_limit[ev.dom];
              nw = in.bucket_windows;
              r = newest_sum(ev.dom, ev.value - 1);
              wln = longint'(ev.value) * l * nw;
              h = (wln > r) ? wln - r : 0;
              if (h > 64'hFFFF_FFFF) h = 64'hFFFF_FFFF;
              q = (nw == 0) ? l : h / nw;
              if (q >= l) begin
                if (q > l) n_allow_limit++;
                q = l;
              end
              if (q < l) n_active++;
              st.kind = EvAllowStore;
              st.dom = ev.dom;
              st.cap = q;
              st.set = (q < l);
              schedule(cycle + AllowStoreDelay, st);
            end
            // Stored at the end of this cycle, read by conversions from the next one
            EvAllowStore: begin
              allow[ev.dom] = ev.cap;
              allow_valid[ev.dom] = 1;
              allow_active[ev.dom] = ev.set;
            end
            default: ;
          endcase
        end
        events.delete(cycle);
      end
      take_acks(pins);
      plat_prev = in.plat;
      hyst_prev = in.hyst;
      cycle++;
    endfunction

    // Close the bucket: newest entry first, at most the ring depth kept
    function void close_bucket(cur_inputs in);
      int w;
      int n;
      int we;
      longint unsigned entry[ND];
      w = in.sust_window;
      if (w < 1) w = 1;
      if (w > RingDepth) w = RingDepth;
      if (w != window_used) begin
        bucket_val.delete();
        window_used = w;
        n_restart++;
      end
      foreach (entry[d]) begin
        entry[d] = acc[d];
        acc[d] = 0;
      end
      bucket_val.push_front(entry);
      if (bucket_val.size() > RingDepth) void'(bucket_val.pop_back());
      if (bucket_val.size() == RingDepth) n_full_ring++;
      n_closes++;
      n = bucket_val.size();
      we = (n < w) ? n + 1 : w;
      for (int d = 0; d < ND; d++) begin
        ev_t ev;
        ev.kind = EvCapStart;
        ev.dom = d;
        ev.value = we;
        schedule(cycle + CapStartDelay + CapStep * d, ev);
      end
    endfunction
  endclass

endpackage
