// Voltage versus frequency invariant monitor

class kpc_vf_monitor extends kpc_axi_observer;
  // Table in force since the last switch, and the programmed copy
  logic [7:0] vf_table[NumRatios];
  logic [7:0] vf_prog[NumRatios];
  bit  in_reset = 1'b1;
  bit  violating[MaxDomains];
  longint unsigned checked_cycles = 0;
  longint unsigned sampled_cycles = 0;

  // Switch to the programmed copy after an enable
  bit  switch_pending = 1'b0;
  longint unsigned enable_cycle = 0;
  longint unsigned switch_bound = 0;
  longint unsigned worst_switch = 0;
  int unsigned switches = 0;
  int unsigned hs_timeout = 4000;

  kpc_vr_model vr[MaxDomains];
  kpc_cg_model cg[MaxDomains];

  function new();
    super.new("vf_invariant");
    foreach (violating[d]) violating[d] = 1'b0;
  endfunction

  // Block reset returns both copies to the reset table
  function void block_reset();
    foreach (vf_table[r]) begin
      vf_table[r] = vf_reset(r);
      vf_prog[r]  = vf_reset(r);
    end
    in_reset = 1'b1;
    switch_pending = 1'b0;
    hs_timeout = 4000;
  endfunction

  function void block_release();
    in_reset = 1'b0;
  endfunction

  // Bound the rails' move to a new table after an enable. A handshake may still be
  // open for up to the timeout, then the rail moves across the full code range.
  function longint unsigned bound_now();
    int unsigned step = 0;
    int unsigned hs = (hs_timeout == 0) ? 65535 : hs_timeout;
    foreach (vr[d]) begin
      int unsigned s = vr[d].slew_cycles * 256 + vr[d].ack_delay + vr[d].release_delay;
      if (s > step) step = s;
    end
    return longint'(hs) + longint'(step) + 64;
  endfunction

  // Track table writes and enables the block accepted
  virtual function void access_done(axi_access_t acc);
    int unsigned r;
    if (!acc.write || acc.status != AxiOkay || acc.user != RequesterMgmt) return;
    if (acc.addr == RegHsTimeout) begin
      if (acc.strb[0]) hs_timeout[7:0] = acc.data[7:0];
      if (acc.strb[1]) hs_timeout[15:8] = acc.data[15:8];
    end else if (acc.addr == RegCtrl && acc.strb[0] && acc.data[CtrlDvfsEn]) begin
      if (!switch_pending && differs()) begin
        switch_pending = 1'b1;
        enable_cycle = acc.hs_cycle;
        switch_bound = bound_now();
      end
    end else if (acc.addr >= VfMinBase && acc.addr <= VfMinBase + 16'h00FF) begin
      r = (acc.addr - VfMinBase) >> 2;
      if (acc.strb[0]) vf_prog[r] = acc.data[7:0];
    end
  endfunction

  function bit differs();
    foreach (vf_table[r]) if (vf_table[r] != vf_prog[r]) return 1'b1;
    return 1'b0;
  endfunction

  // Minimum of a table the rail must hold for a domain now
  function int unsigned vmin_of(const ref logic [7:0] t[NumRatios], input int unsigned d);
    int unsigned m = t[cg[d].ratio_now];
    if (cg[d].in_transition && t[cg[d].ratio_new] > m) m = t[cg[d].ratio_new];
    return m;
  endfunction

  function int unsigned vmin(int unsigned d);
    return vmin_of(vf_table, d);
  endfunction

  // Check every domain in every cycle against the table in force
  function void sample(longint unsigned cycle);
    sampled_cycles++;

    // Switch the mirror once every rail meets the programmed copy
    if (switch_pending) begin
      bit all_met = 1'b1;
      foreach (vr[d]) if (vr[d].code_now < int'(vmin_of(vf_prog, d))) all_met = 1'b0;
      if (all_met) begin
        vf_table = vf_prog;
        switch_pending = 1'b0;
        switches++;
        if (cycle - enable_cycle > worst_switch) worst_switch = cycle - enable_cycle;
      end else if (cycle > enable_cycle + switch_bound) begin
        error($sformatf(
              "cycle %0d: rails do not meet the programmed table %0d cycles after the enable in cycle %0d", cycle,
              switch_bound, enable_cycle));
        switch_pending = 1'b0;
        vf_table = vf_prog;
      end
    end

    checked_cycles++;
    foreach (vr[d]) begin
      bit ok = vr[d].code_now >= int'(vmin(d));
      checks++;
      if (!ok && !violating[d])
        error($sformatf("cycle %0d domain %0d: rail code %0d below table minimum %0d (ratio %0d%s)",
                        cycle, d, vr[d].code_now, vmin(d), cg[d].ratio_now,
                        cg[d].in_transition ? $sformatf(" locking to %0d", cg[d].ratio_new) : ""));
      violating[d] = !ok;
    end
  endfunction

  virtual function void report();
    $display("%s: %0d of %0d cycles checked, %0d table switches (slowest %0d cycles after its enable), %0d errors",
             name, checked_cycles, sampled_cycles, switches, worst_switch, errors);
  endfunction
endclass
