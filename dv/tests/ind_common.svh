// Independent-check probe capture

`ifndef IND_COMMON_SVH
`define IND_COMMON_SVH

import kpc_ref_pkg::*;

// Unit-to-unit signals of one cycle, from the power-path probe
typedef struct {
  bit                         valid;
  bit                         rst_n;
  tick_t                      tick;
  glob_regs_t                 glob;
  est_rec_t                   est;
  pwr_core_t                  core_est[MaxCores];
  pwr_core_t                  core_leak[MaxCores];
  dom_state_t                 dom_state[MaxDomains];
  logic      [MaxDomains-1:0] peak_thr;
  logic      [MaxDomains-1:0] pi_peak_thr;
  logic      [MaxDomains-1:0] dom_warn;
  logic      [MaxDomains-1:0] dom_floor;
  logic      [MaxDomains-1:0] dom_stretch;
  disp_t                      guard_cap[MaxCores];
  temp_t                      temp[MaxCores];
  pwr_t                       sust_pwr[MaxDomains];
  cur_t                       plat_cur_limit;
} ind_probe_t;

// Records the probe at every rising edge, keyed by the cycle that ends there
class ind_capture;
  kpc_env env;
  virtual kpc_pwr_probe_if p;
  ind_probe_t rec[longint unsigned];

  function new(kpc_env env);
    this.env = env;
  endfunction

  task automatic run();
    virtual kpc_tb_if vif = env.vif;
    p = kpc_ref_pkg::probe;
    forever begin
      ind_probe_t r;
      @(posedge env.vif.clk);
      r.valid = 1'b1;
      r.rst_n = (p.rst_n === 1'b1);
      r.tick = p.tick;
      r.glob = p.glob;
      r.est = p.est;
      foreach (r.core_est[c]) r.core_est[c] = p.core_est[c];
      foreach (r.core_leak[c]) r.core_leak[c] = p.core_leak[c];
      foreach (r.dom_state[d]) r.dom_state[d] = p.dom_state[d];
      r.peak_thr = p.seq_peak_thr;
      r.pi_peak_thr = p.pi_peak_thr;
      r.dom_warn = p.dom_warn;
      r.dom_floor = p.dom_floor;
      r.dom_stretch = p.dom_stretch;
      foreach (r.guard_cap[c]) r.guard_cap[c] = p.guard_cap[c];
      foreach (r.temp[c]) r.temp[c] = p.est_temp[c];
      foreach (r.sust_pwr[d]) r.sust_pwr[d] = p.dom_sust_pwr[d];
      r.plat_cur_limit = vif.plat_cur_limit;
      rec[vif.cycle] = r;

      // Keep well over the reference delay
      if (vif.cycle >= 4096 && rec.exists(vif.cycle - 4096)) rec.delete(vif.cycle - 4096);
    end
  endtask

  // Record of one cycle, valid clear if none was taken
  virtual function ind_probe_t take(longint unsigned cycle);
    ind_probe_t r;
    r.valid = 1'b0;
    if (rec.exists(cycle)) r = rec[cycle];
    return r;
  endfunction
endclass

// Test base: probe capture and the slow-path helpers
class ind_test_base extends slow_test_base;
  ind_capture cap;
  longint unsigned t_start;

  function new(kpc_env env, string name);
    super.new(env, name);
    cap = new(env);
  endfunction

  // Reset and start the probe capture
  task automatic ind_start();
    t_start = env.vif.cycle;
    if (kpc_ref_pkg::probe == null) begin
      error("power-path probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    fork
      cap.run();
    join_none
    start();
  endtask

  // Simulated span of the test, for the report
  function void span_report();
    progress($sformatf("simulated span %0d cycles", env.vif.cycle - t_start));
  endfunction
endclass

`endif
