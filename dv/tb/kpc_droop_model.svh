// Droop path reference model and cycle-bounded checks

class kpc_droop_model extends kpc_ref_model;
  kpc_reg_ref regs;

  // Front end
  logic [NumTapsFixed-1:0] in_reg[MaxCores];
  int unsigned cnt_reg[MaxCores];
  bit          h[MaxCores][NumLevels];
  int unsigned enter[MaxDomains][NumLevels];
  int unsigned leave[MaxDomains][NumLevels];

  // Operating point seen from the clock-generator pins
  int unsigned ratio[MaxDomains];

  // Response
  int unsigned lvl[MaxCores];
  int unsigned hold[MaxCores];
  bit [1:0]    carry[MaxCores];     // bit 0 stretch, bit 1 throttle
  int unsigned rel_count[MaxDomains];  // cycles since the last granted release step
  int unsigned rel_ptr[MaxDomains];    // position of the last granted core
  int unsigned act_reg = 0;
  int unsigned lim_prev[MaxCores];  // droop limit of the cycle before
  bit          lim_prev_valid = 1'b0;

  // Checking mode
  longint unsigned exact_from = 64'hFFFF_FFFF_FFFF_FFFF;  // cycle from which the slow limits are 15
  bit          enabled = 1'b1;
  int unsigned rel = 0;
  bit          seen_reset = 1'b0;

  // Requirement checks
  int unsigned below_unstretched[MaxCores];
  int unsigned below_unlimited[MaxCores];
  int unsigned last_stretch[MaxCores];
  longint unsigned stretch_since[MaxCores];
  longint unsigned crossings = 0;
  longint unsigned stretched_cycles = 0;
  longint unsigned release_steps = 0;
  longint unsigned max_level_seen = 0;
  int unsigned exact_errors = 0;
  int unsigned max_stretch_wait = 0;    // longest run below threshold without stretch
  int unsigned max_dispatch_wait = 0;   // longest run below threshold without a dispatch limit

  function new(kpc_reg_ref regs);
    super.new("droop_ref");
    this.regs = regs;
    reset_state();
  endfunction

  function void reset_state();
    foreach (in_reg[c]) begin
      in_reg[c] = '1;
      cnt_reg[c] = 63;
      lvl[c] = 0;
      hold[c] = 0;
      carry[c] = 2'b00;
      foreach (h[c][l]) h[c][l] = 1'b0;
      below_unstretched[c] = 0;
      below_unlimited[c] = 0;
      last_stretch[c] = 0;
    end
    foreach (enter[d]) begin
      foreach (enter[d][l]) begin
        enter[d][l] = 0;
        leave[d][l] = 0;
      end
      ratio[d] = KpcDefaultCfg.BootRatio;
      rel_count[d] = 65535;
      rel_ptr[d] = 3;
    end
    act_reg = 0;
    lim_prev_valid = 1'b0;
  endfunction

  // Three-tap majority with the end taps passed through, then the ones count
  static function int unsigned ones_corrected(logic [NumTapsFixed-1:0] code);
    logic [NumTapsFixed-1:0] lo = code << 1;
    logic [NumTapsFixed-1:0] hi = code >> 1;
    logic [NumTapsFixed-1:0] maj = (lo & code) | (code & hi) | (lo & hi);
    maj[0] = code[0];
    maj[NumTapsFixed-1] = code[NumTapsFixed-1];
    return $countones(maj);
  endfunction

  static function bit [1:0] effects(int unsigned a);
    case (a)
      0: return 2'b01;
      1: return 2'b10;
      default: return 2'b11;
    endcase
  endfunction

  // Register values of the current cycle
  logic [31:0] r_ctrl, r_mode, r_disp;
  int unsigned r_stagger;
  int unsigned r_hold[MaxDomains];
  int unsigned r_ceil[MaxDomains];
  logic [31:0] r_thr[MaxDomains];

  function void fetch_regs();
    r_ctrl = regs.get(RegCtrl);
    r_mode = regs.get(RegMode);
    r_disp = regs.get(RegDroopDisp);
    r_stagger = regs.get(RegReleaseStagger) & 16'hFFFF;
    foreach (r_hold[d]) begin
      r_hold[d] = regs.get(dom_addr(d, DomHoldTime)) & 16'hFFFF;
      r_ceil[d] = regs.get(dom_addr(d, DomPropCeil)) & 3;
      r_thr[d] = regs.get(dom_addr(d, DomDroopThr));
    end
  endfunction

  function int unsigned disp_of(int unsigned level);
    return (r_disp >> (4 * level)) & 4'hF;
  endfunction

  // Requested level from the count register and thresholds of this cycle
  function int unsigned fe_level(int unsigned c, bit en, output bit a[NumLevels]);
    int unsigned d = c / 4;
    int unsigned lv = 0;
    a[0] = 1'b0;
    for (int l = 1; l < NumLevels; l++) begin
      a[l] = en && ((cnt_reg[c] < enter[d][l]) || (h[c][l] && cnt_reg[c] < leave[d][l]));
      if (a[l]) lv = l;
    end
    return lv;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    bit en;
    int unsigned req[MaxCores];
    bit a_next[MaxCores][NumLevels];
    int unsigned prop[MaxDomains];
    int unsigned tgt[MaxCores];
    bit          due[MaxCores];
    bit          granted[MaxCores];
    int unsigned glob_act;
    int unsigned lim_now[MaxCores];
    int unsigned max_disp;

    if (!s.rst_n || s.rst_pulse) seen_reset = 1'b1;
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);

    // Nothing is known before the first reset
    if (!seen_reset) return;

    // Reset values while the block is in reset
    if (rel <= regs.rst_sync_stages) begin
      // Flops from random state may only take the power-on reset at the first edge
      foreach (s.core_out[c]) begin
        if (!enabled || s.cycle < 2) break;
        checks++;
        if (!(s.core_out[c].stretch == 0)) error($sformatf("cycle %0d in reset: core %0d stretch %0d", s.cycle, c,
                                                   s.core_out[c].stretch));
      end
      reset_state();
      return;
    end
    if (!enabled) return;
    fetch_regs();

    // Outputs of this cycle
    foreach (s.core_out[c]) begin
      bit [1:0] m = effects(act_reg) | carry[c];
      int unsigned exp_stretch = m[0] ? lvl[c] : 0;
      lim_now[c] = m[1] ? disp_of(lvl[c]) : 15;
      if (s.core_out[c].stretch != level_t'(exp_stretch)) begin
        exact_errors++;
        error($sformatf("cycle %0d core %0d: stretch %0d, model %0d (level %0d, action %0d, carry %b)", s.cycle, c,
                        s.core_out[c].stretch, exp_stretch, lvl[c], act_reg, carry[c]));
      end
      checks++;
      if (lim_prev_valid) begin
        bit dispatch_exact = s.cycle >= exact_from;
        checks++;
        if (dispatch_exact ? (s.core_out[c].dispatch != disp_t'(lim_prev[c]))
                           : (s.core_out[c].dispatch > disp_t'(lim_prev[c]))) begin
          exact_errors++;
          error($sformatf("cycle %0d core %0d: dispatch %0d, droop limit of the cycle before %0d%s", s.cycle, c,
                          s.core_out[c].dispatch, lim_prev[c], dispatch_exact ? " (exact)" : " (bound)"));
        end
      end
      if (lvl[c] > max_level_seen) max_level_seen = lvl[c];
      if (s.core_out[c].stretch != 0) stretched_cycles++;
    end

    // Requirement bounds on the pins
    max_disp = disp_of(1);
    if (disp_of(2) > max_disp) max_disp = disp_of(2);
    if (disp_of(3) > max_disp) max_disp = disp_of(3);
    foreach (s.core_out[c]) begin
      int unsigned n = ones_corrected(s.code[c]);
      int unsigned d = c / 4;
      bit below = r_ctrl[0] && (n < enter[d][1]);
      bit [1:0] m = effects(act_reg) | carry[c];
      int unsigned st = s.core_out[c].stretch;
      if (below && m[0] && st == 0) below_unstretched[c]++;
      else begin
        if (below_unstretched[c] > max_stretch_wait) max_stretch_wait = below_unstretched[c];
        below_unstretched[c] = 0;
      end
      checks++;
      if (!(below_unstretched[c] <= 3)) error($sformatf("cycle %0d core %0d: below threshold and unstretched for %0d cycles",
                                                 s.cycle, c, below_unstretched[c]));
      if (below && m[1] && s.core_out[c].dispatch > disp_t'(max_disp)) below_unlimited[c]++;
      else begin
        if (below_unlimited[c] > max_dispatch_wait) max_dispatch_wait = below_unlimited[c];
        below_unlimited[c] = 0;
      end
      checks++;
      if (!(below_unlimited[c] <= 4)) error($sformatf("cycle %0d core %0d: below threshold with dispatch %0d for %0d cycles",
                                               s.cycle, c, s.core_out[c].dispatch, below_unlimited[c]));
      if (st < last_stretch[c]) begin
        int unsigned ht = (r_hold[d] == 0) ? 1 : r_hold[d];
        release_steps++;
        checks++;
        if (!(last_stretch[c] - st == 1)) error($sformatf("cycle %0d core %0d: stretch fell from %0d to %0d", s.cycle, c,
                                                   last_stretch[c], st));
        checks++;
        if (!(s.cycle - stretch_since[c] >= ht)) error($sformatf("cycle %0d core %0d: stretch released after %0d cycles at level %0d, hold time %0d", s.cycle, c,
                        int'(s.cycle - stretch_since[c]), last_stretch[c], ht));
      end
      if (st != last_stretch[c]) stretch_since[c] = s.cycle;
      if (st > 0 && last_stretch[c] == 0) crossings++;
      last_stretch[c] = st;
    end

    // Front-end requests from the registers of this cycle
    en = r_ctrl[0];
    foreach (req[c]) req[c] = fe_level(c, en, a_next[c]);

    // Propagation and levels
    foreach (prop[d]) begin
      int unsigned ceil = r_ceil[d];
      int unsigned mx = 0;
      for (int k = 0; k < 4; k++) if (req[4*d+k] > mx) mx = req[4*d+k];
      prop[d] = (ceil == 0) ? 0 : ((mx < ceil) ? mx : ceil);
    end
    glob_act = (r_mode >> 4) & 3;
    foreach (lvl[c]) begin
      int unsigned d = c / 4;
      tgt[c] = (req[c] > prop[d]) ? req[c] : prop[d];
      due[c] = (tgt[c] < lvl[c]) && (hold[c] + 1 >= r_hold[d]);
      granted[c] = 1'b0;
    end

    // Release slot per domain
    foreach (rel_count[d]) begin
      bit slot_free = (r_stagger == 0) || (rel_count[d] + 1 >= r_stagger);
      int first = -1;

      // Find the first due core after the pointer
      for (int k = 1; k <= 4; k++) begin
        int unsigned pos = (rel_ptr[d] + k) % 4;
        if (due[4*d+pos]) begin
          first = pos;
          break;
        end
      end

      // Grant the first due core, or every due core without a stagger
      if (slot_free && first >= 0) begin
        if (r_stagger == 0) for (int k = 0; k < 4; k++) granted[4*d+k] = due[4*d+k];
        else granted[4*d+first] = 1'b1;
        rel_count[d] = 0;
        rel_ptr[d] = first;
      end else if (rel_count[d] < 65535) begin
        rel_count[d]++;
      end
    end

    foreach (lvl[c]) begin
      int unsigned l_next;
      if (tgt[c] > lvl[c]) begin
        l_next = tgt[c];
        hold[c] = 0;
      end else if (tgt[c] == lvl[c]) begin
        l_next = lvl[c];
        hold[c] = 0;
      end else if (due[c] && granted[c]) begin
        l_next = lvl[c] - 1;
        hold[c] = 0;
      end else if (due[c]) begin
        // Wait for the slot with the hold count kept
        l_next = lvl[c];
      end else begin
        l_next = lvl[c];
        hold[c]++;
      end
      if (l_next == 0) carry[c] = 2'b00;
      else if (glob_act != act_reg && lvl[c] > 0) carry[c] = carry[c] | effects(act_reg);
      lvl[c] = l_next;
      foreach (h[c][l]) h[c][l] = a_next[c][l];
    end
    act_reg = glob_act;
    foreach (lim_prev[c]) lim_prev[c] = lim_now[c];
    lim_prev_valid = 1'b1;

    // Thresholds from the operating point of this cycle
    foreach (enter[d]) begin
      int unsigned rn = s.cg_req[d].req ? s.cg_req[d].ratio : ratio[d];
      int unsigned b = regs.get(baseline_addr(d, ratio[d] / 4)) & 6'h3F;
      int unsigned thr = r_thr[d];
      int unsigned hy = (thr >> 24) & 6'h3F;
      if (s.cg_req[d].req) begin
        int unsigned b2 = regs.get(baseline_addr(d, rn / 4)) & 6'h3F;
        if (b2 > b) b = b2;
      end
      for (int l = 1; l < NumLevels; l++) begin
        int unsigned e = b + ((thr >> (8 * (l - 1))) & 6'h3F);
        enter[d][l] = e;
        leave[d][l] = (e + hy > 127) ? 127 : e + hy;
      end
      if (s.cg_req[d].req && s.cg_rsp[d].lock) ratio[d] = s.cg_req[d].ratio;
    end

    // Pipeline registers
    foreach (in_reg[c]) begin
      cnt_reg[c] = ones_corrected(in_reg[c]);
      in_reg[c] = s.code[c];
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors (%0d exact), %0d stretch onsets, %0d release steps, %0d stretched core-cycles, max level %0d",
             name, checks, errors, exact_errors, crossings, release_steps, stretched_cycles, max_level_seen);
    $display("%s: measured cycles below threshold before stretch %0d (bound 3), before a dispatch limit %0d (bound 4)",
             name, max_stretch_wait, max_dispatch_wait);
  endfunction
endclass
