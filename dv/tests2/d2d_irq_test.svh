// Silent peer and link-lost interrupts, and the exchange counters

class d2d_irq_test extends d2d_test_base;
  int unsigned resend_interval = 1000;
  int unsigned silent_count = 4;
  logic [31:0] exchange_irqs = (32'd1 << IrqLinkLost) | (32'd1 << IrqSilent);

  // First cycle with each die's interrupt pin high since the last arm, 0 when none
  longint unsigned irq_rise[2];

  // Figures
  longint silent_delay = -1;
  longint lost_delay[2] = '{-1, -1};
  int unsigned exact_reads = 0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_irq_test");
    demand[0] = '{w(30.0), w(30.0)};
    demand[1] = '{w(25.0), w(25.0)};
  endfunction

  task automatic watch_irq();
    forever begin
      @(env.sampled);
      foreach (irq_rise[i]) if (irq_rise[i] == 0 && env.dies[i].vif.irq === 1'b1) irq_rise[i] = env.cycle;
    end
  endtask

  // Clear the exchange causes on both dies and watch the pins from then on
  task automatic arm(string when);
    for (int unsigned die = 0; die < 2; die++) wr(die, RegIrqStatus, exchange_irqs);
    env.wait_cycles(2);
    for (int unsigned die = 0; die < 2; die++)
      check(env.dies[die].vif.irq === 1'b0, $sformatf("%s: die %0d interrupt pin high after the clear", when, die));
    irq_rise = '{0, 0};
  endtask

  task automatic irq_bit(int unsigned die, int unsigned cause, bit expect_set, string when);
    rd_check(die, RegIrqStatus, expect_set ? (32'd1 << cause) : 32'd0,
             $sformatf("%s: IRQ_STATUS bit %0d", when, cause), 32'd1 << cause);
  endtask

  // Drive the primary's platform power limit, which is S
  task automatic set_socket(real watts_value);
    env.dies[0].platform.set_limits(pwr_t'(w(watts_value)), '1);
  endtask

  // Wait for the next new grant and return the index of its first resend
  task automatic wait_grant(string when, output int unsigned first_resend);
    int unsigned grants = env.xchg.grants;
    longint unsigned last = env.cycle + period_cycles;
    while (env.xchg.grants == grants && env.cycle < last) @(env.sampled);
    check(env.xchg.grants > grants, $sformatf("%s: no new grant within a control period", when));
    first_resend = env.xchg.resend_cycles.size();
  endtask

  // Wait for resend k (from 1) of a grant and return the cycle its valid rose, 0 when it never came
  task automatic wait_resend(int unsigned first_resend, int unsigned k, output longint unsigned queued);
    longint unsigned last = env.cycle + (k + 2) * resend_interval;
    while (env.xchg.resend_cycles.size() < first_resend + k && env.cycle < last) @(env.sampled);
    queued = (env.xchg.resend_cycles.size() >= first_resend + k) ? env.xchg.resend_queued[first_resend+k-1] : 0;
    check(queued != 0, $sformatf("resend %0d of the grant not seen", k));
  endtask

  // Let the secondary's reports through again and wait for the acknowledgement
  task automatic unmute(string when);
    longint unsigned last = env.cycle + 2 * period_cycles;
    env.link.mute[1] = 1'b0;
    while (!env.xchg.acked && env.cycle < last) @(env.sampled);
    check(env.xchg.acked, $sformatf("%s: the grant was not acknowledged after the reports came back", when));
  endtask

  virtual task run();
    longint unsigned reached, queued, prior, fall, at, at_secondary;
    int unsigned first;
    int unsigned exact;

    exchange_up();
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    fork
      watch_irq();
    join_none

    progress("enable the exchange interrupts, a resend interval of 1000 cycles");
    for (int unsigned die = 0; die < 2; die++) begin
      wr(die, RegIrqEn, exchange_irqs);
      irq_bit(die, IrqLinkLost, 1'b0, "after bring-up");
      irq_bit(die, IrqSilent, 1'b0, "after bring-up");
    end
    wr(0, RegD2dResendInterval, resend_interval);
    wait_counters_quiet(1100, env.cycle + period_cycles);
    check_counters("after bring-up", 1'b0, exact);
    exact_reads += exact;

    // Silent count 0 never raises the cause
    progress("silent count 0, the secondary's reports are lost, S falls to 90 W");
    wr(0, RegD2dSilentCount, 0);
    arm("silent count 0");
    env.link.mute[1] = 1'b1;
    set_socket(90.0);
    wait_grant("S at 90 W", first);
    wait_resend(first, 2 * silent_count, queued);
    env.wait_cycles(10);
    check(irq_rise[0] == 0 && irq_rise[1] == 0,
          $sformatf("interrupt pins rose in cycles %0d and %0d with a silent count of 0", irq_rise[0], irq_rise[1]));
    irq_bit(0, IrqSilent, 1'b0, "silent count 0");
    unmute("silent count 0");

    // The cause sets with the resend that reaches the silent count
    progress($sformatf("silent count %0d, the secondary's reports are lost, S falls to 80 W", silent_count));
    wr(0, RegD2dSilentCount, silent_count);
    wait_counters_quiet(1100, env.cycle + period_cycles);
    arm("silent count");
    env.link.mute[1] = 1'b1;
    set_socket(80.0);
    wait_grant("S at 80 W", first);
    wait_resend(first, silent_count - 1, prior);
    env.wait_cycles(10);
    check(irq_rise[0] == 0, $sformatf("silent-peer interrupt in cycle %0d, before resend %0d (cycle %0d)", irq_rise[0],
                                      silent_count, prior));
    irq_bit(0, IrqSilent, 1'b0, $sformatf("after resend %0d", silent_count - 1));
    wait_resend(first, silent_count, queued);
    env.wait_cycles(10);
    silent_delay = (irq_rise[0] == 0) ? -1 : longint'(irq_rise[0]) - longint'(queued);
    check(irq_rise[0] >= queued && irq_rise[0] <= queued + 3,
          $sformatf("silent-peer interrupt pin rose in cycle %0d, resend %0d left in cycle %0d (window 0 to 3 cycles)",
                    irq_rise[0], silent_count, queued));
    irq_bit(0, IrqSilent, 1'b1, $sformatf("after resend %0d", silent_count));
    irq_bit(0, IrqLinkLost, 1'b0, "silent peer");
    check(irq_rise[1] == 0, $sformatf("secondary interrupt pin rose in cycle %0d while its reports were lost", irq_rise[1]));

    // Further resends of the same grant do not raise it again
    progress("clear the silent-peer status, three more resends of the same grant");
    arm("after the silent-peer interrupt");
    wait_resend(first, silent_count + 3, queued);
    env.wait_cycles(10);
    check(irq_rise[0] == 0, $sformatf("silent-peer interrupt raised again in cycle %0d", irq_rise[0]));
    irq_bit(0, IrqSilent, 1'b0, "after three more resends");
    unmute("silent peer");
    wait_counters_quiet(1100, env.cycle + period_cycles);
    check_counters("after the silent peer", 1'b0, exact);
    exact_reads += exact;

    // A fall of link-up while both roles are active raises link-lost on both dies
    progress("take the link down for 1500 cycles with both roles active");
    arm("link lost");
    env.link.down(1500);
    while (env.link.link_up) @(env.sampled);
    fall = env.link.last_fall;
    while (!env.link.link_up) @(env.sampled);
    env.wait_cycles(10);
    for (int unsigned die = 0; die < 2; die++) begin
      lost_delay[die] = (irq_rise[die] == 0) ? -1 : longint'(irq_rise[die]) - longint'(fall);
      check(irq_rise[die] > fall && irq_rise[die] <= fall + 3,
            $sformatf("die %0d link-lost interrupt pin rose in cycle %0d, link-up fell in cycle %0d (window 1 to 3 cycles)",
                      die, irq_rise[die], fall));
      irq_bit(die, IrqLinkLost, 1'b1, "after the link fell");
    end
    wait_reference(env.cycle, 3 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after the link came back (%s)", reference_image()));
    wait_counters_quiet(1100, env.cycle + period_cycles);
    check_counters("after the link fell", 1'b0, exact);
    exact_reads += exact;
    final_figures("interrupts and counters");

    // A standalone die never raises link-lost and counts no link-down cycles
    progress("both dies standalone, take the link down for 1000 cycles");
    for (int unsigned die = 0; die < 2; die++) set_capping(die, 1'b0);
    for (int unsigned die = 0; die < 2; die++) wr_shadow(die, RegD2dRole, D2dRoleStandalone);
    fork
      wait_boundary(0, at);
      wait_boundary(1, at_secondary);
    join
    env.wait_cycles(10);
    arm("standalone");
    env.link.down(1000);
    while (env.link.link_up) @(env.sampled);
    while (!env.link.link_up) @(env.sampled);
    env.wait_cycles(10);
    for (int unsigned die = 0; die < 2; die++) begin
      check(irq_rise[die] == 0, $sformatf("standalone die %0d interrupt pin rose in cycle %0d at a fall of link-up", die,
                                          irq_rise[die]));
      irq_bit(die, IrqLinkLost, 1'b0, "standalone, after the link fell");
    end
    wait_counters_quiet(1100, env.cycle + period_cycles);
    check_counters("standalone, after the link fell", 1'b0, exact);
    exact_reads += exact;

    $display("FIGURE silent peer: interrupt pin %0d cycles after resend %0d of one grant left (window 0 to 3), none before it, none again over three more resends, none with a silent count of 0 over %0d resends",
             silent_delay, silent_count, 2 * silent_count);
    $display("FIGURE link lost: interrupt pins %0d and %0d cycles after link-up fell with both roles active (window 1 to 3), none with both dies standalone",
             lost_delay[0], lost_delay[1]);
    $display("FIGURE exchange counters: %0d of 32 counter reads exact against the bench's counts, the rest within the 1000-cycle settle window",
             exact_reads);
  endtask
endclass
