// Voltage versus frequency invariant monitor

class kpc_vf_monitor extends kpc_axi_observer;
  // Rail and clock of one domain in one cycle
  typedef struct {
    int code;
    int ratio;
    int ratio_new;
    bit in_transition;
  } rail_t;

  // One sampled cycle waiting for its check
  typedef struct {
    longint unsigned cycle;
    bit reset;
    rail_t rail[MaxDomains];
  } entry_t;

  // Cycles allowed to wait for their writes before the monitor gives up the order
  localparam int unsigned StallLimit = 16384;

  // Table in force in the last checked cycle, and the programmed copy
  logic [7:0] vf_table[NumRatios];
  logic [7:0] vf_prog[NumRatios];
  bit  violating[MaxDomains];
  longint unsigned checked_cycles = 0;
  longint unsigned sampled_cycles = 0;

  // Sampled cycles and accepted writes, both in cycle order
  entry_t waiting[$];
  axi_access_t writes[$];
  bit reset_next = 1'b0;
  longint unsigned quiet_cycle = 0;
  bit have_quiet = 1'b0;
  longint unsigned last_checked = 0;
  bit have_checked = 1'b0;
  bit stalled = 1'b0;

  // Switch to the programmed copy after an enable
  bit  switch_pending = 1'b0;
  longint unsigned enable_cycle = 0;
  longint unsigned switch_bound = 0;
  longint unsigned worst_switch = 0;
  int unsigned switches = 0;
  int unsigned hs_timeout = 4000;

  kpc_vr_model vr[MaxDomains];
  kpc_cg_model cg[MaxDomains];

  function new(string name = "vf_invariant");
    super.new(name);
    foreach (violating[d]) violating[d] = 1'b0;
    reset_state();
  endfunction

  // Mark the next sampled cycle as the first of a block reset
  function void block_reset();
    reset_next = 1'b1;
  endfunction

  // Block reset returns both copies to the reset table
  function void reset_state();
    foreach (vf_table[r]) begin
      vf_table[r] = vf_reset(r);
      vf_prog[r]  = vf_reset(r);
    end
    switch_pending = 1'b0;
    hs_timeout = 4000;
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

  // Queue the writes that change the table, its enable or the timeout
  virtual function void access_done(axi_access_t acc);
    int pos;
    if (!acc.write || acc.status != AxiOkay || acc.user != RequesterMgmt) return;
    if (!(acc.addr == RegHsTimeout || acc.addr == RegCtrl ||
          (acc.addr >= VfMinBase && acc.addr <= VfMinBase + 16'h00FF)))
      return;
    if (have_checked && acc.hs_cycle + 3 <= last_checked)
      error($sformatf("write to 0x%04h acting from cycle %0d reported after cycle %0d was checked", acc.addr,
                      acc.hs_cycle + 3, last_checked));
    pos = writes.size();
    while (pos > 0 && writes[pos-1].hs_cycle > acc.hs_cycle) pos--;
    writes.insert(pos, acc);
  endfunction

  // Apply a write in the first cycle the block acts on it
  function void apply(axi_access_t acc, longint unsigned cycle);
    int unsigned r = (acc.addr - VfMinBase) >> 2;
    if (acc.addr == RegHsTimeout) begin
      if (acc.strb[0]) hs_timeout[7:0] = acc.data[7:0];
      if (acc.strb[1]) hs_timeout[15:8] = acc.data[15:8];
    end else if (acc.addr == RegCtrl) begin
      if (acc.strb[0] && acc.data[CtrlDvfsEn] && !switch_pending && differs()) begin
        switch_pending = 1'b1;
        enable_cycle = cycle;
        switch_bound = bound_now();
      end
    end else if (acc.strb[0]) begin
      vf_prog[r] = acc.data[7:0];
    end
  endfunction

  function bit differs();
    foreach (vf_table[r]) if (vf_table[r] != vf_prog[r]) return 1'b1;
    return 1'b0;
  endfunction

  // Minimum of a table the rail must hold for a domain
  function int unsigned vmin_of(const ref logic [7:0] t[NumRatios], input rail_t rail);
    int unsigned m = t[rail.ratio];
    if (rail.in_transition && t[rail.ratio_new] > m) m = t[rail.ratio_new];
    return m;
  endfunction

  // Record the rails of this cycle and check every cycle that no write can still change
  function void sample(longint unsigned cycle, axi_lite_rsp_t axi_rsp);
    entry_t e;
    sampled_cycles++;
    e.cycle = cycle;
    e.reset = reset_next;
    reset_next = 1'b0;
    foreach (vr[d]) begin
      e.rail[d].code = vr[d].code_now;
      e.rail[d].ratio = cg[d].ratio_now;
      e.rail[d].ratio_new = cg[d].ratio_new;
      e.rail[d].in_transition = cg[d].in_transition;
    end
    waiting.push_back(e);

    // Both write readies are high only while no write waits for its B handshake,
    // and a write completed from this cycle on acts from three cycles later
    if (axi_rsp.aw_ready && axi_rsp.w_ready) begin
      quiet_cycle = cycle;
      have_quiet  = 1'b1;
    end
    while (waiting.size() > 0 && have_quiet && waiting[0].cycle <= quiet_cycle + 2) check_cycle(waiting.pop_front());

    // Keep checking on a bus that stays busy, out of order
    if (waiting.size() > StallLimit) begin
      if (!stalled)
        error($sformatf("cycle %0d: write readies low since cycle %0d, checking without the register order", cycle,
                        waiting[0].cycle));
      stalled = 1'b1;
      while (waiting.size() > StallLimit) check_cycle(waiting.pop_front());
    end
  endfunction

  // Check one cycle against the table in force in it
  function void check_cycle(entry_t e);
    while (writes.size() > 0 && writes[0].hs_cycle + 3 <= e.cycle) apply(writes.pop_front(), e.cycle);
    if (e.reset) reset_state();

    checked_cycles++;
    foreach (e.rail[d]) begin
      int unsigned need = vmin_of(vf_table, e.rail[d]);
      bit ok = e.rail[d].code >= int'(need);
      checks++;
      if (!ok && !violating[d])
        error($sformatf("cycle %0d domain %0d: rail code %0d below table minimum %0d (ratio %0d%s)", e.cycle, d,
                        e.rail[d].code, need, e.rail[d].ratio,
                        e.rail[d].in_transition ? $sformatf(" locking to %0d", e.rail[d].ratio_new) : ""));
      violating[d] = !ok;
    end

    // Switch at the end of the first cycle in which every rail meets the programmed copy
    if (switch_pending) begin
      bit all_met = 1'b1;
      foreach (e.rail[d]) if (e.rail[d].code < int'(vmin_of(vf_prog, e.rail[d]))) all_met = 1'b0;
      if (all_met) begin
        vf_table = vf_prog;
        switch_pending = 1'b0;
        switches++;
        if (e.cycle - enable_cycle > worst_switch) worst_switch = e.cycle - enable_cycle;
      end else if (e.cycle > enable_cycle + switch_bound) begin
        error($sformatf(
              "cycle %0d: rails do not meet the programmed table %0d cycles after the enable in cycle %0d", e.cycle,
              switch_bound, enable_cycle));
        switch_pending = 1'b0;
        vf_table = vf_prog;
      end
    end
    last_checked = e.cycle;
    have_checked = 1'b1;
  endfunction

  virtual function void report();
    $display("%s: %0d of %0d cycles checked, %0d table switches (slowest %0d cycles after its enable), %0d errors",
             name, checked_cycles, sampled_cycles, switches, worst_switch, errors);
  endfunction
endclass
