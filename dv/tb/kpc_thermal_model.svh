// Thermal RC network per sensor and platform drivers

class kpc_thermal_model;
  int unsigned index;
  real amb_c = 45.0;
  real rth_c_per_w = 4.0;
  real tau_cycles = 20000.0;
  real codes_per_c = 20.0;
  real code_zero_c = -40.0;
  real temp_c = 45.0;
  bit  stuck = 1'b0;         // code frozen
  int  force_code = -1;      // directed code, -1 follows the temperature
  temp_t code = '0;

  function new(int unsigned index);
    this.index = index;
    code = to_code(temp_c);
  endfunction

  function temp_t to_code(real t);
    real c = (t - code_zero_c) * codes_per_c;
    if (c < 0.0) c = 0.0;
    if (c > 4095.0) c = 4095.0;
    return temp_t'(int'(c));
  endfunction

  // Advance one cycle at the given core power
  function void step(real p_w);
    temp_c += (amb_c + rth_c_per_w * p_w - temp_c) / tau_cycles;
    if (force_code >= 0) code = temp_t'(force_code);
    else if (!stuck) code = to_code(temp_c);
  endfunction
endclass

// Platform power and current limits and PROCHOT
class kpc_platform_driver;
  virtual kpc_tb_if vif;

  function new(virtual kpc_tb_if vif);
    this.vif = vif;
    vif.prochot_n = 1'b1;
    vif.plat_pwr_limit = '1;
    vif.plat_cur_limit = '1;
  endfunction

  task automatic set_limits(pwr_t pwr, cur_t cur);
    @(negedge vif.clk);
    vif.plat_pwr_limit = pwr;
    vif.plat_cur_limit = cur;
  endtask

  // PROCHOT is asynchronous, so change it between clock edges
  task automatic set_prochot(bit active, int unsigned offset_ps = 0);
    #(offset_ps);
    vif.prochot_n = !active;
  endtask

  // Short PROCHOT glitch of a given width in picoseconds
  task automatic glitch_prochot(int unsigned width_ps);
    vif.prochot_n = 1'b0;
    #(width_ps);
    vif.prochot_n = 1'b1;
  endtask
endclass
