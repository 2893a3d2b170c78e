// Second-order PDN plant of one domain

class kpc_pdn_model;
  int unsigned domain;
  real f_res_hz = 80.0e6;
  real zeta = 0.15;
  real r_ohm = 0.002;        // static drop per ampere
  int unsigned substeps = 8;
  real dt_s = 2.5e-9;

  real x = 0.0;              // deviation from the regulator output, volts
  real xd = 0.0;
  real v_out = 0.0;          // volts at the cores
  real i_load = 0.0;

  function new(int unsigned domain);
    this.domain = domain;
  endfunction

  // Settle the plant at a given load
  function void settle(real v_reg, real i_a);
    i_load = i_a;
    x = -r_ohm * i_a;
    xd = 0.0;
    v_out = v_reg + x;
  endfunction

  // Advance one clock cycle: x'' + 2 zeta w x' + w^2 (x + R i) = 0
  function void step(real v_reg, real i_a);
    real w = 2.0 * 3.14159265358979 * f_res_hz;
    real h = dt_s / real'(substeps);
    i_load = i_a;
    for (int n = 0; n < substeps; n++) begin
      real acc = -2.0 * zeta * w * xd - w * w * (x + r_ohm * i_a);
      xd += acc * h;
      x += xd * h;
    end
    v_out = v_reg + x;
  endfunction
endclass

// Droop detector of one core: voltage to a thermometer code
class kpc_detector_model;
  int unsigned index;
  real mv_per_tap = 2.5;
  int  zero_count[BaselineEntries];  // count at zero margin per ratio / 4
  real zero_mv_offset = 0.0;         // zero margin relative to the V/F minimum
  int unsigned bubble_pct = 10;      // chance of bubbles in a cycle
  int  force_count = -1;             // directed count, -1 follows the voltage
  int  count;
  logic [NumTapsFixed-1:0] code;

  function new(int unsigned index);
    this.index = index;
    foreach (zero_count[i]) zero_count[i] = 20;
  endfunction

  // Thermometer code with ones from tap 0 up
  static function logic [NumTapsFixed-1:0] thermo(int n);
    logic [63:0] c = (n >= 63) ? 64'h7FFF_FFFF_FFFF_FFFF : ((64'd1 << n) - 64'd1);
    return c[NumTapsFixed-1:0];
  endfunction

  // Flip isolated taps that a three-tap majority removes
  function logic [NumTapsFixed-1:0] add_bubbles(logic [NumTapsFixed-1:0] c);
    int unsigned flips;
    int last = -10;
    if ($urandom_range(0, 99) >= bubble_pct) return c;
    flips = $urandom_range(1, 3);
    for (int k = 0; k < int'(flips); k++) begin
      int t = $urandom_range(1, NumTapsFixed - 2);
      // Keep two equal taps on each side, or the majority of a neighbour moves the edge
      if (t - last >= 3 && t >= 1 && t <= NumTapsFixed - 2 && c[t-1] == c[t] && c[t+1] == c[t] &&
          (t < 2 || c[t-2] == c[t]) && (t > NumTapsFixed - 3 || c[t+2] == c[t])) begin
        c[t] = ~c[t];
        last = t;
      end
    end
    return c;
  endfunction

  // Convert the core voltage at the given ratio and table minimum
  function void step(real v_volt, int unsigned ratio, int unsigned vmin_code);
    real margin_mv = v_volt * 1000.0 - (5.0 * real'(vmin_code) + zero_mv_offset);
    int n;
    if (force_count >= 0) n = force_count;
    else n = zero_count[ratio/4] + int'($floor(margin_mv / mv_per_tap));
    if (n < 0) n = 0;
    if (n > NumTapsFixed) n = NumTapsFixed;
    count = n;
    code = add_bubbles(thermo(n));
  endfunction
endclass
