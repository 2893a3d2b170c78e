// PI loop, frequency map and sequencer target reference

class kpc_ref_pi;
  int unsigned num_cores                     = 32;
  int unsigned num_parts                     = 8;
  int unsigned num_domains                   = 8;
  int unsigned cores_per_domain              = 4;
  int unsigned boot_ratio                    = 20;

  // Loop state
  longint      integ           [  MaxParts];
  longint      out             [  MaxParts];
  int          part_ratio      [  MaxParts];
  int          dom_ratio       [MaxDomains];

  // Last update, for messages and traces
  longint      granted         [  MaxParts];
  longint      error           [  MaxParts];
  bit          held            [  MaxParts];
  bit          wound           [  MaxParts];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (integ[p]) begin
      integ[p] = 0;
      out[p] = 0;
      part_ratio[p] = int'(boot_ratio);
      granted[p] = 0;
      error[p] = 0;
      held[p] = 1'b0;
      wound[p] = 1'b0;
    end
    foreach (dom_ratio[d]) dom_ratio[d] = int'(boot_ratio);
  endfunction

  static function longint clamp(longint x);
    if (x < 0) return 0;
    if (x > 65536) return 65536;
    return x;
  endfunction

  // Floor of x / 2^s for signed x
  static function longint shr_floor(longint x, int unsigned s);
    return x >>> s;
  endfunction

  static function int map_ratio(longint u, int floor_ratio, int ceil_ratio);
    longint span = (ceil_ratio > floor_ratio) ? longint'(ceil_ratio - floor_ratio) : 0;
    return floor_ratio + int'((u * span + 32768) >>> 16);
  endfunction

  // One update after an allocation. hold[p] is the period hold of partition p.
  function void update(longint core_budget[MaxCores], longint part_avg[MaxParts], int unsigned core_map[MaxCores],
                       bit hold[MaxParts], int unsigned parts_in_use, longint kp, longint ki, int unsigned gain_shift,
                       int floor_ratio, int ceil_ratio);
    for (int p = 0; p < int'(MaxParts); p++) begin
      longint g = 0;
      longint e;
      longint pt;
      longint dt;
      longint ic;
      longint v;
      for (int c = 0; c < int'(num_cores); c++) if (core_map[c] == p) g += core_budget[c];
      granted[p] = g;
      held[p] = hold[p];
      wound[p] = 1'b0;
      if (p >= int'(parts_in_use) || p >= int'(num_parts)) begin
        integ[p] = 0;
        out[p] = 0;
        part_ratio[p] = floor_ratio;
        error[p] = 0;
        continue;
      end
      e = g - part_avg[p];
      error[p] = e;
      pt = shr_floor(kp * e, gain_shift);
      dt = shr_floor(ki * e, gain_shift);
      ic = clamp(integ[p] + dt);
      v = pt + ic;
      wound[p] = v > 65536 && e > 0;

      // Holds and windup stop only upward steps
      if (!((hold[p] || wound[p]) && e > 0)) integ[p] = ic;
      out[p] = clamp(pt + integ[p]);
      part_ratio[p] = map_ratio(out[p], floor_ratio, ceil_ratio);
    end
    fold_domains(core_map, parts_in_use, floor_ratio);
  endfunction

  // Each domain requests the largest ratio of its cores
  function void fold_domains(int unsigned core_map[MaxCores], int unsigned parts_in_use, int floor_ratio);
    for (int d = 0; d < int'(num_domains); d++) begin
      int m = 0;
      for (int k = 0; k < int'(cores_per_domain); k++) begin
        int c = d * int'(cores_per_domain) + k;
        int r = (core_map[c] < parts_in_use) ? part_ratio[core_map[c]] : floor_ratio;
        if (k == 0 || r > m) m = r;
      end
      dom_ratio[d] = m;
    end
  endfunction

  // Publish with capping disabled
  function void publish_ceiling(int ceil_ratio);
    foreach (integ[p]) begin
      integ[p] = 0;
      out[p] = 0;
      part_ratio[p] = ceil_ratio;
    end
    foreach (dom_ratio[d]) dom_ratio[d] = ceil_ratio;
  endfunction

  // Period hold of each partition from the snapshot flags
  function void holds(int unsigned core_map[MaxCores], bit dom_held[MaxDomains], bit dom_peak[MaxDomains],
                      bit core_guarded[MaxCores], output bit hold[MaxParts]);
    foreach (hold[p]) hold[p] = 1'b0;
    for (int c = 0; c < int'(num_cores); c++) begin
      int d = c / int'(cores_per_domain);
      if (core_map[c] < MaxParts && (core_guarded[c] || dom_held[d] || dom_peak[d])) hold[core_map[c]] = 1'b1;
    end
  endfunction
endclass

// Sequencer target of one domain
class kpc_ref_seq;
  static function int target(int pi_request, bit warn, bit floor_req, int therm_ceil, int therm_floor);
    if (floor_req) return therm_floor;
    if (warn) return (pi_request < therm_ceil) ? pi_request : therm_ceil;
    return pi_request;
  endfunction

  // Required voltage code of a ratio
  static function int need(int vf_min, int vf_guard);
    return (vf_min + vf_guard > 255) ? 255 : vf_min + vf_guard;
  endfunction
endclass
