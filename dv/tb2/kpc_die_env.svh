// Environment of one die

class kpc_die_env;
  int unsigned die;
  virtual kpc_tb_if vif;
  virtual kpc_die_probe_if probe;

  kpc_axi_master      axi;
  kpc_platform_driver platform;
  kpc_core_model      core[DieCores];
  kpc_pdn_model       pdn[DieDomains];
  kpc_detector_model  det[DieCores];
  kpc_vr_model        vr[DieDomains];
  kpc_cg_model        cg[DieDomains];
  kpc_thermal_model   therm[DieSensors];
  kpc_die_mirror      regs;
  kpc_scoreboard      boards[$];
  event               sampled;   // triggered after every rising-edge sample

  // Event window of the core models and per-domain strobe offsets
  int unsigned evt_window = 400;
  int unsigned evt_offset[DieDomains];

  // Reset bookkeeping: sampled cycles with the reset pin high, the first two
  // are the synchronizer's and the third is the first cycle after the reset
  int unsigned rst_sync_stages = 2;
  int unsigned released_cycles = 0;
  longint unsigned release_cycle = 0;
  int unsigned resets = 0;
  bit          models_on = 1'b1;
  bit          pdn_settled = 1'b0;

  // Pins sampled at the last rising edge
  core_out_t sampled_out[DieCores];
  vr_req_t   sampled_vr[DieDomains];
  cg_req_t   sampled_cg[DieDomains];

  function new(int unsigned die, virtual kpc_tb_if vif, virtual kpc_die_probe_if probe);
    this.die = die;
    this.vif = vif;
    this.probe = probe;
    axi = new(vif);
    axi.name = $sformatf("axi%0d", die);
    platform = new(vif);
    foreach (core[c]) core[c] = new(c);
    foreach (det[c]) det[c] = new(c);
    foreach (pdn[d]) pdn[d] = new(d);
    foreach (vr[d]) begin
      vr[d] = new(d);
      vr[d].name = $sformatf("die%0d.vr%0d", die, d);
    end
    foreach (cg[d]) begin
      cg[d] = new(d);
      cg[d].name = $sformatf("die%0d.cg%0d", die, d);
    end
    foreach (therm[s]) therm[s] = new(s);
    foreach (evt_offset[d]) evt_offset[d] = 17 * d + 5;
    regs = new(die);
    axi.observers.push_back(regs);
    boards.push_back(axi);
    boards.push_back(regs);
    foreach (vr[d]) boards.push_back(vr[d]);
    foreach (cg[d]) boards.push_back(cg[d]);
  endfunction

  // Block in reset or in its synchronizer cycles
  function bit in_reset();
    return released_cycles <= rst_sync_stages;
  endfunction

  // In reset or in the first cycle after it, when the sideband must stay quiet
  function bit quiet();
    return released_cycles <= rst_sync_stages + 1;
  endfunction

  function void drive_inputs();
    foreach (core[c]) vif.core_in[c] = core[c].pins(det[c].code);
    foreach (vr[d]) vif.vr_rsp[d].ack = vr[d].ack;
    foreach (cg[d]) vif.cg_rsp[d].lock = cg[d].lock;
    foreach (therm[s]) vif.sensor[s] = therm[s].code;
  endfunction

  // The reset pin starts high and falls at the first falling edge
  function void init_inputs();
    vif.rst_n = 1'b1;
    foreach (vif.core_in[c]) vif.core_in[c] = '0;
    vif.vr_rsp = '0;
    vif.cg_rsp = '0;
    vif.sensor = '0;
    axi.bus_idle();
    foreach (det[c]) det[c].code = '1;
    foreach (core[c]) core[c].strobe = 1'b0;
    drive_inputs();
  endfunction

  // Sample the pins of the cycle that ends at this edge
  function void sample();
    if (!vif.rst_n) released_cycles = 0;
    else if (released_cycles < 1_000_000) released_cycles++;
    if (released_cycles == rst_sync_stages + 1) release_cycle = vif.cycle;
    foreach (sampled_out[c]) sampled_out[c] = vif.core_out[c];
    foreach (sampled_vr[d]) sampled_vr[d] = vif.vr_req[d];
    foreach (sampled_cg[d]) sampled_cg[d] = vif.cg_req[d];
    regs.sample(vif.cycle, probe.period, released_cycles);
  endfunction

  // Advance every plant model by one cycle and drive the results
  function void step_models();
    real i_dom[DieDomains];
    real v_dom[DieDomains];
    int ratio[DieDomains];
    logic [7:0] vmin[DieDomains];
    real power[DieCores];
    longint unsigned cyc = vif.cycle;
    bit rst_active = in_reset();
    if (!models_on) return;
    foreach (vr[d]) vr[d].step(cyc, sampled_vr[d], rst_active);
    foreach (cg[d]) cg[d].step(cyc, sampled_cg[d], rst_active);

    // Copy the domain values the cores read, once per domain
    foreach (cg[d]) begin
      ratio[d] = cg[d].ratio_now;
      vmin[d] = vf_reset(ratio[d]);
    end

    foreach (i_dom[d]) i_dom[d] = 0.0;
    foreach (core[c]) begin
      int unsigned d = c / 4;
      bit strobe_now = (cyc >= evt_offset[d]) && ((cyc - evt_offset[d]) % evt_window == 0);
      real current;
      core[c].cycle_step(cyc, ratio[d], vif.core_out[c], sampled_out[c], strobe_now, current, power[c]);
      i_dom[d] += current;
    end
    foreach (pdn[d]) begin
      if (!pdn_settled) pdn[d].settle(vr[d].volts(), i_dom[d]);
      else pdn[d].step(vr[d].volts(), i_dom[d]);
      v_dom[d] = pdn[d].v_out;
    end
    pdn_settled = 1'b1;
    foreach (det[c]) det[c].step(v_dom[c/4], ratio[c/4], vmin[c/4]);
    foreach (therm[s]) therm[s].step(power[s]);
    drive_inputs();
  endfunction

  // Assert the die's reset, at a random point of the cycle when async is set,
  // and release it at a falling edge
  task automatic reset_dut(int unsigned cycles = 5, bit async = 1'b1);
    @(negedge vif.clk);
    if (async) #($urandom_range(100, 2400));
    vif.rst_n = 1'b0;
    resets++;
    axi.epoch++;
    axi.bus_idle();
    regs.block_reset();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  // Wait until the die is out of reset and its first cycle has passed
  task automatic wait_release();
    while (quiet()) @(sampled);
  endtask

  function void set_activity(real a);
    foreach (core[c]) core[c].set_activity(a);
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
