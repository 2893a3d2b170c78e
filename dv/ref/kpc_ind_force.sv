// Forced unit inputs for the independent checks

interface kpc_ind_guard_force_if;
  import kpc_pkg::*;
  logic                 en;
  disp_t [MaxCores-1:0] cap;
endinterface

interface kpc_ind_tick_force_if;
  import kpc_pkg::*;
  logic  en;
  tick_t tick;
endinterface

package kpc_ind_force_pkg;
  // Set by the bound force modules, one instance each
  virtual kpc_ind_guard_force_if guard_force;
  virtual kpc_ind_tick_force_if tick_force;
  int unsigned guard_binds = 0;
  int unsigned tick_binds = 0;
endpackage

// Guard caps at the ramp limiter input, the budget guard itself is left alone
module kpc_ind_guard_force;
  kpc_ind_guard_force_if frc ();

  initial begin
    frc.en = 1'b0;
    frc.cap = '1;
    kpc_ind_force_pkg::guard_force = frc;
    kpc_ind_force_pkg::guard_binds++;
  end

  // Apply or drop the force whenever the test changes it
  always @(frc.en or frc.cap) begin
    if (frc.en === 1'b1) force kpc_ramp_lim.guard_cap_i = frc.cap;
    else release kpc_ramp_lim.guard_cap_i;
  end
endmodule

// Timebase strobes at the PI input only
module kpc_ind_tick_force;
  kpc_ind_tick_force_if frc ();

  initial begin
    frc.en = 1'b0;
    frc.tick = '0;
    kpc_ind_force_pkg::tick_force = frc;
    kpc_ind_force_pkg::tick_binds++;
  end

  // Apply or drop the force whenever the test changes it
  always @(frc.en or frc.tick) begin
    if (frc.en === 1'b1) force kpc_pi.tick_i = frc.tick;
    else release kpc_pi.tick_i;
  end
endmodule

bind kpc_ramp_lim kpc_ind_guard_force u_ind_guard_force ();
bind kpc_pi kpc_ind_tick_force u_ind_tick_force ();
