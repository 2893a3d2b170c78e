// Testbench environment

class kpc_env;
  virtual kpc_tb_if vif;

  kpc_axi_master      axi;
  kpc_platform_driver platform;
  kpc_core_model      core[MaxCores];
  kpc_pdn_model       pdn[MaxDomains];
  kpc_detector_model  det[MaxCores];
  kpc_vr_model        vr[MaxDomains];
  kpc_cg_model        cg[MaxDomains];
  kpc_thermal_model   therm[32];
  kpc_vf_monitor      vf_mon;
  kpc_ref_stream      stream;
  kpc_reg_ref         reg_ref;
  kpc_droop_model     droop;
  kpc_cover           cov;
  kpc_scoreboard      boards[$];

  // Event window of the core models and per-domain strobe offsets
  int unsigned evt_window = 400;
  int unsigned evt_offset[MaxDomains];

  // Reset bookkeeping
  int unsigned rst_sync_stages = 2;
  int unsigned released_cycles = 0;   // consecutive sampled cycles with the reset pin high
  longint unsigned release_cycle = 0; // first cycle of the block out of reset
  int unsigned resets = 0;
  bit          models_on = 1'b1;
  bit          pdn_settled = 1'b0;

  kpc_snap_t   snap;
  event        sampled;   // triggered after every rising-edge sample
  bit          rst_fell = 1'b0;  // reset pin fell since the last sample

  function new(virtual kpc_tb_if vif);
    this.vif = vif;
    axi = new(vif);
    platform = new(vif);
    vf_mon = new();
    stream = new();
    foreach (core[c]) core[c] = new(c);
    foreach (det[c]) det[c] = new(c);
    foreach (pdn[d]) pdn[d] = new(d);
    foreach (vr[d]) vr[d] = new(d);
    foreach (cg[d]) cg[d] = new(d);
    foreach (therm[s]) therm[s] = new(s);
    foreach (evt_offset[d]) evt_offset[d] = 17 * d + 5;
    foreach (vr[d]) vf_mon.vr[d] = vr[d];
    if ($test$plusargs("TRACE_HS")) begin
      foreach (vr[d]) vr[d].trace = 1'b1;
      foreach (cg[d]) cg[d].trace = 1'b1;
    end
    foreach (cg[d]) vf_mon.cg[d] = cg[d];
    axi.observers.push_back(vf_mon);
    axi.observers.push_back(stream);
    boards.push_back(axi);
    boards.push_back(vf_mon);
    boards.push_back(stream);
    foreach (vr[d]) boards.push_back(vr[d]);
    foreach (cg[d]) boards.push_back(cg[d]);
    vf_mon.block_reset();
    reg_ref = new();
    add_ref_model(reg_ref);
    add_cover();
  endfunction

  // Cover collector, after the register mirror in the reference stream
  function void add_cover();
    kpc_cover_axi cover_axi;
    cov = new(reg_ref);
    cover_axi = new(cov);
    stream.models.push_back(cov);
    axi.observers.push_back(cover_axi);
  endfunction

  // Droop reference model, checked in every cycle once added
  function void add_droop_model();
    droop = new(reg_ref);
    add_ref_model(droop);
    cov.droop = droop;
  endfunction

  function void add_ref_model(kpc_ref_model m);
    stream.models.push_back(m);
    boards.push_back(m);
  endfunction

  function void add_observer(kpc_axi_observer o);
    axi.observers.push_back(o);
    boards.push_back(o);
  endfunction

  // Block in reset or in its synchronizer cycles
  function bit in_reset();
    return released_cycles <= rst_sync_stages;
  endfunction

  // Drive every input to a defined value
  function void drive_inputs();
    // Build each core's pins in one call, because every field read through a
    // class handle costs a reference count in the generated code
    foreach (core[c]) vif.core_in[c] = core[c].pins(det[c].code);
    foreach (vr[d]) vif.vr_rsp[d].ack = vr[d].ack;
    foreach (cg[d]) vif.cg_rsp[d].lock = cg[d].lock;
    foreach (therm[s]) vif.sensor[s] = therm[s].code;
  endfunction

  // The reset pin starts high and falls 1 ps later, so that the power-on
  // reset is an edge even for flops that start from random values
  function void init_inputs();
    vif.rst_n = 1'b1;
    axi.bus_idle();
    foreach (det[c]) det[c].code = '1;
    foreach (core[c]) core[c].strobe = 1'b0;
    drive_inputs();
  endfunction

  // Sample the pins of the cycle that ends at this edge
  function void sample();
    snap.cycle = vif.cycle;
    snap.rst_n = vif.rst_n;
    snap.rst_pulse = vif.rst_n && rst_fell;
    rst_fell = 1'b0;
    snap.axi_rsp = vif.axi_rsp;
    foreach (core[c]) begin
      snap.code[c] = vif.core_in[c].droop_code;
      snap.evt_valid[c] = vif.core_in[c].evt_valid;
      snap.count[c] = det[c].count;
      snap.slots[c] = vif.core_in[c].slots;
    end
    snap.core_out = vif.core_out;
    snap.vr_req = vif.vr_req;
    snap.vr_rsp = vif.vr_rsp;
    snap.cg_req = vif.cg_req;
    snap.cg_rsp = vif.cg_rsp;
    snap.irq = vif.irq;
    snap.prochot_n = vif.prochot_n;
    snap.sensor = vif.sensor;
    snap.plat_pwr_limit = vif.plat_pwr_limit;
    released_cycles = next_release_count(released_cycles, snap.rst_n, snap.rst_pulse);
    if (released_cycles == rst_sync_stages + 1) release_cycle = vif.cycle;
    vf_mon.sample(vif.cycle, snap.axi_rsp);
    stream.push(snap);
    ->sampled;
  endfunction

  // Advance every plant model by one cycle and drive the results
  function void step_models();
    real i_dom[MaxDomains];
    real v_dom[MaxDomains];
    int ratio[MaxDomains];
    logic [7:0] vmin[MaxDomains];
    real power[MaxCores];
    longint unsigned cyc = vif.cycle;
    bit rst_active = in_reset();
    foreach (vr[d]) vr[d].step(cyc, snap.vr_req[d], rst_active);
    foreach (cg[d]) cg[d].step(cyc, snap.cg_req[d], rst_active);

    // Copy the domain values the cores read, once per domain
    foreach (cg[d]) begin
      ratio[d] = cg[d].ratio_now;
      vmin[d] = vf_mon.vf_table[ratio[d]];
    end

    foreach (i_dom[d]) i_dom[d] = 0.0;
    foreach (core[c]) begin
      int unsigned d = c / 4;
      bit strobe_now = (cyc >= evt_offset[d]) && ((cyc - evt_offset[d]) % evt_window == 0);
      real current;
      core[c].cycle_step(cyc, ratio[d], vif.core_out[c], snap.core_out[c], strobe_now, current, power[c]);
      i_dom[d] += current;
    end
    foreach (pdn[d]) begin
      if (!pdn_settled) pdn[d].settle(vr[d].volts(), i_dom[d]);
      else pdn[d].step(vr[d].volts(), i_dom[d]);
      v_dom[d] = pdn[d].v_out;
    end
    pdn_settled = 1'b1;
    foreach (det[c]) begin
      int unsigned d = c / 4;
      det[c].step(v_dom[d], ratio[d], vmin[d]);
    end
    foreach (therm[s]) therm[s].step(power[s]);
    drive_inputs();
  endfunction

  // Main loop, sampling at the rising edge and driving at the falling edge
  task automatic run();
    #1 vif.rst_n = 1'b0;
    // A reset pulse shorter than a cycle still counts as a reset in that cycle
    fork
      forever begin
        @(negedge vif.rst_n);
        rst_fell = 1'b1;
      end
    join_none
    forever begin
      @(posedge vif.clk);
      sample();
      @(negedge vif.clk);
      if (models_on) step_models();
    end
  endtask

  // Assert the block reset between edges and release it at a falling edge
  task automatic reset_dut(int unsigned cycles = 4, bit async = 1'b1);
    // Let the reset synchronizer fill with ones first, so that the first
    // assertion is an edge on the block's internal reset even from random state
    while (vif.cycle < 4) @(negedge vif.clk);
    if (async) #($urandom_range(100, 2400));
    else @(negedge vif.clk);
    vif.rst_n = 1'b0;
    resets++;
    axi.epoch++;
    axi.bus_idle();
    vf_mon.block_reset();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  // Wait until the block is out of reset and its first cycle has passed
  task automatic wait_release();
    while (in_reset()) @(sampled);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Set detector offsets so that every core reads the given count now
  function void calibrate_detectors(int nominal);
    foreach (det[c]) begin
      int unsigned d = c / 4;
      int unsigned r = cg[d].ratio_now;
      real v_mv = pdn[d].v_out * 1000.0;
      det[c].zero_mv_offset = v_mv - 5.0 * real'(vf_mon.vf_table[r])
                              - real'(nominal - det[c].zero_count[r/4]) * det[c].mv_per_tap - 0.5 * det[c].mv_per_tap;
    end
  endfunction

  function void set_activity(int unsigned first, int unsigned last, real a);
    for (int unsigned c = first; c <= last; c++) core[c].set_activity(a);
  endfunction

  // Process every pending reference cycle
  function void flush();
    stream.flush();
  endfunction

  function int unsigned errors();
    int unsigned n = 0;
    foreach (boards[i]) n += boards[i].errors;
    return n;
  endfunction

  function void report();
    foreach (boards[i]) if (boards[i].errors > 0 || boards[i].checks > 0) boards[i].report();
  endfunction
endclass
