// PI loop and allocator port cycle model

`ifndef IND_PI_MODEL_SVH
`define IND_PI_MODEL_SVH
`include "ind_common.svh"
`include "pwr_review_common.svh"

// Allocator and PI signals of one cycle, with the forced inputs of that cycle
typedef struct {
  bit                    valid;
  bit                    rst_n;
  tick_t                 tick;
  tick_t                 pi_tick;
  bit                    tick_forced;
  bit                    guard_forced;
  disp_t                 guard_force_cap[MaxCores];
  glob_regs_t            glob;
  part_idx_t             core_map[MaxCores];
  bit                    alloc_busy;
  bit                    alloc_done;
  pwr_t                  part_budget[MaxParts];
  pwr_core_t             core_budget[MaxCores];
  bit                    socket_oversub;
  logic [MaxDomains-1:0] dom_oversub;
  bit                    map_error;
  bit                    pi_busy;
  bit                    ratio_valid;
  ratio_t                dom_ratio[MaxDomains];
  ratio_t                part_ratio[MaxParts];
  disp_t                 guard_cap[MaxCores];
  pwr_core_t             pi_core_budget[MaxCores];
  pwr_t                  part_avg[MaxParts];
  pwr_t                  pi_part_avg[MaxParts];
  pwr_core_t             core_est[MaxCores];
  logic [MaxDomains-1:0] dom_held;
  logic [MaxDomains-1:0] peak_thr;
} ind_pi_rec_t;

// Records the power-path probe and the force interfaces at every rising edge
class ind_pi_capture;
  kpc_env env;
  virtual kpc_pwr_probe_if p;
  ind_pi_rec_t rec[longint unsigned];

  function new(kpc_env env);
    this.env = env;
  endfunction

  task automatic run();
    p = kpc_ref_pkg::probe;
    forever begin
      ind_pi_rec_t r;
      virtual kpc_ind_guard_force_if g = kpc_ind_force_pkg::guard_force;
      virtual kpc_ind_tick_force_if f = kpc_ind_force_pkg::tick_force;
      @(posedge env.vif.clk);
      r.valid = 1'b1;
      r.rst_n = (p.rst_n === 1'b1);
      r.tick = p.tick;
      r.tick_forced = (f != null && f.en === 1'b1);
      r.pi_tick = r.tick_forced ? f.tick : p.tick;
      r.guard_forced = (g != null && g.en === 1'b1);
      foreach (r.guard_force_cap[c]) r.guard_force_cap[c] = (g != null) ? g.cap[c] : disp_t'(15);
      r.glob = p.glob;
      foreach (r.core_map[c]) r.core_map[c] = p.core_map[c];
      r.alloc_busy = p.alloc_busy;
      r.alloc_done = p.alloc_done;
      foreach (r.part_budget[q]) r.part_budget[q] = p.part_budget[q];
      foreach (r.core_budget[c]) r.core_budget[c] = p.core_budget[c];
      r.socket_oversub = p.socket_oversub;
      r.dom_oversub = p.dom_oversub;
      r.map_error = p.map_error;
      r.pi_busy = p.pi_busy;
      r.ratio_valid = p.ratio_valid;
      foreach (r.dom_ratio[d]) r.dom_ratio[d] = p.dom_ratio[d];
      foreach (r.part_ratio[q]) r.part_ratio[q] = p.part_ratio[q];
      foreach (r.guard_cap[c]) r.guard_cap[c] = p.guard_cap[c];
      foreach (r.pi_core_budget[c]) r.pi_core_budget[c] = p.pi_core_budget[c];
      foreach (r.part_avg[q]) r.part_avg[q] = p.part_avg[q];
      foreach (r.pi_part_avg[q]) r.pi_part_avg[q] = p.pi_part_avg[q];
      foreach (r.core_est[c]) r.core_est[c] = p.core_est[c];
      r.dom_held = p.pi_dom_held;
      r.peak_thr = p.pi_peak_thr;
      rec[env.vif.cycle] = r;

      // Keep well over the reference delay
      if (env.vif.cycle >= 4096 && rec.exists(env.vif.cycle - 4096)) rec.delete(env.vif.cycle - 4096);
    end
  endtask

  function ind_pi_rec_t take(longint unsigned cycle);
    ind_pi_rec_t r;
    r.valid = 1'b0;
    if (rec.exists(cycle)) r = rec[cycle];
    return r;
  endfunction
endclass

// Ramp-model capture that shows the forced guard caps the ramp limiter sees
class ind_forced_capture extends ind_capture;
  ind_pi_capture pi_cap;

  function new(kpc_env env, ind_pi_capture pi_cap);
    super.new(env);
    this.pi_cap = pi_cap;
  endfunction

  virtual function ind_probe_t take(longint unsigned cycle);
    ind_probe_t  r = super.take(cycle);
    ind_pi_rec_t f = pi_cap.take(cycle);
    if (r.valid && f.valid && f.guard_forced) foreach (r.guard_cap[c]) r.guard_cap[c] = f.guard_force_cap[c];
    return r;
  endfunction
endclass

// Register read to compare with the model, sampled in cycle hs + 1
typedef struct {
  logic [15:0]     addr;
  logic [31:0]     data;
  longint unsigned hs_cycle;
} ind_pi_read_t;

class ind_pi_model extends kpc_ref_model;
  localparam int unsigned UpdateCycles = MaxCores + 10 * MaxParts + 2;
  localparam int unsigned AllocMaxCycles = 2000;

  ind_pi_capture cap;

  // Register view, from the writes at the edge they change state
  bit ctrl_cap_en, ctrl_guard_en;
  int unsigned floor_ratio, ceil_ratio, guard_margin;

  // Published ratios and the set waiting for ratio_valid
  int cur_dom[MaxDomains], cur_part[MaxParts];
  int pend_dom[MaxDomains], pend_part[MaxParts];
  longint unsigned busy_from = 0, busy_to = 0, publish_at = 0;
  bit job_ceiling = 1'b0;
  longint unsigned job_start = 0;
  kpc_ref_pi loops;

  // Inputs of the running update
  longint job_budget[MaxCores];
  longint job_avg[MaxParts];
  int unsigned job_map[MaxCores];
  glob_regs_t job_glob;
  bit job_hold[MaxParts], job_hold_alt[MaxParts], job_hold_core[MaxParts];
  bit job_ambiguous = 1'b0;
  int pend_dom_alt[MaxDomains], pend_part_alt[MaxParts];
  int prev_dom[MaxDomains], prev_part[MaxParts];
  kpc_ref_pi loops_alt;

  // Guard caps and the hold flags
  int unsigned cap_model[MaxCores];
  bit sticky_dom[MaxDomains], sticky_core[MaxCores];
  bit snap_dom[MaxDomains], snap_core[MaxCores];
  // The same with ignored strobes taking no snapshot, the other reading of the text
  bit sticky_dom_alt[MaxDomains], sticky_core_alt[MaxCores];
  bit snap_dom_alt[MaxDomains], snap_core_alt[MaxCores];

  // Allocator state and the outputs of its last done_o
  bit alloc_run = 1'b0;
  longint unsigned alloc_strobe = 0;
  longint unsigned last_done = 0;
  longint lat_core[MaxCores], lat_part[MaxParts], old_core[MaxCores];
  bit lat_socket, lat_map;
  logic [MaxDomains-1:0] lat_dom;

  // Published state by cycle, for the register reads
  typedef struct {
    int dom[MaxDomains];
    int part[MaxParts];
    longint core_budget[MaxCores];
    longint part_budget[MaxParts];
  } hist_t;
  hist_t hist[longint unsigned];
  ind_pi_read_t reads[$];

  bit seen_reset = 1'b0;
  bit in_reset = 1'b1;
  bit enabled = 1'b1;

  // Figures
  longint unsigned cycles = 0, cap_checks = 0, ratio_checks = 0, first_error_cycle = 0;
  int unsigned updates = 0, ceilings = 0, ignored_strobes = 0, ignored_dones = 0, done_strobe_updates = 0;
  int unsigned cap_off_strobes = 0, cap_on_strobes = 0, idle_cycles = 0, off_idle_cycles = 0;
  int unsigned unstable_updates = 0, ambiguous_holds = 0, stimulus_errors = 0;
  int unsigned reading_snapshot = 0, reading_no_snapshot = 0;
  int unsigned windows = 0, windows_at_done = 0, windows_before_done = 0, windows_in_busy = 0;
  int unsigned decisive_at_done = 0, decisive_before_done = 0, decisive_in_busy = 0;
  int unsigned guard_bottom = 0, guard_zero_budget_bottom = 0, guard_hold_updates = 0;
  int unsigned forced_tick_cycles = 0, forced_guard_cycles = 0, reads_checked = 0, reads_decisive = 0;
  int unsigned ceiling_new_limits = 0, ceiling_old_limits = 0;
  int unsigned off_during_alloc = 0, off_during_update = 0, off_update_cycles = 0;
  int unsigned integrators_cleared = 0, decisive_updates = 0;
  kpc_ref_pi loops_old;
  bit ceil_changed_at[longint unsigned];

  function new(ind_pi_capture cap);
    super.new("ind_pi_model");
    this.cap = cap;
    loops = new();
    loops_alt = new();
    loops_old = new();
    reset_state();
  endfunction

  function void reset_state();
    ctrl_cap_en = 1'b0;
    ctrl_guard_en = 1'b0;
    floor_ratio = 8;
    ceil_ratio = 20;
    guard_margin = 16'h400;
    loops.reset();
    foreach (cur_dom[d]) begin
      cur_dom[d]  = KpcDefaultCfg.BootRatio;
      pend_dom[d] = KpcDefaultCfg.BootRatio;
      prev_dom[d] = KpcDefaultCfg.BootRatio;
    end
    foreach (cur_part[q]) begin
      cur_part[q]  = KpcDefaultCfg.BootRatio;
      pend_part[q] = KpcDefaultCfg.BootRatio;
      prev_part[q] = KpcDefaultCfg.BootRatio;
    end
    job_ambiguous = 1'b0;
    busy_from = 0;
    busy_to = 0;
    publish_at = 0;
    foreach (cap_model[c]) cap_model[c] = 15;
    foreach (sticky_dom[d]) begin
      sticky_dom[d] = 1'b0;
      snap_dom[d] = 1'b0;
      sticky_dom_alt[d] = 1'b0;
      snap_dom_alt[d] = 1'b0;
    end
    foreach (sticky_core[c]) begin
      sticky_core[c] = 1'b0;
      snap_core[c] = 1'b0;
      sticky_core_alt[c] = 1'b0;
      snap_core_alt[c] = 1'b0;
    end
    alloc_run = 1'b0;
    foreach (lat_core[c]) begin
      lat_core[c] = 0;
      old_core[c] = 0;
    end
    foreach (lat_part[q]) lat_part[q] = 0;
    lat_socket = 1'b0;
    lat_map = 1'b0;
    lat_dom = '0;
  endfunction

  function void fail(longint unsigned t, string msg);
    if (first_error_cycle == 0) first_error_cycle = t;
    error($sformatf("cycle %0d: %s", t, msg));
  endfunction

  // Register writes at the edge that ends cycle hs + 2
  virtual function void write_edge(axi_access_t acc);
    if (acc.user != RequesterMgmt) return;
    if (acc.strb != 4'hF) begin
      stimulus_errors++;
      error($sformatf("write 0x%04h with strobes %h, the model takes whole words only", acc.addr, acc.strb));
      return;
    end
    if (acc.addr == RegCtrl) begin
      ctrl_cap_en   = acc.data[CtrlCapEn];
      ctrl_guard_en = acc.data[CtrlGuardEn];
    end else if (acc.addr == RegRatioLimits) begin
      floor_ratio = acc.data[5:0];
      if (ceil_ratio != acc.data[13:8]) ceil_changed_at[acc.hs_cycle+3] = 1'b1;
      ceil_ratio = acc.data[13:8];
    end else if (acc.addr == RegGuardMargin) guard_margin = acc.data[15:0];
  endfunction

  // Register read to check once the model passes its sample cycle
  function void add_read(logic [15:0] addr, logic [31:0] data, longint unsigned hs);
    ind_pi_read_t rd;
    rd.addr = addr;
    rd.data = data;
    rd.hs_cycle = hs;
    reads.push_back(rd);
  endfunction

  function bit busy_at(longint unsigned t);
    return busy_to != 0 && t >= busy_from && t <= busy_to;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_pi_rec_t r;
    longint unsigned t = s.cycle;
    bit started = 1'b0;
    bit flag_dom[MaxDomains], flag_core[MaxCores];
    if (cap == null) return;
    r = cap.take(t);
    if (!r.valid) return;
    if (!r.rst_n) begin
      seen_reset = 1'b1;
      in_reset   = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;
    in_reset = 1'b0;
    cycles++;
    if (!enabled) return;

    // Register view of the units
    checks++;
    if (!(r.glob.cap_en == ctrl_cap_en && r.glob.guard_en == ctrl_guard_en))
      error($sformatf("cycle %0d: CAP_EN %0d GUARD_EN %0d at the units, CTRL written %0d %0d", t, r.glob.cap_en,
                      r.glob.guard_en, ctrl_cap_en, ctrl_guard_en));
    checks++;
    if (!(r.glob.floor_ratio == ratio_t'(floor_ratio) && r.glob.ceil_ratio == ratio_t'(ceil_ratio) &&
          r.glob.guard_margin == pwr_core_t'(guard_margin)))
      error($sformatf("cycle %0d: ratio limits %0d/%0d and guard margin %0d at the units, written %0d/%0d and %0d", t,
                      r.glob.floor_ratio, r.glob.ceil_ratio, r.glob.guard_margin, floor_ratio, ceil_ratio,
                      guard_margin));
    if (r.tick_forced) begin
      forced_tick_cycles++;
      if (r.tick.window || r.tick.period || r.tick.bucket) begin
        stimulus_errors++;
        fail(t, "PI strobe forced in a cycle with a real timebase strobe");
      end
    end
    if (r.guard_forced) forced_guard_cycles++;

    // Publish and busy of this cycle
    if (publish_at == t) begin
      prev_dom  = cur_dom;
      prev_part = cur_part;
      cur_dom   = pend_dom;
      cur_part  = pend_part;
      if (job_ambiguous) take_reading(t, r);
    end
    if (r.pi_busy != busy_at(t))
      fail(t, $sformatf("PI busy_o %0d, expected %0d (busy from %0d to %0d)", r.pi_busy, busy_at(t), busy_from, busy_to
           ));
    if (r.ratio_valid != (publish_at == t))
      fail(t, $sformatf(
           "ratio_valid_o %0d, expected %0d (publish due in cycle %0d)", r.ratio_valid, publish_at == t, publish_at));
    ratio_checks++;
    foreach (cur_dom[d])
    if (r.dom_ratio[d] != ratio_t'(cur_dom[d]))
      fail(t, $sformatf("domain %0d ratio %0d, expected %0d", d, r.dom_ratio[d], cur_dom[d]));
    foreach (cur_part[q])
    if (r.part_ratio[q] != ratio_t'(cur_part[q]))
      fail(t, $sformatf("partition %0d ratio %0d, expected %0d", q, r.part_ratio[q], cur_part[q]));

    // Guard caps of this cycle
    cap_checks++;
    foreach (cap_model[c]) begin
      if (r.guard_cap[c] != disp_t'(cap_model[c])) begin
        fail(t, $sformatf("core %0d guard cap %0d, expected %0d", c, r.guard_cap[c], cap_model[c]));
        cap_model[c] = r.guard_cap[c];
      end
      if (cap_model[c] == 0 || cap_model[c] > 15) fail(t, $sformatf("core %0d guard cap %0d", c, cap_model[c]));
    end

    // The PI sees the budgets the allocator publishes and the estimator's averages
    foreach (r.core_budget[c])
    if (r.pi_core_budget[c] != r.core_budget[c])
      fail(t, $sformatf("core %0d budget %0d at the PI, %0d at the allocator", c, r.pi_core_budget[c], r.core_budget[c]
           ));
    foreach (r.part_avg[q])
    if (r.pi_part_avg[q] != r.part_avg[q])
      fail(t, $sformatf("partition %0d average %0d at the PI, %0d at the estimator", q, r.pi_part_avg[q], r.part_avg[q]
           ));

    alloc_cycle(t, r);
    guard_cycle(t, r);

    // Hold flags of this cycle, snapshot at the PI's period strobe
    foreach (flag_dom[d]) flag_dom[d] = r.dom_held[d] || r.peak_thr[d];
    foreach (flag_core[c]) flag_core[c] = (r.guard_cap[c] < 15);
    foreach (flag_dom[d]) begin
      sticky_dom[d] |= flag_dom[d];
      sticky_dom_alt[d] |= flag_dom[d];
    end
    foreach (flag_core[c]) begin
      sticky_core[c] |= flag_core[c];
      sticky_core_alt[c] |= flag_core[c];
    end

    // An update starts on done_o unless one runs
    if (r.alloc_done) begin
      if (busy_at(t)) ignored_dones++;
      else begin
        start_update(t, r);
        started = 1'b1;
      end
    end
    if (r.pi_tick.period) begin
      bit ignored = 1'b0;
      if (!r.glob.cap_en) begin
        cap_off_strobes++;
        if (started) done_strobe_updates++;
        else if (busy_at(t)) begin
          ignored = 1'b1;
          ignored_strobes++;
        end else start_ceiling(t);
      end else cap_on_strobes++;
      snap_dom  = sticky_dom;
      snap_core = sticky_core;
      foreach (sticky_dom[d]) sticky_dom[d] = 1'b0;
      foreach (sticky_core[c]) sticky_core[c] = 1'b0;
      if (!ignored && !started) begin
        snap_dom_alt  = sticky_dom_alt;
        snap_core_alt = sticky_core_alt;
        foreach (sticky_dom_alt[d]) sticky_dom_alt[d] = 1'b0;
        foreach (sticky_core_alt[c]) sticky_core_alt[c] = 1'b0;
      end
    end
    run_job(t, r);
    record(t);
    check_reads(t);
  endfunction

  // Allocator: busy from the cycle after a strobe with CAP_EN to done_o, idle and unchanged otherwise
  function void alloc_cycle(longint unsigned t, const ref ind_pi_rec_t r);
    if (alloc_run) begin
      if (r.alloc_done) begin
        if (r.alloc_busy) fail(t, "allocator busy_o high with done_o");
        old_core = lat_core;
        foreach (lat_core[c]) lat_core[c] = r.core_budget[c];
        foreach (lat_part[q]) lat_part[q] = r.part_budget[q];
        lat_socket = r.socket_oversub;
        lat_map = r.map_error;
        lat_dom = r.dom_oversub;
        alloc_run = 1'b0;
        last_done = t;
        if (!r.glob.cap_en) off_during_alloc++;
      end else begin
        if (!r.alloc_busy) fail(t, $sformatf("allocator busy_o low in an allocation started at %0d", alloc_strobe));
        if (t > alloc_strobe + AllocMaxCycles) begin
          fail(t, $sformatf("no done_o %0d cycles after the strobe of %0d", AllocMaxCycles, alloc_strobe));
          alloc_run = 1'b0;
        end
      end
    end else begin
      bit same = (r.socket_oversub == lat_socket && r.map_error == lat_map && r.dom_oversub == lat_dom);
      foreach (lat_core[c]) same &= (r.core_budget[c] == pwr_core_t'(lat_core[c]));
      foreach (lat_part[q]) same &= (r.part_budget[q] == pwr_t'(lat_part[q]));
      idle_cycles++;
      if (!r.glob.cap_en) off_idle_cycles++;
      if (r.alloc_busy || r.alloc_done)
        fail(t, $sformatf("allocator busy_o %0d done_o %0d with no allocation started", r.alloc_busy, r.alloc_done));
      if (!same) fail(t, "allocator outputs changed with no allocation running");
    end
    if (r.tick.period) begin
      if (alloc_run) begin
        stimulus_errors++;
        fail(t, "period strobe while an allocation runs");
      end
      if (r.glob.cap_en) begin
        alloc_run = 1'b1;
        alloc_strobe = t;
      end
    end
  endfunction

  // Budget guard on the window strobe, with the allocator's budget of this cycle
  function void guard_cycle(longint unsigned t, const ref ind_pi_rec_t r);
    ind_pi_rec_t nx;
    bit at_done, before_done, in_busy;
    if (!r.glob.guard_en) begin
      foreach (cap_model[c]) cap_model[c] = 15;
      return;
    end
    if (!r.pi_tick.window) return;
    windows++;
    nx = cap.take(t + 1);
    at_done = r.alloc_done;
    before_done = nx.valid && nx.alloc_done;
    in_busy = busy_at(t) && !job_ceiling;
    if (at_done) windows_at_done++;
    if (before_done) windows_before_done++;
    if (in_busy) windows_in_busy++;
    foreach (cap_model[c]) begin
      longint e = r.core_est[c];
      longint b = r.core_budget[c];
      longint m = r.glob.guard_margin;
      int unsigned next = cap_model[c];
      if (e > b + m) begin
        if (cap_model[c] > 1) next = cap_model[c] - 1;
        else begin
          guard_bottom++;
          if (b == 0) guard_zero_budget_bottom++;
        end
      end else if (e < b) begin
        if (cap_model[c] < 15) next = cap_model[c] + 1;
      end

      // Would the other budget have decided differently
      if (at_done || before_done || in_busy) begin
        longint o = at_done ? old_core[c] : (before_done ? longint'(nx.core_budget[c]) : old_core[c]);
        int dir_now = (e > b + m) ? -1 : ((e < b) ? 1 : 0);
        int dir_other = (e > o + m) ? -1 : ((e < o) ? 1 : 0);
        if (dir_now != dir_other) begin
          if (at_done) decisive_at_done++;
          else if (before_done) decisive_before_done++;
          else decisive_in_busy++;
        end
      end
      cap_model[c] = next;
    end
  endfunction

  function void start_update(longint unsigned t, const ref ind_pi_rec_t r);
    busy_from = t + 1;
    busy_to = t + UpdateCycles;
    publish_at = t + UpdateCycles;
    job_ceiling = 1'b0;
    job_ambiguous = 1'b0;
    job_start = t;
    foreach (job_budget[c]) job_budget[c] = r.core_budget[c];
    foreach (job_avg[q]) job_avg[q] = r.part_avg[q];
    foreach (job_hold[q]) begin
      job_hold[q] = 1'b0;
      job_hold_alt[q] = 1'b0;
      job_hold_core[q] = 1'b0;
    end
    if (!r.glob.cap_en) off_during_update++;
  endfunction

  function void start_ceiling(longint unsigned t);
    busy_from = t + 1;
    busy_to = t + 2;
    publish_at = t + 2;
    job_ceiling = 1'b1;
    job_ambiguous = 1'b0;
    job_start = t;
  endfunction

  // Work of the running update in this cycle
  function void run_job(longint unsigned t, const ref ind_pi_rec_t r);
    if (busy_to == 0 || t <= job_start || t > busy_to) return;
    if (job_ceiling) begin
      // Ceiling read in the cycle after the strobe
      if (t == job_start + 1) begin
        foreach (pend_dom[d]) pend_dom[d] = r.glob.ceil_ratio;
        foreach (pend_part[q]) pend_part[q] = r.glob.ceil_ratio;
        foreach (loops.integ[q])
        if (loops.integ[q] != 0) begin
          integrators_cleared++;
          break;
        end
        loops.publish_ceiling(r.glob.ceil_ratio);
        ceilings++;
      end

      // Ceiling changed in the cycle it is read or in the publish cycle, known once the writes are in
      if (t == job_start + 2) begin
        if (ceil_changed_at.exists(t - 1)) ceiling_new_limits++;
        if (ceil_changed_at.exists(t)) ceiling_old_limits++;
      end
      return;
    end

    if (!r.glob.cap_en) off_update_cycles++;

    // Inputs held by the units from done_o to ratio_valid_o
    foreach (job_budget[c])
    if (r.core_budget[c] != pwr_core_t'(job_budget[c]))
      fail(t, $sformatf("core %0d budget changed to %0d during the PI update of %0d", c, r.core_budget[c], job_start));
    foreach (job_avg[q])
    if (r.part_avg[q] != pwr_t'(job_avg[q]))
      fail(t, $sformatf("partition %0d average changed to %0d during the PI update of %0d", q, r.part_avg[q], job_start
           ));
    if (t == job_start + 1) begin
      foreach (job_map[c]) job_map[c] = r.core_map[c];
      job_glob = r.glob;
    end else begin
      bit same = 1'b1;
      foreach (job_map[c]) same &= (r.core_map[c] == part_idx_t'(job_map[c]));
      if (!same) fail(t, $sformatf("core map changed during the PI update of %0d", job_start));
      if (t < job_start + UpdateCycles && (r.glob.kp != job_glob.kp || r.glob.ki != job_glob.ki ||
          r.glob.gain_shift != job_glob.gain_shift || r.glob.parts_in_use != job_glob.parts_in_use ||
          r.glob.floor_ratio != job_glob.floor_ratio || r.glob.ceil_ratio != job_glob.ceil_ratio)) begin
        // The text does not give the cycle each of these is read in
        unstable_updates++;
        job_glob = r.glob;
        info($sformatf("cycle %0d: gains, parts or ratio limits changed during the PI update of %0d", t, job_start));
      end
    end

    // Core k's hold in cycle start + 1 + k, from the snapshot of that cycle
    if (t >= job_start + 1 && t <= job_start + MaxCores) begin
      int unsigned k = t - job_start - 1;
      int unsigned q = r.core_map[k];
      int unsigned d = k / 4;
      if (q < MaxParts) begin
        if (snap_core[k] || snap_dom[d]) job_hold[q] = 1'b1;
        if (snap_core[k]) job_hold_core[q] = 1'b1;
        if (snap_core_alt[k] || snap_dom_alt[d]) job_hold_alt[q] = 1'b1;
      end
    end

    // Loop updates and the frequency map, published in the next cycle
    if (t == job_start + UpdateCycles - 1) begin
      job_ambiguous = 1'b0;
      foreach (job_hold[q]) if (job_hold[q] != job_hold_alt[q]) job_ambiguous = 1'b1;
      if (job_ambiguous) copy_loops(loops, loops_alt);

      // The same update on the budgets of the allocation before
      copy_loops(loops, loops_old);
      loops_old.update(old_core, job_avg, job_map, job_hold, job_glob.parts_in_use, job_glob.kp, job_glob.ki,
                       job_glob.gain_shift, job_glob.floor_ratio, job_glob.ceil_ratio);
      loops.update(job_budget, job_avg, job_map, job_hold, job_glob.parts_in_use, job_glob.kp, job_glob.ki,
                   job_glob.gain_shift, job_glob.floor_ratio, job_glob.ceil_ratio);
      foreach (job_hold[q])
      if (job_hold_core[q] && loops.error[q] > 0 && q < job_glob.parts_in_use) guard_hold_updates++;
      foreach (pend_dom[d]) pend_dom[d] = loops.dom_ratio[d];
      foreach (pend_part[q]) pend_part[q] = loops.part_ratio[q];
      foreach (pend_part[q])
      if (loops_old.part_ratio[q] != loops.part_ratio[q]) begin
        decisive_updates++;
        break;
      end
      updates++;
      if (job_ambiguous) begin
        ambiguous_holds++;
        loops_alt.update(job_budget, job_avg, job_map, job_hold_alt, job_glob.parts_in_use, job_glob.kp, job_glob.ki,
                         job_glob.gain_shift, job_glob.floor_ratio, job_glob.ceil_ratio);
        foreach (pend_dom_alt[d]) pend_dom_alt[d] = loops_alt.dom_ratio[d];
        foreach (pend_part_alt[q]) pend_part_alt[q] = loops_alt.part_ratio[q];
      end
    end
  endfunction

  static function void copy_loops(kpc_ref_pi src, kpc_ref_pi dst);
    dst.integ = src.integ;
    dst.out = src.out;
    dst.part_ratio = src.part_ratio;
    dst.dom_ratio = src.dom_ratio;
  endfunction

  // Holds differ between the two readings of an ignored strobe: name the one the ratios follow
  function void take_reading(longint unsigned t, const ref ind_pi_rec_t r);
    bit main_ok = 1'b1, alt_ok = 1'b1;
    string which;
    foreach (pend_dom[d]) begin
      main_ok &= (r.dom_ratio[d] == ratio_t'(pend_dom[d]));
      alt_ok &= (r.dom_ratio[d] == ratio_t'(pend_dom_alt[d]));
    end
    foreach (pend_part[q]) begin
      main_ok &= (r.part_ratio[q] == ratio_t'(pend_part[q]));
      alt_ok &= (r.part_ratio[q] == ratio_t'(pend_part_alt[q]));
    end
    if (main_ok && !alt_ok) reading_snapshot++;
    else if (alt_ok && !main_ok) begin
      reading_no_snapshot++;
      cur_dom  = pend_dom_alt;
      cur_part = pend_part_alt;
      copy_loops(loops_alt, loops);
    end
    if (main_ok && alt_ok) which = "both readings";
    else if (main_ok) which = "a snapshot at every strobe";
    else if (alt_ok) which = "no snapshot at an ignored strobe";
    else which = "neither reading";
    info($sformatf("cycle %0d: holds differ between the readings of an ignored strobe, ratios follow %s", t, which));
  endfunction

  function void record(longint unsigned t);
    hist_t h;
    h.dom = cur_dom;
    h.part = cur_part;
    h.core_budget = lat_core;
    h.part_budget = lat_part;
    hist[t] = h;
    if (t >= 4096 && hist.exists(t - 4096)) hist.delete(t - 4096);
  endfunction

  // Register reads sampled in cycle hs + 1
  function void check_reads(longint unsigned t);
    while (reads.size() > 0 && reads[0].hs_cycle + 1 <= t) begin
      ind_pi_read_t rd = reads.pop_front();
      longint unsigned at = rd.hs_cycle + 1;
      logic [31:0] want;
      logic [31:0] other;
      string what;
      hist_t h;
      if (!hist.exists(at) || !hist.exists(at - 1)) begin
        fail(t, $sformatf("read of 0x%04h at %0d outside the model history", rd.addr, rd.hs_cycle));
        continue;
      end
      h = hist[at];
      if (rd.addr >= CoreBudgetBase && rd.addr < CoreBudgetBase + 16'h80) begin
        int unsigned c = (rd.addr - CoreBudgetBase) / 4;
        want  = 32'(h.core_budget[c]);
        other = 32'(old_core[c]);
        what  = $sformatf("CORE_BUDGET %0d", c);
      end else if (rd.addr >= DomBase && rd.addr < DomBase + 8 * DomStride) begin
        int unsigned d = (rd.addr - DomBase) / DomStride;
        want  = 32'(h.dom[d]);
        other = 32'(prev_dom[d]);
        what  = $sformatf("REQ_RATIO %0d", d);
      end else begin
        int unsigned q = (rd.addr - PartBase) / PartStride;
        if ((rd.addr - PartBase) % PartStride == PartBudget) begin
          want  = 32'(h.part_budget[q]);
          other = want;
          what  = $sformatf("partition %0d BUDGET", q);
        end else begin
          want  = 32'(h.part[q]);
          other = 32'(prev_part[q]);
          what  = $sformatf("partition %0d RATIO", q);
        end
      end
      reads_checked++;
      if (want != other) reads_decisive++;
      check(rd.data == want, $sformatf(
            "%s read with AR in cycle %0d returned %0d, expected %0d", what, rd.hs_cycle, rd.data, want));
    end
  endfunction

  virtual function void report();
    $display(
        "%s: %0d checks, %0d errors, %0d cycles, %0d PI updates, %0d ceiling publishes, %0d ignored strobes, %0d ignored done pulses",
        name, checks + cap_checks + ratio_checks, errors, cycles, updates, ceilings, ignored_strobes, ignored_dones);
  endfunction
endclass

// Test base: the model, timed writes and the forced inputs
class ind_pi_base extends pwr_review_base;
  ind_pi_capture pi_cap;
  ind_pi_model model;
  int unsigned wr_lead = 0;
  bit calibrated = 1'b0;
  int unsigned timed_writes = 0, timed_misses = 0;

  // Write handshakes seen on the bus, applied to the shadows at the edge they change state
  typedef struct {
    logic [15:0]     addr;
    logic [31:0]     data;
    logic [3:0]      user;
    longint unsigned hs;
  } bus_write_t;
  bus_write_t bus_writes[$];
  bit aw_seen = 1'b0, w_seen = 1'b0;
  axi_ax_t aw_held;
  axi_w_t w_held;

  function new(kpc_env env, string name);
    super.new(env, name);
    pi_cap = new(env);
    model  = new(pi_cap);
    env.add_ref_model(model);
  endfunction

  // Captures before the reset, then the power-path start
  task automatic ind_pi_start();
    fork
      pi_cap.run();
    join_none
    if (kpc_ind_force_pkg::guard_binds != 1 || kpc_ind_force_pkg::tick_binds != 1)
      error($sformatf(
            "force modules bound %0d and %0d times, expected once each",
            kpc_ind_force_pkg::guard_binds,
            kpc_ind_force_pkg::tick_binds
            ));
    pwr_start();
  endtask

  // Track writes on the bus so that the test's register copies change in the same cycle as the units'
  virtual function void on_cycle(longint unsigned t);
    if (env.vif.axi_req.aw_valid && env.vif.axi_rsp.aw_ready) begin
      aw_seen = 1'b1;
      aw_held = env.vif.axi_req.aw;
    end
    if (env.vif.axi_req.w_valid && env.vif.axi_rsp.w_ready) begin
      w_seen = 1'b1;
      w_held = env.vif.axi_req.w;
    end
    if (aw_seen && w_seen) begin
      bus_write_t b;
      b.addr = aw_held.addr;
      b.data = w_held.data;
      b.user = aw_held.user;
      b.hs   = t;
      bus_writes.push_back(b);
      aw_seen = 1'b0;
      w_seen  = 1'b0;
    end
    while (bus_writes.size() > 0 && bus_writes[0].hs + 2 <= t) begin
      bus_write_t b = bus_writes.pop_front();
      if (b.user == RequesterMgmt && b.addr != RegWindowCycles && b.addr != RegPeriodWindows &&
          b.addr != RegBucketWindows)
        shadow_write(b.addr, b.data);
    end
  endfunction

  // Fixed AXI timing, and the lead from a call to its handshake
  task automatic calibrate_writes();
    longint unsigned c0;
    env.axi.valid_delay_max = 0;
    env.axi.write_order = 2;
    wait_quiet();
    @(posedge env.vif.clk);
    c0 = env.vif.cycle;
    wr(RegRatioLimits, 32'((ceil_ratio << 8) | floor_ratio));
    wr_lead = int'(env.axi.last_write.hs_cycle - c0);
    @(posedge env.vif.clk);
    c0 = env.vif.cycle;
    wr(RegRatioLimits, 32'((ceil_ratio << 8) | floor_ratio));
    check(env.axi.last_write.hs_cycle - c0 == longint'(wr_lead), $sformatf(
          "write lead not repeatable: %0d then %0d cycles", wr_lead, env.axi.last_write.hs_cycle - c0));
    calibrated = 1'b1;
    progress($sformatf("write handshake %0d cycles after the call", wr_lead));
  endtask

  // Write so that the units see the value from cycle at (cycle 3 of the write)
  task automatic wr_at(logic [15:0] addr, logic [31:0] data, longint unsigned at, string what);
    longint unsigned hs = at - 3;
    if (!calibrated) calibrate_writes();
    if (env.vif.cycle + wr_lead >= hs) begin
      error($sformatf("%s: cycle %0d for the handshake already passed at %0d", what, hs, env.vif.cycle));
      return;
    end
    while (env.vif.cycle + wr_lead < hs) @(posedge env.vif.clk);
    wr(addr, data);
    timed_writes++;
    if (env.axi.last_write.hs_cycle != hs) begin
      timed_misses++;
      progress($sformatf("%s: handshake in cycle %0d instead of %0d", what, env.axi.last_write.hs_cycle, hs));
    end else progress($sformatf("%s: seen by the units from cycle %0d", what, at));
  endtask

  // Period strobe into the PI alone, in cycle at
  task automatic force_pi_period(longint unsigned at);
    virtual kpc_ind_tick_force_if f = kpc_ind_force_pkg::tick_force;
    if (f == null) begin
      error("PI strobe force not bound");
      return;
    end
    if (env.vif.cycle + 1 >= at) begin
      error($sformatf("forced strobe for cycle %0d too late at %0d", at, env.vif.cycle));
      return;
    end
    while (env.vif.cycle + 1 < at) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    f.tick = '0;
    f.tick.period = 1'b1;
    f.en = 1'b1;
    @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    f.en   = 1'b0;
    f.tick = '0;
  endtask

  // Next period strobe
  function longint unsigned next_strobe();
    return period_cycle + period_len();
  endfunction
endclass

`endif
