// Voltage versus frequency invariant monitor

class kpc_vf_monitor extends kpc_axi_observer;
  logic [7:0] vf_table[NumRatios];
  bit  known = 1'b0;
  bit  armed = 1'b0;
  bit  in_reset = 1'b1;
  bit  violating[MaxDomains];
  longint unsigned checked_cycles = 0;

  kpc_vr_model vr[MaxDomains];
  kpc_cg_model cg[MaxDomains];

  function new();
    super.new("vf_invariant");
    foreach (violating[d]) violating[d] = 1'b0;
  endfunction

  // Block reset returns the table to its reset values
  function void block_reset();
    foreach (vf_table[r]) vf_table[r] = vf_reset(r);
    known = 1'b1;
    armed = 1'b0;
    in_reset = 1'b1;
  endfunction

  function void block_release();
    in_reset = 1'b0;
  endfunction

  // Track table writes the block accepted
  virtual function void access_done(axi_access_t acc);
    int unsigned r;
    if (!acc.write || acc.status != AxiOkay) return;
    if (acc.addr < VfMinBase || acc.addr > VfMinBase + 16'h00FF) return;
    r = (acc.addr - VfMinBase) >> 2;
    if (acc.strb[0]) vf_table[r] = acc.data[7:0];

    // A table the rail already violates waits until the rail is legal
    if (armed) begin
      foreach (vr[d]) begin
        if (vr[d].code_now < int'(vmin(d))) begin
          armed = 1'b0;
          info($sformatf("disarmed, domain %0d rail %0d is below the new table minimum %0d", d,
                         vr[d].code_now, vmin(d)));
          break;
        end
      end
    end
  endfunction

  // Table minimum the rail must hold for a domain now
  function int unsigned vmin(int unsigned d);
    int unsigned m = vf_table[cg[d].ratio_now];
    if (cg[d].in_transition && vf_table[cg[d].ratio_new] > m) m = vf_table[cg[d].ratio_new];
    return m;
  endfunction

  // Check every domain once per cycle
  function void sample(longint unsigned cycle);
    bit ok_all = 1'b1;
    if (!known) return;
    if (!armed) begin
      foreach (vr[d]) if (vr[d].code_now < int'(vmin(d))) ok_all = 1'b0;
      if (ok_all) begin
        armed = 1'b1;
        info($sformatf("armed at cycle %0d", cycle));
      end
      return;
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
    $display("%s: armed %0d, %0d cycles checked, %0d errors", name, armed, checked_cycles, errors);
  endfunction
endclass
