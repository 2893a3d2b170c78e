// Every interrupt cause of one die set, cleared while present and cleared after it goes

class cov_irq_causes extends slow_test_base;
  // Causes a standalone die can raise, the exchange causes follow them
  localparam int unsigned DieCauses = IrqLinkLost;

  int unsigned set_bound[DieCauses] = '{2000, 2000, 2000, 500, 3000, 8000, 2000, 12000, 12000, 3000};
  int unsigned clear_bound[DieCauses] = '{2000, 2000, 2000, 500, 6000, 8000, 2000, 12000, 12000, 3000};

  function new(kpc_env env);
    super.new(env, "cov_irq_causes");
  endfunction

  // Raise or remove the condition behind one cause
  task automatic set_cause(int unsigned b, bit on);
    case (b)
      IrqWarn: for (int s = 20; s < 24; s++) env.therm[s].force_code = on ? 3200 : -1;
      IrqTrip: for (int s = 24; s < 28; s++) env.therm[s].force_code = on ? 3700 : -1;
      IrqFault: env.therm[5].force_code = on ? 0 : -1;
      IrqProchot: env.platform.set_prochot(on, 700);
      IrqPeak: for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomPeakLimit), on ? 1 : 16'hFFFF);
      IrqSustained: for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomSustLimit), on ? 1 : 16'hFFFF);
      IrqOverrun: env.evt_window = on ? 60 : 200;
      IrqOversub: wr(RegSocketLimit, on ? 4 * 1024 : 24'hFFFFFF);
      IrqMapError: wr(RegMode, on ? 32'h100 : 32'h800);
      default: begin
        // Hold a clock handshake of domain 2 open past the timeout
        if (on) wr(RegHsTimeout, 100);
        env.cg[2].silent = on;
        for (int s = 8; s < 12; s++) env.therm[s].force_code = on ? 3200 : -1;
      end
    endcase
  endtask

  // Poll IRQ_STATUS until the bit is set
  task automatic wait_set(int unsigned b);
    logic [31:0] v;
    longint unsigned t0 = env.vif.cycle;
    forever begin
      rd(RegIrqStatus, v);
      if (v[b]) break;
      if (env.vif.cycle - t0 > set_bound[b]) begin
        error($sformatf("IRQ_STATUS bit %0d not set %0d cycles after its cause", b, set_bound[b]));
        break;
      end
      env.wait_cycles(40);
    end
    check(env.vif.irq, $sformatf("irq low with IRQ_STATUS bit %0d set and enabled", b));

    // Check the domain flag behind a current-limit cause in every domain
    if (b == IrqPeak || b == IrqSustained) begin
      int unsigned flag = (b == IrqPeak) ? 0 : 1;
      env.wait_cycles(800);
      for (int d = 0; d < MaxDomains; d++) begin
        rd(dom_addr(d, DomFlags), v);
        check(v[flag], $sformatf("domain %0d FLAGS 0x%02h without bit %0d under a limit of 1", d, v, flag));
      end
    end
  endtask

  // Clear the bit until it stays clear once its cause has gone
  task automatic wait_clear(int unsigned b);
    logic [31:0] v;
    longint unsigned t0 = env.vif.cycle;
    forever begin
      wr(RegIrqStatus, 1 << b);
      rd(RegIrqStatus, v);
      if (!v[b]) break;
      if (env.vif.cycle - t0 > clear_bound[b]) begin
        error($sformatf("IRQ_STATUS bit %0d still set %0d cycles after its cause went", b, clear_bound[b]));
        break;
      end
      env.wait_cycles(100);
    end
  endtask

  virtual task run();
    logic [31:0] v;
    int unsigned order[DieCauses] = '{IrqTimeout, IrqWarn, IrqTrip, IrqFault, IrqProchot, IrqPeak, IrqSustained,
                                     IrqOverrun, IrqOversub, IrqMapError};
    progress("reset, 200-cycle windows, 20-window periods, 2-window buckets, eight partitions");
    start();
    wr(RegPeriodWindows, 20);
    wr(RegWindowCycles, 200);
    wr(RegBucketWindows, 2);
    env.evt_window = 200;
    set_weights(null, 1024, 10);
    wr(RegMode, 32'h800);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.6);
      wr(core_map_addr(c), c % 8);
    end
    for (int q = 0; q < 8; q++) begin
      wr(part_addr(q, PartDemand), 5 * 1024);
      wr(part_addr(q, PartGuarantee), 1024);
    end
    enable_dvfs();
    while (env.reg_ref.win != 200) env.wait_cycles(200);
    env.wait_cycles(2000);

    // Start from a clear status with every cause enabled
    wr(RegIrqEn, (1 << IrqCount) - 1);
    wr(RegIrqStatus, (1 << IrqCount) - 1);
    rd(RegIrqStatus, v);
    check(v[IrqCount-1:0] == 0, $sformatf("IRQ_STATUS 0x%03h after clearing with no cause present", v));
    check(!env.vif.irq, "irq high with a clear status");

    foreach (order[i]) begin
      int unsigned b = order[i];

      // Turn capping on after the timeout step, which needs the domains at the boot ratio
      if (b == IrqWarn) wr(RegCtrl, (1 << CtrlDvfsEn) | (1 << CtrlCapEn));
      progress($sformatf("cause %0d: raise it", b));
      set_cause(b, 1'b1);
      wait_set(b);

      // Clear while the cause is present; repeat for the pulse cause until a pulse lands in time
      for (int n = 0; n < ((b == IrqOverrun) ? 20 : 1); n++) begin
        wr(RegIrqStatus, 1 << b);
        rd(RegIrqStatus, v);
        if (v[b]) break;
      end
      check(v[b], $sformatf("IRQ_STATUS bit %0d cleared while its cause is present", b));
      progress($sformatf("cause %0d: remove it", b));
      set_cause(b, 1'b0);
      wait_clear(b);
      if (b == IrqTimeout) wr(RegHsTimeout, 4000);

      // Clear what the step raised on the side and let the domains settle
      env.wait_cycles(3000);
      rd(RegIrqStatus, v);
      check(v[IrqCount-1:DieCauses] == 0, $sformatf("IRQ_STATUS 0x%04h with an exchange cause on a standalone die", v));
      wr(RegIrqStatus, (1 << IrqCount) - 1);
    end
    rd(RegIrqStatus, v);
    check(v[IrqCount-1:0] == 0, $sformatf("IRQ_STATUS 0x%03h at the end with no cause present", v));
    rd(RegIrqEn, v);
    check(v[IrqCount-1:DieCauses] == '1, $sformatf("IRQ_EN 0x%04h without every exchange cause enabled", v));
    progress("exchange causes 10 to 12 stayed clear on a standalone die with the link down");
    check(!env.vif.irq, "irq high at the end with a clear status");
  endtask
endclass
