// Allocation reference, exact water-filling

// Inputs of one allocation, in power LSB (2^-10 W)
class kpc_ref_alloc_in;
  int unsigned num_cores                     = 32;
  int unsigned num_parts                     = 8;
  int unsigned num_domains                   = 8;
  int unsigned cores_per_domain              = 4;

  policy_e     policy                        = PolicyFair;
  int unsigned parts_in_use                  = 1;
  longint      socket_limit_reg              = 64'hFFFFFF;
  longint      plat_limit                    = 64'hFFFFFF;
  longint      demand          [  MaxParts];
  longint      guarantee       [  MaxParts];
  longint      cap             [  MaxParts];
  int unsigned weight          [  MaxParts];
  int unsigned rank            [  MaxParts];
  int unsigned core_map        [  MaxCores];
  longint      core_avg        [  MaxCores];
  int unsigned headroom                      = 0;
  longint      dom_cap         [MaxDomains];
  longint      core_leak       [  MaxCores];
  longint      dom_sust_pwr    [MaxDomains];

  function new();
    foreach (demand[p]) begin
      demand[p] = 0;
      guarantee[p] = 0;
      cap[p] = 64'hFFFFFF;
      weight[p] = 1;
      rank[p] = p;
    end
    foreach (core_map[c]) core_map[c] = 0;
    foreach (core_avg[c]) core_avg[c] = 0;
    foreach (dom_cap[d]) dom_cap[d] = 64'hFFFFFF;
    foreach (core_leak[c]) core_leak[c] = 0;
    foreach (dom_sust_pwr[d]) dom_sust_pwr[d] = 64'hFFFFFF;
  endfunction

  function kpc_ref_alloc_in copy();
    kpc_ref_alloc_in n = new();
    n.num_cores = num_cores;
    n.num_parts = num_parts;
    n.num_domains = num_domains;
    n.cores_per_domain = cores_per_domain;
    n.policy = policy;
    n.parts_in_use = parts_in_use;
    n.socket_limit_reg = socket_limit_reg;
    n.plat_limit = plat_limit;
    n.demand = demand;
    n.guarantee = guarantee;
    n.cap = cap;
    n.weight = weight;
    n.rank = rank;
    n.core_map = core_map;
    n.core_avg = core_avg;
    n.headroom = headroom;
    n.dom_cap = dom_cap;
    n.core_leak = core_leak;
    n.dom_sust_pwr = dom_sust_pwr;
    return n;
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
        "policy %s parts %0d L reg %0d plat %0d headroom %0d\n",
        policy.name(),
        parts_in_use,
        socket_limit_reg,
        plat_limit,
        headroom
    );
    for (int p = 0; p < int'(num_parts); p++)
    s = {
      s,
      $sformatf(
          "  part %0d demand %0d guarantee %0d cap %0d weight %0d rank %0d\n",
          p,
          demand[p],
          guarantee[p],
          cap[p],
          weight[p],
          rank[p]
      )
    };
    for (int c = 0; c < int'(num_cores); c++)
    s = {s, $sformatf("  core %0d map %0d avg %0d leak %0d\n", c, core_map[c], core_avg[c], core_leak[c])};
    for (int d = 0; d < int'(num_domains); d++)
    s = {s, $sformatf("  dom %0d cap %0d sustained %0d\n", d, dom_cap[d], dom_sust_pwr[d])};
    return s;
  endfunction
endclass

class kpc_ref_alloc;
  kpc_ref_alloc_in in;

  // Results
  real             limit;
  real             demand_eff     [  MaxParts];
  real             floor_claim    [  MaxParts];
  real             floor_alloc    [  MaxParts];
  real             surplus_claim  [  MaxParts];
  real             surplus_alloc  [  MaxParts];
  real             part_budget    [  MaxParts];
  int              part_cores     [  MaxParts];
  longint          core_claim     [  MaxCores];
  real             core_total     [  MaxCores];
  real             core_guar      [  MaxCores];
  real             core_budget    [  MaxCores];
  bit              socket_oversub;
  bit              dom_oversub    [MaxDomains];
  bit              map_error;
  real             leak_sum       [  MaxParts];
  real             leak_reserve   [  MaxParts];
  real             unused_sum;
  real             unused_reserve;
  real             dom_guar_sum   [MaxDomains];
  real             dom_guar_bound [MaxDomains];
  real             dom_bound      [MaxDomains];

  // Weighted water level: a[i] = min(x[i], w[i] * theta), largest theta with sum a <= budget
  static function void water_fill(input real x[], input real w[], input real budget, output real a[]);
    int n = x.size();
    int order[$];
    real total = 0.0;
    real rem;
    real wsum = 0.0;
    a = new[n];
    foreach (a[i]) a[i] = 0.0;
    for (int i = 0; i < n; i++) begin
      if (w[i] > 0.0 && x[i] > 0.0) begin
        order.push_back(i);
        total += x[i];
        wsum += w[i];
      end
    end
    if (total <= budget) begin
      foreach (order[k]) a[order[k]] = x[order[k]];
      return;
    end

    // Sort by claim per unit of weight, then saturate from the smallest
    order.sort(i) with (x[i] / w[i]);
    rem = (budget > 0.0) ? budget : 0.0;
    foreach (order[k]) begin
      int i = order[k];
      if (x[i] * wsum <= w[i] * rem) begin
        a[i] = x[i];
        rem -= x[i];
        wsum -= w[i];
      end else begin
        for (int j = k; j < order.size(); j++) a[order[j]] = w[order[j]] * rem / wsum;
        break;
      end
    end
  endfunction

  // Unweighted level over core claims with the residue spread evenly, saturating at 65535
  static function void core_level(input real x[], input real budget, output real t[]);
    int n = x.size();
    real w[];
    real sum_x = 0.0;
    t = new[n];
    if (n == 0) return;
    foreach (x[i]) sum_x += x[i];
    if (sum_x <= budget) begin
      foreach (x[i]) begin
        t[i] = x[i] + (budget - sum_x) / real'(n);
        if (t[i] > 65535.0) t[i] = 65535.0;
      end
      return;
    end
    w = new[n];
    foreach (w[i]) w[i] = 1.0;
    water_fill(x, w, budget, t);
  endfunction

  // A core belongs to a partition in use that the build has
  function bit member(kpc_ref_alloc_in i, int c);
    return c < int'(i.num_cores) && i.core_map[c] < i.parts_in_use && i.core_map[c] < i.num_parts;
  endfunction

  function void run(kpc_ref_alloc_in i);
    real x[];
    real w[];
    real a[];
    real sum_floor = 0.0;
    real sum_claim = 0.0;
    real rem;
    int order[$];
    in = i;

    // Limit, membership and effective demand
    limit = real'((i.socket_limit_reg < i.plat_limit) ? i.socket_limit_reg : i.plat_limit);
    map_error = 1'b0;
    unused_sum = 0.0;
    foreach (part_cores[p]) begin
      part_cores[p] = 0;
      leak_sum[p]   = 0.0;
    end
    for (int c = 0; c < int'(i.num_cores); c++) begin
      if (member(i, c)) begin
        part_cores[i.core_map[c]]++;
        leak_sum[i.core_map[c]] += real'(i.core_leak[c]);
      end else begin
        map_error = 1'b1;
        unused_sum += real'(i.core_avg[c]);
      end
    end
    foreach (demand_eff[p]) demand_eff[p] = (part_cores[p] > 0) ? real'(i.demand[p]) : 0.0;

    // Floor phase, common fraction when the claims exceed the limit
    foreach (floor_claim[p]) begin
      real c = (demand_eff[p] < real'(i.guarantee[p])) ? demand_eff[p] : real'(i.guarantee[p]);
      if (i.policy == PolicyHardCap && real'(i.cap[p]) < c) c = real'(i.cap[p]);
      floor_claim[p] = c;
      sum_claim += c;
    end
    socket_oversub = (sum_claim > limit);
    foreach (floor_alloc[p]) begin
      floor_alloc[p] = socket_oversub ? floor_claim[p] * limit / sum_claim : floor_claim[p];
      sum_floor += floor_alloc[p];
    end
    rem = limit - sum_floor;
    if (rem < 0.0) rem = 0.0;

    // Reserve unmapped power, then leakage above the floor in index order
    unused_reserve = (unused_sum < rem) ? unused_sum : rem;
    rem -= unused_reserve;
    foreach (leak_reserve[p]) begin
      real want = leak_sum[p] - floor_alloc[p];
      if (want < 0.0) want = 0.0;
      leak_reserve[p] = (want < rem) ? want : rem;
      rem -= leak_reserve[p];
    end

    // Surplus claims net of floor and reservation
    foreach (surplus_claim[p]) begin
      real top = demand_eff[p];
      if (i.policy == PolicyHardCap && real'(i.cap[p]) < top) top = real'(i.cap[p]);
      top -= floor_alloc[p] + leak_reserve[p];
      surplus_claim[p] = (top > 0.0) ? top : 0.0;
    end

    // Surplus phase by policy
    if (i.policy == PolicyStrict) begin
      for (int p = 0; p < int'(MaxParts); p++) order.push_back(p);
      order.sort(p) with (i.rank[p] * MaxParts + p);
      foreach (order[k]) begin
        int p = order[k];
        surplus_alloc[p] = (surplus_claim[p] < rem) ? surplus_claim[p] : rem;
        rem -= surplus_alloc[p];
      end
    end else begin
      x = new[MaxParts];
      w = new[MaxParts];
      foreach (x[p]) begin
        x[p] = surplus_claim[p];
        w[p] = real'(i.weight[p]);
      end
      water_fill(x, w, rem, a);
      foreach (surplus_alloc[p]) surplus_alloc[p] = a[p];
    end
    foreach (part_budget[p]) part_budget[p] = floor_alloc[p] + leak_reserve[p] + surplus_alloc[p];

    // Core claims with headroom
    foreach (core_claim[c]) begin
      longint v = i.core_avg[c] + ((i.core_avg[c] * longint'(i.headroom)) >> 8);
      core_claim[c]  = member(i, c) ? ((v > 65535) ? 65535 : v) : 0;
      core_total[c]  = 0.0;
      core_guar[c]   = 0.0;
      core_budget[c] = 0.0;
    end

    // Core phase per partition: total level and guaranteed level
    for (int p = 0; p < int'(MaxParts); p++) begin
      int  idx[ $];
      real cx [];
      real tt [];
      real gg [];
      for (int c = 0; c < int'(i.num_cores); c++) if (member(i, c) && i.core_map[c] == p) idx.push_back(c);
      if (idx.size() == 0) continue;
      cx = new[idx.size()];
      foreach (idx[k]) cx[k] = real'(core_claim[idx[k]]);
      core_level(cx, part_budget[p], tt);
      core_level(cx, floor_alloc[p], gg);
      foreach (idx[k]) begin
        core_total[idx[k]] = tt[k];
        core_guar[idx[k]]  = (gg[k] < tt[k]) ? gg[k] : tt[k];
      end
    end

    // Domain caps: guaranteed parts give way only to the larger of cap and sustained limit
    for (int d = 0; d < int'(i.num_domains); d++) begin
      int base = d * int'(i.cores_per_domain);
      int n = int'(i.cores_per_domain);
      real q = 0.0;
      real t = 0.0;
      real cap_d = real'(i.dom_cap[d]);
      real guar_d = real'(i.dom_sust_pwr[d]);
      real v[];
      real ones[];
      real r[];
      v = new[n];
      ones = new[n];
      for (int k = 0; k < n; k++) begin
        q += core_guar[base+k];
        t += core_total[base+k];
        ones[k] = 1.0;
      end
      if (cap_d > guar_d) guar_d = cap_d;
      dom_guar_sum[d] = q;
      dom_guar_bound[d] = guar_d;
      dom_oversub[d] = (q > guar_d);
      if (t <= cap_d) begin
        dom_bound[d] = cap_d;
        for (int k = 0; k < n; k++) core_budget[base+k] = core_total[base+k];
      end else if (!dom_oversub[d]) begin
        dom_bound[d] = (q > cap_d) ? q : cap_d;
        for (int k = 0; k < n; k++) v[k] = core_total[base+k] - core_guar[base+k];
        water_fill(v, ones, (cap_d > q) ? cap_d - q : 0.0, r);
        for (int k = 0; k < n; k++) core_budget[base+k] = core_guar[base+k] + r[k];
      end else begin
        dom_bound[d] = guar_d;
        for (int k = 0; k < n; k++) v[k] = core_guar[base+k];
        water_fill(v, ones, guar_d, r);
        for (int k = 0; k < n; k++) core_budget[base+k] = r[k];
      end
    end
  endfunction

  function string sprint();
    string s = $sformatf(
        "L %0.1f oversub %0d map_error %0d unused reserve %0.1f\n", limit, socket_oversub, map_error, unused_reserve
    );
    for (int p = 0; p < int'(in.num_parts); p++)
    s = {
      s,
      $sformatf(
          "  part %0d floor %0.1f leak reserve %0.1f surplus %0.1f budget %0.1f\n",
          p,
          floor_alloc[p],
          leak_reserve[p],
          surplus_alloc[p],
          part_budget[p]
      )
    };
    for (int d = 0; d < int'(in.num_domains); d++)
    s = {
      s,
      $sformatf(
          "  dom %0d guaranteed %0.1f bound %0.1f oversub %0d\n", d, dom_guar_sum[d], dom_bound[d], dom_oversub[d]
      )
    };
    return s;
  endfunction
endclass
