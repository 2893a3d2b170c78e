// Register mirror of one die, pending and active copies

typedef struct {
  bit          cap_en;
  int unsigned parts_in_use;
  longint      socket_limit;
  longint      demand[DieParts];
  longint      guarantee[DieParts];
  int unsigned part_weight[DieParts];
  int unsigned core_map[DieCores];
  int unsigned role;
  int unsigned weight_primary;
  int unsigned weight_secondary;
  longint      peer_reserve;
  longint      uncapped_draw;
  longint      grant_step;
  int unsigned resend_interval;
  int unsigned silent_count;
} kpc_die_regs_t;

// Value of a register in force from a cycle on
typedef struct {
  longint unsigned from;
  longint          value;
} kpc_reg_change_t;

class kpc_die_mirror extends kpc_axi_observer;
  int unsigned die;
  kpc_die_regs_t pend;
  kpc_die_regs_t act;
  longint unsigned last_strobe = 0;
  bit strobe_seen = 1'b0;
  int unsigned strobes = 0;
  longint unsigned now = 0;

  // Uncapped draw over time, since the write response comes after the change
  kpc_reg_change_t uncapped_hist[$];

  function new(int unsigned die);
    super.new($sformatf("die%0d.regs", die));
    this.die = die;
    block_reset();
  endfunction

  // Reset values of the registers
  function void block_reset();
    pend.cap_en = 1'b0;
    pend.parts_in_use = 1;
    pend.socket_limit = 'hFF_FFFF;
    foreach (pend.demand[p]) begin
      pend.demand[p] = 0;
      pend.guarantee[p] = 0;
      pend.part_weight[p] = 1;
    end
    foreach (pend.core_map[c]) pend.core_map[c] = 0;
    pend.role = D2dRoleStandalone;
    pend.weight_primary = 1;
    pend.weight_secondary = 1;
    pend.peer_reserve = 'hFF_FFFF;
    pend.uncapped_draw = 'hFF_FFFF;
    pend.grant_step = 1024;
    pend.resend_interval = 4000;
    pend.silent_count = 8;
    act = pend;
    strobe_seen = 1'b0;
    uncapped_hist.delete();
    uncapped_hist.push_back('{from: now, value: pend.uncapped_draw});
  endfunction

  // Load the shadowed copies at a period strobe
  function void load();
    act.parts_in_use = pend.parts_in_use;
    act.socket_limit = pend.socket_limit;
    act.demand = pend.demand;
    act.guarantee = pend.guarantee;
    act.part_weight = pend.part_weight;
    act.core_map = pend.core_map;
    act.role = pend.role;
    act.weight_primary = pend.weight_primary;
    act.weight_secondary = pend.weight_secondary;
    act.peer_reserve = pend.peer_reserve;
    act.grant_step = pend.grant_step;
  endfunction

  // Period strobe of the die, seen at the edge that ends its cycle
  function void sample(longint unsigned cycle, bit period, int unsigned released);
    now = cycle;
    if (released <= 2 || !period) return;
    load();
    last_strobe = cycle;
    strobe_seen = 1'b1;
    strobes++;
  endfunction

  // Accepted write: the state changes at the end of cycle 2 after the handshake
  virtual function void access_done(axi_access_t acc);
    longint unsigned change;
    logic [31:0] d;
    bit shadowed;
    if (!acc.write || acc.status != AxiOkay) return;
    change = acc.hs_cycle + 2;
    d = acc.data;
    shadowed = 1'b1;
    if (acc.strb != 4'hF) error($sformatf("write 0x%04h with strobes %h, the mirror takes whole words", acc.addr, acc.strb));
    case (acc.addr)
      RegCtrl: begin
        pend.cap_en = d[CtrlCapEn];
        act.cap_en = d[CtrlCapEn];
        shadowed = 1'b0;
      end
      RegMode: pend.parts_in_use = d[11:8];
      RegSocketLimit: pend.socket_limit = d[23:0];
      RegD2dRole: pend.role = d[1:0];
      RegD2dWeights: begin
        pend.weight_primary = d[D2dWeightPrimary+:8];
        pend.weight_secondary = d[D2dWeightSecondary+:8];
      end
      RegD2dPeerReserve: pend.peer_reserve = d[23:0];
      RegD2dGrantStep: pend.grant_step = d[23:0];
      RegD2dUncappedDraw: begin
        pend.uncapped_draw = d[23:0];
        act.uncapped_draw = d[23:0];
        uncapped_hist.push_back('{from: change + 1, value: longint'(d[23:0])});
        shadowed = 1'b0;
      end
      RegD2dResendInterval: begin
        pend.resend_interval = d[15:0];
        act.resend_interval = d[15:0];
        shadowed = 1'b0;
      end
      RegD2dSilentCount: begin
        pend.silent_count = d[7:0];
        act.silent_count = d[7:0];
        shadowed = 1'b0;
      end
      default: begin
        if (acc.addr >= CoreMapBase && acc.addr < CoreMapBase + 4 * DieCores)
          pend.core_map[(acc.addr-CoreMapBase)/4] = d[2:0];
        else if (acc.addr >= PartBase && acc.addr < PartBase + PartStride * DieParts) begin
          int unsigned p = (acc.addr - PartBase) / PartStride;
          logic [15:0] offset = 16'((acc.addr - PartBase) % PartStride);
          if (offset == PartDemand) pend.demand[p] = d[23:0];
          else if (offset == PartGuarantee) pend.guarantee[p] = d[23:0];
          else if (offset == PartWeight) pend.part_weight[p] = d[7:0];
        end
      end
    endcase
    // A strobe after the change and before this report has already loaded the write
    if (shadowed && strobe_seen && last_strobe > change) load();
  endfunction

  // Uncapped draw in force in a cycle
  function longint uncapped_at(longint unsigned cycle);
    longint value = uncapped_hist[0].value;
    longint unsigned from = 0;
    foreach (uncapped_hist[i])
      if (uncapped_hist[i].from <= cycle && uncapped_hist[i].from >= from) begin
        from = uncapped_hist[i].from;
        value = uncapped_hist[i].value;
      end
    return value;
  endfunction

  // Cores that belong to partition p in the active map
  function int unsigned part_cores(int unsigned p);
    int unsigned n = 0;
    foreach (act.core_map[c]) if (act.core_map[c] == p) n++;
    return n;
  endfunction

  // Guaranteed claim of the die from its active registers, with no leakage
  // and every core in a partition in use
  function longint guar_claim();
    longint g = 0;
    for (int unsigned p = 0; p < act.parts_in_use && p < DieParts; p++)
      if (part_cores(p) > 0) g += act.guarantee[p];
    return g;
  endfunction
endclass
