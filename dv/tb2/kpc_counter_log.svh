// Exchange counters of both dies as the bench counts them

class kpc_counter_log;
  kpc_die_env      dies[2];
  kpc_xchg_checker xchg;

  // Stretches of link-down cycles that count, per die, the last one open while down
  longint unsigned down_from[2][$];
  longint unsigned down_to[2][$];
  bit              down_open[2];
  int unsigned     role[2];   // role in force in the sampled cycle

  function new(kpc_die_env die0, kpc_die_env die1, kpc_xchg_checker xchg);
    dies[0] = die0;
    dies[1] = die1;
    this.xchg = xchg;
    foreach (role[i]) begin
      role[i] = D2dRoleStandalone;
      down_open[i] = 1'b0;
    end
  endfunction

  // Count the cycles with link-up low while the role in force is active
  function void sample(longint unsigned cycle);
    foreach (dies[i]) begin
      if (dies[i].in_reset()) begin
        down_from[i].delete();
        down_to[i].delete();
        down_open[i] = 1'b0;
        role[i] = D2dRoleStandalone;
        continue;
      end
      if (role[i] != D2dRoleStandalone && dies[i].vif.d2d_rx.link_up !== 1'b1) begin
        if (down_open[i]) down_to[i][down_to[i].size()-1] = cycle;
        else begin
          down_from[i].push_back(cycle);
          down_to[i].push_back(cycle);
        end
        down_open[i] = 1'b1;
      end else down_open[i] = 1'b0;
      role[i] = dies[i].regs.act.role;
    end
  endfunction

  static function longint unsigned count_list(longint unsigned cycles[$], longint unsigned from, longint unsigned limit);
    longint unsigned n = 0;
    foreach (cycles[i]) if (cycles[i] >= from && cycles[i] < limit) n++;
    return n;
  endfunction

  // Events of counter index on a die from its last reset up to a cycle,
  // with die 0 as the primary
  function longint unsigned count(int unsigned die, int unsigned index, longint unsigned limit);
    longint unsigned from = dies[die].release_cycle;
    longint unsigned n = 0;
    case (index)
      CntGrantSent: return (die == 0) ? count_list(xchg.grant_cycles, from, limit) : 0;
      CntResend: return (die == 0) ? count_list(xchg.resend_cycles, from, limit) : 0;
      CntReportRx: return (die == 0) ? count_list(xchg.report_rx_cycles, from, limit) : 0;
      CntLinkDown: begin
        foreach (down_from[die][i]) begin
          longint unsigned last = (down_to[die][i] < limit) ? down_to[die][i] : limit - 1;
          if (down_from[die][i] < limit && down_from[die][i] >= from) n += last - down_from[die][i] + 1;
        end
        return n;
      end
      default: return 0;
    endcase
  endfunction

  // Last cycle of any counted event
  function longint unsigned last_event();
    longint unsigned last = 0;
    if (xchg.grant_cycles.size() > 0 && xchg.grant_cycles[$] > last) last = xchg.grant_cycles[$];
    if (xchg.resend_cycles.size() > 0 && xchg.resend_cycles[$] > last) last = xchg.resend_cycles[$];
    if (xchg.report_rx_cycles.size() > 0 && xchg.report_rx_cycles[$] > last) last = xchg.report_rx_cycles[$];
    foreach (down_to[i]) if (down_to[i].size() > 0 && down_to[i][$] > last) last = down_to[i][$];
    return last;
  endfunction
endclass
