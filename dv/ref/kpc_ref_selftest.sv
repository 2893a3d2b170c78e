// Reference model checks against hand-worked cases

module kpc_ref_selftest;
  import kpc_pkg::*;
  import kpc_ref_pkg::*;

  localparam real W = 1024.0;

  int errors = 0;
  int checks = 0;

  function automatic void expect_near(real seen, real expected, string what);
    checks++;
    if (seen > expected + 1e-6 || seen < expected - 1e-6) begin
      errors++;
      $display("ERROR %s: %0.4f, expected %0.4f", what, seen, expected);
    end
  endfunction

  function automatic kpc_ref_alloc_in base(int parts, real limit_w);
    kpc_ref_alloc_in in = new();
    in.parts_in_use = parts;
    in.socket_limit_reg = longint'(limit_w * W);
    in.plat_limit = 24'hFFFFFF;
    // Spread the cores over the partitions in use
    foreach (in.core_map[c]) in.core_map[c] = c % parts;
    return in;
  endfunction

  initial begin
    kpc_ref_alloc_in in;
    kpc_ref_alloc a = new();
    kpc_ref_pi pi = new();
    real x[];
    real w[];
    real r[];

    // Weighted level with one saturated claim
    $display("selftest: water level");
    x = new[3];
    w = new[3];
    x = '{40.0, 10.0, 90.0};
    w = '{1.0, 1.0, 2.0};
    kpc_ref_alloc::water_fill(x, w, 70.0, r);
    expect_near(r[0], 20.0, "level p0");
    expect_near(r[1], 10.0, "level p1");
    expect_near(r[2], 40.0, "level p2");
    kpc_ref_alloc::water_fill(x, w, 500.0, r);
    expect_near(r[2], 90.0, "level all fit");

    // Hard cap with the floor bounded by the cap
    $display("selftest: hard-cap floor");
    in = base(4, 200.0);
    in.policy = PolicyHardCap;
    foreach (in.demand[p]) in.demand[p] = longint'(150.0 * W);
    in.guarantee[0] = longint'(80.0 * W);
    in.cap[0] = longint'(80.0 * W);
    for (int p = 1; p < 4; p++) begin
      in.guarantee[p] = longint'(40.0 * W);
      in.cap[p] = longint'(120.0 * W);
    end
    a.run(in);
    expect_near(a.part_budget[0], 80.0 * W, "hard cap p0");
    for (int p = 1; p < 4; p++) expect_near(a.part_budget[p], 40.0 * W, $sformatf("hard cap p%0d", p));
    expect_near(real'(a.socket_oversub), 0.0, "hard cap oversub");

    // Fair share surplus
    $display("selftest: fair share");
    in = base(3, 100.0);
    foreach (in.guarantee[p]) in.guarantee[p] = longint'(10.0 * W);
    in.demand[0] = longint'(50.0 * W);
    in.demand[1] = longint'(20.0 * W);
    in.demand[2] = longint'(100.0 * W);
    in.weight[2] = 2;
    a.run(in);
    expect_near(a.part_budget[0], 30.0 * W, "fair p0");
    expect_near(a.part_budget[1], 20.0 * W, "fair p1");
    expect_near(a.part_budget[2], 50.0 * W, "fair p2");

    // Strict priority by rank
    $display("selftest: strict priority");
    in.policy  = PolicyStrict;
    in.rank[0] = 1;
    in.rank[1] = 2;
    in.rank[2] = 0;
    a.run(in);
    expect_near(a.part_budget[0], 10.0 * W, "strict p0");
    expect_near(a.part_budget[1], 10.0 * W, "strict p1");
    expect_near(a.part_budget[2], 80.0 * W, "strict p2");

    // Floor claims above the limit
    $display("selftest: socket oversubscription");
    in = base(3, 30.0);
    foreach (in.guarantee[p]) in.guarantee[p] = longint'(20.0 * W);
    foreach (in.demand[p]) in.demand[p] = longint'(50.0 * W);
    a.run(in);
    for (int p = 0; p < 3; p++) expect_near(a.part_budget[p], 10.0 * W, $sformatf("oversub p%0d", p));
    expect_near(real'(a.socket_oversub), 1.0, "oversub flag");

    // Shared domain under a cap keeps the guarantee
    $display("selftest: domain cap");
    in = base(3, 100.0);
    foreach (in.core_map[c]) in.core_map[c] = 2;
    in.core_map[0] = 0;
    in.core_map[1] = 0;
    in.core_map[2] = 1;
    in.core_map[3] = 1;
    in.guarantee[0] = longint'(12.0 * W);
    in.demand[0] = longint'(12.0 * W);
    in.demand[1] = longint'(30.0 * W);
    in.core_avg[0] = longint'(6.0 * W);
    in.core_avg[1] = longint'(6.0 * W);
    in.core_avg[2] = longint'(15.0 * W);
    in.core_avg[3] = longint'(15.0 * W);
    in.dom_cap[0] = longint'(20.0 * W);
    a.run(in);
    expect_near(a.part_budget[0], 12.0 * W, "domain cap p0 budget");
    expect_near(a.part_budget[1], 30.0 * W, "domain cap p1 budget");
    expect_near(a.core_budget[0], 6.0 * W, "domain cap core 0");
    expect_near(a.core_budget[1], 6.0 * W, "domain cap core 1");
    expect_near(a.core_budget[2], 4.0 * W, "domain cap core 2");
    expect_near(a.core_budget[3], 4.0 * W, "domain cap core 3");

    // Guarantees above the cap stay whole while they fit the sustained limit
    in.dom_cap[0] = longint'(10.0 * W);
    a.run(in);
    expect_near(a.core_budget[0], 6.0 * W, "guarantees above the cap core 0");
    expect_near(a.core_budget[2], 0.0, "guarantees above the cap core 2");
    expect_near(real'(a.dom_oversub[0]), 0.0, "guarantees above the cap flag");
    expect_near(a.dom_bound[0], 12.0 * W, "guarantees above the cap bound");

    // Guarantees above both the cap and the sustained limit
    in.dom_sust_pwr[0] = longint'(10.0 * W);
    a.run(in);
    expect_near(a.core_budget[0], 5.0 * W, "domain oversub core 0");
    expect_near(a.core_budget[2], 0.0, "domain oversub core 2");
    expect_near(real'(a.dom_oversub[0]), 1.0, "domain oversub flag");

    // Totals within the cap pass unchanged
    in.dom_cap[0] = longint'(50.0 * W);
    in.dom_sust_pwr[0] = longint'(5.0 * W);
    a.run(in);
    expect_near(a.core_budget[2], 15.0 * W, "totals within the cap core 2");
    expect_near(real'(a.dom_oversub[0]), 0.0, "totals within the cap flag");

    // Sustained limit keeps the guaranteed parts of a shared domain
    $display("selftest: guarantees kept up to the sustained limit");
    in = base(2, 200.0);
    foreach (in.core_map[c]) in.core_map[c] = (c % 4 < 2) ? 0 : 1;
    in.guarantee[0] = longint'(8.0 * W);
    in.guarantee[1] = longint'(8.0 * W);
    in.demand[0] = longint'(40.0 * W);
    in.demand[1] = longint'(8.0 * W);
    for (int c = 0; c < 4; c++) in.core_avg[c] = longint'(((c < 2) ? 20.0 : 4.0) * W);
    in.dom_cap[0] = longint'(5.0 * W);
    in.dom_sust_pwr[0] = longint'(20.0 * W);
    a.run(in);
    for (int c = 0; c < 4; c++) expect_near(a.core_budget[c], 4.0 * W, $sformatf("kept guarantee core %0d", c));
    expect_near(real'(a.dom_oversub[0]), 0.0, "kept guarantee oversub flag");
    expect_near(a.dom_bound[0], 16.0 * W, "kept guarantee domain bound");
    in.dom_sust_pwr[0] = longint'(12.0 * W);
    a.run(in);
    for (int c = 0; c < 4; c++) expect_near(a.core_budget[c], 3.0 * W, $sformatf("sustained limit core %0d", c));
    expect_near(real'(a.dom_oversub[0]), 1.0, "guarantees above the sustained limit flag");

    // Surplus parts share what the cap leaves above the guarantees
    in.dom_cap[0] = longint'(20.0 * W);
    in.dom_sust_pwr[0] = longint'(12.0 * W);
    a.run(in);
    expect_near(a.core_budget[0], 6.0 * W, "cap above the guarantees core 0");
    expect_near(a.core_budget[2], 4.0 * W, "cap above the guarantees core 2");
    expect_near(real'(a.dom_oversub[0]), 0.0, "cap above the guarantees flag");

    // Idle partition leakage reserved before the surplus
    $display("selftest: leakage reservations");
    in = base(4, 200.0);
    foreach (in.core_map[c]) in.core_map[c] = c / 8;
    for (int p = 1; p < 4; p++) in.demand[p] = longint'(100.0 * W);
    for (int c = 0; c < 8; c++) begin
      in.core_leak[c] = longint'(1.0 * W);
      in.core_avg[c]  = longint'(1.0 * W);
    end
    a.run(in);
    expect_near(a.leak_reserve[0], 8.0 * W, "idle leakage reserve p0");
    expect_near(a.part_budget[0], 8.0 * W, "idle leakage p0");
    for (int p = 1; p < 4; p++) expect_near(a.part_budget[p], 64.0 * W, $sformatf("idle leakage p%0d", p));

    // Cores mapped to a partition not in use
    in.parts_in_use = 3;
    for (int c = 0; c < 8; c++) in.core_map[c] = 3;
    for (int c = 8; c < 32; c++) in.core_map[c] = (c - 8) / 8;
    for (int p = 0; p < 3; p++) in.demand[p] = longint'(100.0 * W);
    a.run(in);
    expect_near(a.unused_reserve, 8.0 * W, "unused partition reserve");
    for (int p = 0; p < 3; p++) expect_near(a.part_budget[p], 64.0 * W, $sformatf("unused partition p%0d", p));
    expect_near(a.part_budget[3], 0.0, "unused partition p3");
    expect_near(real'(a.map_error), 1.0, "unused partition map error");

    // Reduced build: a map entry at or above the build's partitions belongs to none
    $display("selftest: reduced build");
    in.num_parts = 2;
    in.parts_in_use = 3;
    for (int c = 24; c < 32; c++) in.core_avg[c] = longint'(1.0 * W);
    a.run(in);
    expect_near(a.unused_reserve, 16.0 * W, "reduced build reserve");
    for (int p = 0; p < 2; p++) expect_near(a.part_budget[p], 92.0 * W, $sformatf("reduced build p%0d", p));
    expect_near(a.part_budget[2], 0.0, "reduced build p2");
    expect_near(a.core_budget[24], 0.0, "reduced build core 24");
    expect_near(real'(a.map_error), 1.0, "reduced build map error");

    // Leakage above the demand is reserved whole
    $display("selftest: leakage against the share");
    in = base(2, 100.0);
    in.demand[0] = longint'(20.0 * W);
    in.demand[1] = longint'(100.0 * W);
    for (int c = 0; c < 32; c += 2) in.core_leak[c] = longint'(30.0 * W / 16.0);
    a.run(in);
    expect_near(a.part_budget[0], 30.0 * W, "leakage above demand p0");
    expect_near(a.part_budget[1], 70.0 * W, "leakage above demand p1");

    // Reservation comes off the surplus claim, and the rest is shared by weight
    in.demand[0] = longint'(60.0 * W);
    for (int c = 0; c < 32; c += 2) in.core_leak[c] = longint'(10.0 * W / 16.0);
    a.run(in);
    expect_near(a.leak_reserve[0], 10.0 * W, "leakage inside the share reserve p0");
    expect_near(a.surplus_alloc[0], 45.0 * W, "leakage inside the share surplus p0");
    expect_near(a.part_budget[0], 55.0 * W, "leakage inside the share p0");
    expect_near(a.part_budget[1], 45.0 * W, "leakage inside the share p1");

    // Only leakage above the floor allocation is reserved
    in.guarantee[0] = longint'(6.0 * W);
    a.run(in);
    expect_near(a.leak_reserve[0], 4.0 * W, "leakage above the floor reserve p0");
    expect_near(a.part_budget[0], 55.0 * W, "leakage above the floor p0");
    in.guarantee[0] = longint'(20.0 * W);
    a.run(in);
    expect_near(a.leak_reserve[0], 0.0, "leakage below the floor reserve p0");
    expect_near(a.part_budget[0], 60.0 * W, "leakage below the floor p0");
    expect_near(a.part_budget[1], 40.0 * W, "leakage below the floor p1");

    // Hard cap: claim is min(demand, cap) less floor and reservation
    in.policy = PolicyHardCap;
    in.guarantee[0] = 0;
    in.cap[0] = longint'(30.0 * W);
    a.run(in);
    expect_near(a.part_budget[0], 30.0 * W, "hard cap with leakage p0");
    expect_near(a.part_budget[1], 70.0 * W, "hard cap with leakage p1");

    // Strict priority serves the claims net of the reservation
    in.policy  = PolicyStrict;
    in.cap[0]  = longint'(100.0 * W);
    in.rank[0] = 1;
    in.rank[1] = 0;
    a.run(in);
    expect_near(a.part_budget[0], 10.0 * W, "strict with leakage p0");
    expect_near(a.part_budget[1], 90.0 * W, "strict with leakage p1");

    // Reservations in index order until the budget runs out
    $display("selftest: reservation order");
    in = base(3, 20.0);
    foreach (in.core_map[c]) in.core_map[c] = c / 8;
    for (int c = 0; c < 24; c++) in.core_leak[c] = longint'(1.0 * W);
    for (int c = 24; c < 32; c++) in.core_avg[c] = longint'(0.5 * W);
    in.guarantee[1] = longint'(2.0 * W);
    in.demand[1] = longint'(2.0 * W);
    a.run(in);
    expect_near(a.floor_alloc[1], 2.0 * W, "reservation order floor p1");
    expect_near(a.unused_reserve, 4.0 * W, "reservation order unmapped");
    expect_near(a.leak_reserve[0], 8.0 * W, "reservation order p0");
    expect_near(a.leak_reserve[1], 6.0 * W, "reservation order p1");
    expect_near(a.leak_reserve[2], 0.0, "reservation order p2");
    expect_near(a.part_budget[1], 8.0 * W, "reservation order budget p1");

    // PI step from the specification's worked gain: kp 64 at shift 0 spans the range in 1 W
    $display("selftest: PI update");
    begin
      longint cb[MaxCores];
      longint pa[MaxParts];
      int unsigned map[MaxCores];
      bit hold[MaxParts];
      foreach (cb[c]) cb[c] = 0;
      foreach (map[c]) map[c] = 0;
      foreach (pa[p]) pa[p] = 0;
      foreach (hold[p]) hold[p] = 1'b0;
      cb[0] = 1024;
      pa[0] = 512;
      pi.update(cb, pa, map, hold, 1, 64, 0, 0, 8, 40);
      expect_near(real'(pi.out[0]), 32768.0, "pi half output");
      expect_near(real'(pi.part_ratio[0]), 24.0, "pi half ratio");
      expect_near(real'(pi.dom_ratio[7]), 24.0, "pi domain ratio");
      pi.update(cb, pa, map, hold, 1, 0, 16, 1, 8, 40);
      expect_near(real'(pi.integ[0]), 4096.0, "pi integrator step");
      pa[0] = 1536;
      pi.update(cb, pa, map, hold, 1, 3, 0, 1, 8, 40);
      expect_near(real'(pi.out[0]), 4096.0 - 768.0, "pi negative proportional floor");
      pi.update(cb, pa, map, hold, 1, 1, 1, 0, 8, 40);
      expect_near(real'(pi.integ[0]), 4096.0 - 512.0, "pi negative integral");
      hold[0] = 1'b1;
      pi.update(cb, pa, map, hold, 1, 1, 1, 0, 8, 40);
      expect_near(real'(pi.integ[0]), 4096.0 - 1024.0, "pi hold passes a downward step");
      pa[0] = 768;
      pi.update(cb, pa, map, hold, 1, 1, 1, 0, 8, 40);
      expect_near(real'(pi.integ[0]), 4096.0 - 1024.0, "pi hold stops an upward step");
      pa[0] = 1024 + 8192;
      pi.update(cb, pa, map, hold, 1, 0, 1, 0, 8, 40);
      expect_near(real'(pi.integ[0]), 0.0, "pi hold, integrates down to the clamp");
      expect_near(real'(pi.part_ratio[0]), 8.0, "pi hold, floor ratio at the clamp");
    end

    $display("selftest: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "reference model selftest failed");
    end
    $finish;
  end
endmodule
