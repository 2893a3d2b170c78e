// Allocator unit testbench classes

package alloc_tb_pkg;
  import kpc_pkg::*;

  // Full size, or the reduced size of the proofs and the layout with ALLOC_REDUCED
`ifdef ALLOC_REDUCED
  localparam kpc_cfg_t TbCfg = '{
      NumCores: 8,
      NumDomains: 2,
      CoresPerDomain: 4,
      NumParts: 2,
      NumEvents: 16,
      NumTaps: 63,
      NumSensors: 8,
      BootRatio: 20,
      WindowCycles: 400,
      PeriodWindows: 100,
      BucketWindows: 1000,
      DispatchReset: 15,
      RingDepth: 64
  };
`else
  localparam kpc_cfg_t TbCfg = KpcDefaultCfg;
`endif

  localparam int NP = TbCfg.NumParts;
  localparam int NC = TbCfg.NumCores;
  localparam int ND = TbCfg.NumDomains;
  localparam int CPD = TbCfg.CoresPerDomain;
  localparam bit FullSize = (NP == MaxParts) && (NC == MaxCores);
  localparam int CoreMax = 65535;
  localparam int PwrMax = 24'hFFFFFF;
  localparam int BoundCycles = 2000;
  // Worst case from the strobe to done_o when the averages arrive early, and the cycles
  // from a late avg_valid_i pulse to done_o, both from the allocation specification
  localparam int WorstCycles = 1024;
  localparam int LateAvgCycles = 714;

  // Port arrays of the unit
  typedef part_regs_t [NP-1:0] part_pins_t;
  typedef part_idx_t [NC-1:0] core_map_pins_t;
  typedef pwr_core_t [NC-1:0] core_pins_t;
  typedef pwr_t [ND-1:0] dom_pins_t;

  // One allocation: the active registers and the unit inputs around its strobe
  class alloc_case;
    string name;
    int parts_in_use;
    int policy;
    int socket_limit;
    int plat_limit;
    int die_limit;
    int demand[NP];
    int weight[NP];
    int guarantee[NP];
    int cap[NP];
    int rank[NP];
    int core_map[NC];
    int core_avg[NC];
    int core_leak[NC];
    int headroom;
    int dom_cap[ND];
    int dom_sust[ND];
    int avg_delay;
    bit stale_avg;
    bit drop_cap_en;
    int drop_cycle;
    bit disturb;
    int disturb_cycle;

    function new(string name = "case");
      this.name = name;
      parts_in_use = NP;
      policy = 0;
      socket_limit = PwrMax;
      plat_limit = PwrMax;
      die_limit = PwrMax;
      headroom = 0;
      avg_delay = 10;
      stale_avg = 0;
      drop_cap_en = 0;
      drop_cycle = 0;
      disturb = 0;
      disturb_cycle = 0;
      foreach (demand[p]) begin
        demand[p] = 0;
        weight[p] = 1;
        guarantee[p] = 0;
        cap[p] = PwrMax;
        rank[p] = p;
      end
      foreach (core_map[c]) begin
        core_map[c]  = c % NP;
        core_avg[c]  = 0;
        core_leak[c] = 0;
      end
      foreach (dom_cap[d]) begin
        dom_cap[d]  = PwrMax;
        dom_sust[d] = PwrMax;
      end
    endfunction

    // Pin values of the active registers and inputs of the case
    function glob_regs_t glob_pins();
      glob_regs_t pins;
      pins              = '0;
      pins.cap_en       = 1'b1;
      pins.policy       = policy_e'(policy);
      pins.parts_in_use = 4'(parts_in_use);
      pins.socket_limit = pwr_t'(socket_limit);
      pins.headroom     = 8'(headroom);
      return pins;
    endfunction

    function part_pins_t part_pins();
      part_pins_t pins;
      for (int p = 0; p < NP; p++) begin
        pins[p].demand    = pwr_t'(demand[p]);
        pins[p].weight    = 8'(weight[p]);
        pins[p].guarantee = pwr_t'(guarantee[p]);
        pins[p].cap       = pwr_t'(cap[p]);
        pins[p].rank      = part_idx_t'(rank[p]);
      end
      return pins;
    endfunction

    function core_map_pins_t core_map_pins();
      core_map_pins_t pins;
      for (int c = 0; c < NC; c++) pins[c] = part_idx_t'(core_map[c]);
      return pins;
    endfunction

    function core_pins_t core_leak_pins();
      core_pins_t pins;
      for (int c = 0; c < NC; c++) pins[c] = pwr_core_t'(core_leak[c]);
      return pins;
    endfunction

    function core_pins_t core_avg_pins();
      core_pins_t pins;
      for (int c = 0; c < NC; c++) pins[c] = pwr_core_t'(core_avg[c]);
      return pins;
    endfunction

    function dom_pins_t dom_cap_pins();
      dom_pins_t pins;
      for (int d = 0; d < ND; d++) pins[d] = pwr_t'(dom_cap[d]);
      return pins;
    endfunction

    function dom_pins_t dom_sust_pins();
      dom_pins_t pins;
      for (int d = 0; d < ND; d++) pins[d] = pwr_t'(dom_sust[d]);
      return pins;
    endfunction

    // Print the case so that a failure can be reproduced by hand
    function void describe();
      $display(
          "  case %s: policy %0d parts %0d socket_limit %0d plat_limit %0d die_limit %0d headroom %0d avg_delay %0d",
          name, policy, parts_in_use, socket_limit, plat_limit, die_limit, headroom, avg_delay);
      $display("  stale_avg %0b drop_cap_en %0b at %0d, disturb %0b at %0d", stale_avg,
               drop_cap_en, drop_cycle, disturb, disturb_cycle);
      for (int p = 0; p < NP; p++) begin
        $display("  partition %0d: demand %0d weight %0d guarantee %0d cap %0d rank %0d", p,
                 demand[p], weight[p], guarantee[p], cap[p], rank[p]);
      end
      for (int c = 0; c < NC; c++) begin
        $display("  core %0d: partition %0d average %0d leakage %0d", c, core_map[c], core_avg[c],
                 core_leak[c]);
      end
      for (int d = 0; d < ND; d++) begin
        $display("  domain %0d: cap %0d sustained %0d", d, dom_cap[d], dom_sust[d]);
      end
    endfunction

    // Draw a value in [lo, hi]
    static function int range(int lo, int hi);
      return lo + int'($urandom_range(hi - lo));
    endfunction

    // Fill every field at random, with a mix of typical and corner values
    function void randomize_all();
      int limit_w;
      int g_style;
      int cap_style;
      parts_in_use = range(1, NP);
      // Let a reduced build see a register value beyond its partitions now and then
      if (!FullSize && range(0, 7) == 0) parts_in_use = range(NP + 1, MaxParts);
      policy = range(0, 2);
      limit_w = range(20, 500);
      socket_limit = limit_w * 1024 + range(0, 1023);
      case (range(
          0, 3
      ))
        0: plat_limit = range(socket_limit / 2, socket_limit);
        default: plat_limit = socket_limit + range(0, 200000);
      endcase
      if (plat_limit > PwrMax) plat_limit = PwrMax;

      g_style   = range(0, 3);
      cap_style = range(0, 2);
      for (int p = 0; p < NP; p++) begin
        int l;
        l = (socket_limit < plat_limit) ? socket_limit : plat_limit;
        case (range(
            0, 5
        ))
          0: demand[p] = 0;
          1: demand[p] = range(0, 4096);
          2: demand[p] = range(0, l);
          3: demand[p] = range(l / 4, 2 * l);
          4: demand[p] = range(0, PwrMax);
          default: demand[p] = range(0, l / 2);
        endcase
        case (range(
            0, 7
        ))
          0: weight[p] = 0;
          1: weight[p] = 255;
          default: weight[p] = range(1, 255);
        endcase
        case (g_style)
          0: guarantee[p] = range(0, l / 8);
          1: guarantee[p] = range(0, l / 3);
          2: guarantee[p] = range(0, 2 * l);
          default: guarantee[p] = (range(0, 1) == 0) ? 0 : range(0, l / 4);
        endcase
        case (cap_style)
          0: cap[p] = PwrMax;
          1: cap[p] = range(0, l);
          default: cap[p] = (range(0, 1) == 0) ? PwrMax : range(l / 8, l / 2);
        endcase
        rank[p] = range(0, 7);
      end

      for (int c = 0; c < NC; c++) begin
        case (range(
            0, 15
        ))
          0: core_map[c] = range(0, MaxParts - 1);
          default: core_map[c] = range(0, parts_in_use - 1);
        endcase
        case (range(
            0, 7
        ))
          0: core_avg[c] = 0;
          1: core_avg[c] = range(60000, CoreMax);
          default: core_avg[c] = range(0, 20 * 1024);
        endcase
        case (range(
            0, 3
        ))
          0: core_leak[c] = 0;
          1: core_leak[c] = range(0, 20 * 1024);
          default: core_leak[c] = range(0, 2 * 1024);
        endcase
      end
      headroom = (range(0, 3) == 0) ? 0 : range(0, 255);

      for (int d = 0; d < ND; d++) begin
        case (range(
            0, 4
        ))
          0: dom_cap[d] = PwrMax;
          1: dom_cap[d] = range(0, 8 * 1024);
          2: dom_cap[d] = range(0, 40 * 1024);
          default: dom_cap[d] = range(20 * 1024, 120 * 1024);
        endcase
        case (range(
            0, 4
        ))
          0: dom_sust[d] = PwrMax;
          1: dom_sust[d] = dom_cap[d];
          2: dom_sust[d] = range(0, 40 * 1024);
          default: dom_sust[d] = dom_cap[d] + range(0, 40 * 1024);
        endcase
        if (dom_sust[d] > PwrMax) dom_sust[d] = PwrMax;
      end

      case (range(
          0, 5
      ))
        0: avg_delay = 0;
        1: avg_delay = range(300, 900);
        default: avg_delay = range(1, 64);
      endcase
      stale_avg = (range(0, 4) == 0);
      drop_cap_en = (range(0, 5) == 0);
      drop_cycle = range(1, 800);
      disturb = (range(0, 3) == 0);
      disturb_cycle = range(2, 900);
    endfunction
  endclass

  // Expected results of one allocation
  class alloc_expect;
    int limit;
    int eff_demand[NP];
    int floor_claim[NP];
    real floor_exact[NP];
    real reserve_exact[NP];
    real unmapped_exact;
    real budget_exact[NP];
    bit socket_oversub;
    bit map_error;
    bit member[NC];
    int count[NP];
    int claim[NC];
    int core_budget[NC];
    bit dom_oversub[ND];
    int claim_guar;
    int claim_total;
  endclass

  // Exact water-filling per control period, from the allocation specification
  class alloc_model;

    // Largest real level t with sum min(x_i, w_i t) = budget, or -1 when all claims fit
    static function real weighted_level(real x[], real w[], real budget);
      int n;
      real sat_sum;
      real w_sum;
      real t;
      bit fixed[];
      bit changed;
      real total;
      n = x.size();
      total = 0.0;
      for (int i = 0; i < n; i++) if (w[i] > 0.0) total += x[i];
      if (total <= budget) return -1.0;
      fixed = new[n];
      foreach (fixed[i]) fixed[i] = (w[i] <= 0.0);
      do begin
        sat_sum = 0.0;
        w_sum   = 0.0;
        for (int i = 0; i < n; i++) begin
          if (w[i] <= 0.0) continue;
          if (fixed[i]) sat_sum += x[i];
          else w_sum += w[i];
        end
        t = (budget - sat_sum) / w_sum;
        changed = 0;
        for (int i = 0; i < n; i++) begin
          if (!fixed[i] && x[i] <= w[i] * t) begin
            fixed[i] = 1;
            changed  = 1;
          end
        end
      end while (changed);
      return t;
    endfunction

    // Largest integer level in [0, 65535] whose clipped sum fits the budget
    static function int int_level(int x[$], longint budget);
      real xr[];
      real wr[];
      real t;
      int level;
      longint s;
      xr = new[x.size()];
      wr = new[x.size()];
      foreach (x[i]) begin
        xr[i] = real'(x[i]);
        wr[i] = 1.0;
      end
      if (x.size() == 0) return CoreMax;
      t = weighted_level(xr, wr, real'(budget));
      if (t < 0.0) return CoreMax;
      level = int'($floor(t));
      // Guard the floor against rounding of the real level
      s = 0;
      foreach (x[i]) s += (x[i] < level + 1) ? x[i] : level + 1;
      if (s <= budget) level++;
      s = 0;
      foreach (x[i]) s += (x[i] < level) ? x[i] : level;
      if (s > budget) level--;
      if (level > CoreMax) level = CoreMax;
      if (level < 0) level = 0;
      return level;
    endfunction

    // Guaranteed and total claims of the die, each a sum saturated to 24 bits. A partition
    // taking part claims the larger of its leakage and its guarantee (at most its cap in
    // hard-cap mode) whatever it demands, and in total the larger of its leakage and what it
    // would receive from an unlimited L. Cores outside every partition in use add their
    // averages to both.
    static function void die_claims(alloc_case cs, alloc_expect e);
      longint guar_sum;
      longint total_sum;
      guar_sum  = 0;
      total_sum = 0;
      for (int c = 0; c < NC; c++) begin
        if (!e.member[c]) begin
          guar_sum += cs.core_avg[c];
          total_sum += cs.core_avg[c];
        end
      end
      for (int p = 0; p < NP; p++) begin
        longint leak;
        longint guar;
        longint top;
        if (!(p < cs.parts_in_use && e.count[p] > 0)) continue;
        leak = 0;
        for (int c = 0; c < NC; c++) begin
          if (e.member[c] && cs.core_map[c] == p) leak += cs.core_leak[c];
        end
        guar = cs.guarantee[p];
        if (cs.policy == 2 && cs.cap[p] < guar) guar = cs.cap[p];
        if (cs.policy != 1 && cs.weight[p] == 0) begin
          top = e.floor_claim[p];
        end else begin
          top = cs.demand[p];
          if (cs.policy == 2 && cs.cap[p] < top) top = cs.cap[p];
        end
        guar_sum += (leak > guar) ? leak : guar;
        total_sum += (leak > top) ? leak : top;
      end
      e.claim_guar  = (guar_sum > PwrMax) ? PwrMax : int'(guar_sum);
      e.claim_total = (total_sum > PwrMax) ? PwrMax : int'(total_sum);
    endfunction

    // Partition phases
    static function alloc_expect partitions(alloc_case cs);
      alloc_expect e;
      bit has_core[NP];
      longint claim_sum;
      real xr[];
      real wr[];
      real budget;
      real unmapped;
      real t;
      e = new();
      e.limit = (cs.socket_limit < cs.plat_limit) ? cs.socket_limit : cs.plat_limit;
      if (cs.die_limit < e.limit) e.limit = cs.die_limit;
      e.map_error = 0;
      foreach (has_core[p]) begin
        has_core[p] = 0;
        e.count[p]  = 0;
      end
      // A core belongs to an existing partition in use, whatever the register says beyond NP
      for (int c = 0; c < NC; c++) begin
        e.member[c] = (cs.core_map[c] < cs.parts_in_use) && (cs.core_map[c] < NP);
        if (!e.member[c]) e.map_error = 1;
        else begin
          has_core[cs.core_map[c]] = 1;
          e.count[cs.core_map[c]]++;
        end
      end

      claim_sum = 0;
      for (int p = 0; p < NP; p++) begin
        int c;
        e.eff_demand[p] = (p < cs.parts_in_use && has_core[p]) ? cs.demand[p] : 0;
        c = (e.eff_demand[p] < cs.guarantee[p]) ? e.eff_demand[p] : cs.guarantee[p];
        if (cs.policy == 2 && cs.cap[p] < c) c = cs.cap[p];
        e.floor_claim[p] = c;
        claim_sum += c;
      end
      e.socket_oversub = (claim_sum > e.limit);
      for (int p = 0; p < NP; p++) begin
        if (e.socket_oversub) begin
          e.floor_exact[p] = real'(e.floor_claim[p]) * real'(e.limit) / real'(claim_sum);
        end else begin
          e.floor_exact[p] = real'(e.floor_claim[p]);
        end
      end

      budget = real'(e.limit);
      for (int p = 0; p < NP; p++) budget -= e.floor_exact[p];
      if (budget < 0.0) budget = 0.0;

      // Reserve the power of unmapped cores, then each partition's leakage above its floor
      unmapped = 0.0;
      for (int c = 0; c < NC; c++) if (!e.member[c]) unmapped += real'(cs.core_avg[c]);
      e.unmapped_exact = (unmapped < budget) ? unmapped : budget;
      budget -= e.unmapped_exact;
      for (int p = 0; p < NP; p++) begin
        real leak;
        leak = 0.0;
        for (int c = 0; c < NC; c++) begin
          if (e.member[c] && cs.core_map[c] == p) leak += real'(cs.core_leak[c]);
        end
        leak -= e.floor_exact[p];
        if (leak < 0.0) leak = 0.0;
        e.reserve_exact[p] = (leak < budget) ? leak : budget;
        budget -= e.reserve_exact[p];
      end

      die_claims(cs, e);

      xr = new[NP];
      wr = new[NP];
      for (int p = 0; p < NP; p++) begin
        real top;
        top = real'(e.eff_demand[p]);
        if (cs.policy == 2 && real'(cs.cap[p]) < top) top = real'(cs.cap[p]);
        xr[p] = top - e.floor_exact[p] - e.reserve_exact[p];
        if (xr[p] < 0.0) xr[p] = 0.0;
        wr[p] = real'(cs.weight[p]);
      end

      if (cs.policy == 1) begin
        real rest;
        rest = budget;
        // Ranks run to 7 whatever the number of partitions
        for (int r = 0; r < MaxParts; r++) begin
          for (int p = 0; p < NP; p++) begin
            if (cs.rank[p] == r) begin
              real u;
              u = (xr[p] < rest) ? xr[p] : rest;
              e.budget_exact[p] = e.floor_exact[p] + e.reserve_exact[p] + u;
              rest -= u;
            end
          end
        end
      end else begin
        t = weighted_level(xr, wr, budget);
        for (int p = 0; p < NP; p++) begin
          real u;
          if (wr[p] <= 0.0) u = 0.0;
          else if (t < 0.0 || xr[p] <= wr[p] * t) u = xr[p];
          else u = wr[p] * t;
          e.budget_exact[p] = e.floor_exact[p] + e.reserve_exact[p] + u;
        end
      end
      return e;
    endfunction

    // Core phase and domain caps from the published partition budgets
    static function void cores(alloc_case cs, alloc_expect e, int part_budget[NP],
                               int floor_int[NP]);
      int tot [NC];
      int guar[NC];
      int sur [NC];
      for (int c = 0; c < NC; c++) begin
        int x;
        x = cs.core_avg[c] + (cs.core_avg[c] * cs.headroom) / 256;
        e.claim[c] = (x > CoreMax) ? CoreMax : x;
        tot[c] = 0;
        guar[c] = 0;
        sur[c] = 0;
      end
      for (int p = 0; p < NP; p++) begin
        int xs[$];
        int idx[$];
        int lt;
        int lg;
        longint st;
        longint sg;
        longint et;
        longint eg;
        for (int c = 0; c < NC; c++) begin
          if (e.member[c] && cs.core_map[c] == p) begin
            xs.push_back(e.claim[c]);
            idx.push_back(c);
          end
        end
        if (xs.size() == 0) continue;
        lt = int_level(xs, part_budget[p]);
        lg = int_level(xs, floor_int[p]);
        st = 0;
        sg = 0;
        foreach (xs[i]) begin
          st += (xs[i] < lt) ? xs[i] : lt;
          sg += (xs[i] < lg) ? xs[i] : lg;
        end
        et = part_budget[p] - st;
        eg = floor_int[p] - sg;
        if (xs.size() > 1) begin
          et = (et * (65536 / xs.size())) / 65536;
          eg = (eg * (65536 / xs.size())) / 65536;
        end
        if (et > CoreMax) et = CoreMax;
        if (eg > CoreMax) eg = CoreMax;
        foreach (idx[i]) begin
          longint t;
          longint g;
          t = ((xs[i] < lt) ? xs[i] : lt) + et;
          if (t > CoreMax) t = CoreMax;
          g = ((xs[i] < lg) ? xs[i] : lg) + eg;
          if (g > t) g = t;
          tot[idx[i]]  = int'(t);
          guar[idx[i]] = int'(g);
          sur[idx[i]]  = int'(t - g);
        end
      end

      // Guaranteed parts yield only beyond the larger of cap and sustained limit, surplus parts
      // get what the cap leaves
      for (int d = 0; d < ND; d++) begin
        longint q_sum;
        longint t_sum;
        longint guar_limit;
        longint room;
        int vals[$];
        int mu;
        q_sum = 0;
        t_sum = 0;
        for (int k = 0; k < CPD; k++) begin
          q_sum += guar[d*CPD+k];
          t_sum += tot[d*CPD+k];
        end
        guar_limit = (cs.dom_cap[d] > cs.dom_sust[d]) ? cs.dom_cap[d] : cs.dom_sust[d];
        room = (cs.dom_cap[d] > q_sum) ? cs.dom_cap[d] - q_sum : 0;
        e.dom_oversub[d] = (q_sum > guar_limit);
        for (int k = 0; k < CPD; k++) begin
          int c;
          c = d * CPD + k;
          if (t_sum <= cs.dom_cap[d]) begin
            e.core_budget[c] = tot[c];
          end else if (!e.dom_oversub[d]) begin
            vals = {};
            for (int j = 0; j < CPD; j++) vals.push_back(sur[d*CPD+j]);
            mu = int_level(vals, room);
            e.core_budget[c] = guar[c] + ((sur[c] < mu) ? sur[c] : mu);
          end else begin
            vals = {};
            for (int j = 0; j < CPD; j++) vals.push_back(guar[d*CPD+j]);
            mu = int_level(vals, guar_limit);
            e.core_budget[c] = (guar[c] < mu) ? guar[c] : mu;
          end
        end
      end
    endfunction
  endclass

  // Published outputs of one allocation
  class alloc_result;
    int part_budget[NP];
    int core_budget[NC];
    bit socket_oversub;
    bit dom_oversub[ND];
    bit map_error;
    int claim_guar;
    int claim_total;
    int cycles;
  endclass

  // Compare one allocation with the model and with the invariants
  class alloc_scoreboard;
    int checks;
    int errors;
    int cases;
    real worst_err_frac;
    int worst_cycles;
    int max_errors;
    int seen_policy[3];
    int seen_socket_oversub;
    int seen_dom_oversub;
    int seen_surplus_clip;
    int seen_guar_over_cap;
    int seen_map_error;
    int seen_late_avg;
    int seen_weight_zero;
    int seen_saturated;
    int seen_leak_reserve;
    int seen_claims_fit;
    int seen_claim_saturated;
    int cut_cases;

    function new();
      checks = 0;
      errors = 0;
      cases = 0;
      worst_err_frac = 0.0;
      worst_cycles = 0;
      max_errors = 20;
      seen_policy = '{0, 0, 0};
      seen_socket_oversub = 0;
      seen_dom_oversub = 0;
      seen_surplus_clip = 0;
      seen_guar_over_cap = 0;
      seen_map_error = 0;
      seen_late_avg = 0;
      seen_weight_zero = 0;
      seen_saturated = 0;
      seen_leak_reserve = 0;
      seen_claims_fit = 0;
      seen_claim_saturated = 0;
      cut_cases = 0;
    endfunction

    // Fail the run when a case class that the checks rely on never occurred
    function void check_coverage();
      foreach (seen_policy[i]) check(seen_policy[i] > 0, $sformatf("no case with policy %0d", i));
      check(seen_socket_oversub > 0, "no case with the floor claims above L");
      check(seen_dom_oversub > 0, "no case with guarantees above a domain cap");
      check(seen_surplus_clip > 0, "no case with a domain cap clipping surplus only");
      check(seen_guar_over_cap > 0,
            "no case with guarantees above a domain cap but within its sustained limit");
      check(seen_map_error > 0, "no case with a core mapped outside the partitions in use");
      check(seen_late_avg > 0, "no case with the averages after the partition phases");
      check(seen_weight_zero > 0, "no case with a demanding partition of weight 0");
      check(seen_saturated > 0, "no case with a saturated core budget");
      check(seen_leak_reserve > 0, "no case with leakage reserved above a floor allocation");
      check(seen_claims_fit > 0, "no case with the total claim within L");
      $display(
          "alloc: coverage policies %0d/%0d/%0d, socket oversub %0d, domain oversub %0d, surplus clip %0d",
          seen_policy[0], seen_policy[1], seen_policy[2], seen_socket_oversub, seen_dom_oversub,
          seen_surplus_clip);
      $display("alloc: coverage map error %0d, late averages %0d, weight 0 %0d, saturated core %0d",
               seen_map_error, seen_late_avg, seen_weight_zero, seen_saturated);
      $display("alloc: coverage guarantees above the cap within the sustained limit %0d",
               seen_guar_over_cap);
      $display("alloc: coverage leakage reservations %0d", seen_leak_reserve);
      $display("alloc: coverage total claim within L %0d, saturated claim %0d", seen_claims_fit,
               seen_claim_saturated);
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= max_errors) $display("ERROR: %s", what);
      end
    endfunction

    function void compare(alloc_case cs, alloc_result r, bit exact_guar);
      int errors_before;
      alloc_expect e;
      longint part_sum;
      int floor_int[NP];
      real bound;
      bit floor_fits;
      cases++;
      errors_before = errors;
      e = alloc_model::partitions(cs);
      // Error bounds stated in the allocation specification
      if (e.socket_oversub) bound = real'(e.limit) / 2048.0 + 32.0;
      else bound = real'(e.limit) / 4096.0 + 8.0;

      // Partition budgets against exact water-filling
      part_sum = 0;
      for (int p = 0; p < NP; p++) begin
        real err;
        err = real'(r.part_budget[p]) - e.budget_exact[p];
        if (err < 0.0) err = -err;
        if (e.limit > 4096 && err / real'(e.limit) > worst_err_frac)
          worst_err_frac = err / real'(e.limit);
        // The specification claims 1% of L only above 4 W, and the stated bound everywhere
        check(e.limit <= 4096 || err <= 0.01 * real'(e.limit), $sformatf(
              "%s: partition %0d budget %0d, exact %0.1f, off by more than 1%% of L=%0d",
              cs.name,
              p,
              r.part_budget[p],
              e.budget_exact[p],
              e.limit
              ));
        check(err <= bound, $sformatf(
              "%s: partition %0d budget %0d, exact %0.1f, beyond the stated bound %0.1f",
              cs.name,
              p,
              r.part_budget[p],
              e.budget_exact[p],
              bound
              ));
        part_sum += r.part_budget[p];
        if (exact_guar) begin
          check(r.part_budget[p] == cs.guarantee[p], $sformatf(
                "%s: partition %0d budget %0d, guarantee %0d",
                cs.name,
                p,
                r.part_budget[p],
                cs.guarantee[p]
                ));
        end
      end
      check(part_sum + longint'($floor(e.unmapped_exact)) <= e.limit, $sformatf(
            "%s: partition budgets sum to %0d, with %0.1f reserved for unmapped cores above L=%0d",
            cs.name,
            part_sum,
            e.unmapped_exact,
            e.limit
            ));
      check(r.socket_oversub == e.socket_oversub, $sformatf(
            "%s: socket_oversub %0b, expected %0b", cs.name, r.socket_oversub, e.socket_oversub));
      check(r.map_error == e.map_error, $sformatf(
            "%s: map_error %0b, expected %0b", cs.name, r.map_error, e.map_error));

      // Die claims, and the whole total claim granted when it fits in L
      check(r.claim_guar == e.claim_guar, $sformatf(
            "%s: claim_guar %0d, expected %0d", cs.name, r.claim_guar, e.claim_guar));
      check(r.claim_total == e.claim_total, $sformatf(
            "%s: claim_total %0d, expected %0d", cs.name, r.claim_total, e.claim_total));
      if (e.claim_total < PwrMax && e.claim_total <= e.limit) begin
        longint unmapped;
        unmapped = 0;
        for (int c = 0; c < NC; c++) if (!e.member[c]) unmapped += cs.core_avg[c];
        seen_claims_fit++;
        check(part_sum + unmapped == e.claim_total, $sformatf(
              "%s: budgets and unmapped power sum to %0d, the total claim %0d fits L=%0d",
              cs.name,
              part_sum + unmapped,
              e.claim_total,
              e.limit
              ));
      end
      if (e.claim_guar == PwrMax || e.claim_total == PwrMax) seen_claim_saturated++;
      check(r.cycles <= BoundCycles, $sformatf(
            "%s: done %0d cycles after the strobe", cs.name, r.cycles));
      if (cs.avg_delay <= 64) begin
        check(r.cycles <= WorstCycles, $sformatf(
              "%s: done %0d cycles after the strobe, stated worst case %0d",
              cs.name,
              r.cycles,
              WorstCycles
              ));
      end else begin
        check(r.cycles <= WorstCycles || r.cycles <= cs.avg_delay + LateAvgCycles, $sformatf(
              "%s: done %0d cycles after the strobe with averages at %0d",
              cs.name,
              r.cycles,
              cs.avg_delay
              ));
        if (r.cycles > WorstCycles) seen_late_avg++;
      end
      if (r.cycles > worst_cycles) worst_cycles = r.cycles;

      // Core and domain invariants
      for (int p = 0; p < NP; p++) begin
        longint s;
        s = 0;
        for (int c = 0; c < NC; c++) if (cs.core_map[c] == p) s += r.core_budget[c];
        check(s <= r.part_budget[p], $sformatf(
              "%s: cores of partition %0d sum to %0d above its budget %0d",
              cs.name,
              p,
              s,
              r.part_budget[p]
              ));
      end
      for (int d = 0; d < ND; d++) begin
        longint s;
        longint bound_dom;
        s = 0;
        for (int k = 0; k < CPD; k++) s += r.core_budget[d*CPD+k];
        bound_dom = (cs.dom_cap[d] > cs.dom_sust[d]) ? cs.dom_cap[d] : cs.dom_sust[d];
        check(s <= bound_dom, $sformatf(
              "%s: cores of domain %0d sum to %0d above its cap %0d and sustained limit %0d",
              cs.name,
              d,
              s,
              cs.dom_cap[d],
              cs.dom_sust[d]
              ));
      end
      for (int c = 0; c < NC; c++) begin
        if (!e.member[c]) begin
          check(r.core_budget[c] == 0, $sformatf(
                "%s: core %0d outside the partitions in use has budget %0d",
                cs.name,
                c,
                r.core_budget[c]
                ));
        end
      end

      // Core budgets against the core-phase rules. The floor split is exact whenever the floor
      // claims fit, so the comparison is exact then and within a tolerance otherwise.
      floor_fits = !e.socket_oversub;
      for (int p = 0; p < NP; p++) begin
        floor_int[p] = floor_fits ? e.floor_claim[p] : int'($floor(e.floor_exact[p]));
        if (floor_int[p] > r.part_budget[p]) floor_int[p] = r.part_budget[p];
      end
      alloc_model::cores(cs, e, r.part_budget, floor_int);
      for (int c = 0; c < NC; c++) begin
        int diff;
        int tol;
        diff = r.core_budget[c] - e.core_budget[c];
        if (diff < 0) diff = -diff;
        tol = floor_fits ? 0 : int'(bound) + 64;
        check(diff <= tol, $sformatf(
              "%s: core %0d budget %0d, expected %0d (tolerance %0d)",
              cs.name,
              c,
              r.core_budget[c],
              e.core_budget[c],
              tol
              ));
      end
      if (floor_fits) begin
        for (int d = 0; d < ND; d++) begin
          check(r.dom_oversub[d] == e.dom_oversub[d], $sformatf(
                "%s: dom_oversub[%0d] %0b, expected %0b",
                cs.name,
                d,
                r.dom_oversub[d],
                e.dom_oversub[d]
                ));
        end
      end
      // Count the case classes
      seen_policy[cs.policy]++;
      if (e.socket_oversub) seen_socket_oversub++;
      if (e.map_error) seen_map_error++;
      for (int d = 0; d < ND; d++) if (r.dom_oversub[d]) seen_dom_oversub++;
      for (int p = 0; p < NP; p++) begin
        if (cs.policy != 1 && cs.weight[p] == 0 && e.eff_demand[p] > e.floor_claim[p])
          seen_weight_zero++;
      end
      for (int c = 0; c < NC; c++) if (r.core_budget[c] == CoreMax) seen_saturated++;
      for (int p = 0; p < NP; p++) if (e.reserve_exact[p] > 0.0) seen_leak_reserve++;
      for (int d = 0; d < ND; d++) begin
        longint t_sum;
        t_sum = 0;
        for (int k = 0; k < CPD; k++) t_sum += e.core_budget[d*CPD+k];
        if (!e.dom_oversub[d] && t_sum == cs.dom_cap[d]) seen_surplus_clip++;
        if (!e.dom_oversub[d] && t_sum > cs.dom_cap[d]) seen_guar_over_cap++;
      end

      if (errors != errors_before && errors_before < max_errors) begin
        cs.describe();
        for (int p = 0; p < NP; p++) begin
          $display("  partition %0d: budget %0d, exact %0.1f, floor exact %0.1f", p,
                   r.part_budget[p], e.budget_exact[p], e.floor_exact[p]);
        end
      end
    endfunction
  endclass

endpackage
