// Core activity and event model

class kpc_core_model;
  int unsigned index;
  int unsigned domain;

  // Load
  real activity = 0.3;         // 0 to 1
  real evt_rate[NumEventsFixed];  // events per core clock at full activity
  real i_dyn_max = 8.0;        // amperes at full activity, ratio 40, no limit
  real i_leak = 0.5;           // amperes
  real p_dyn_max = 8.0;        // watts at full activity, ratio 40, no limit
  real p_leak = 0.5;           // watts

  // Direct power. Event 0 carries the dynamic power itself, scaled by the dispatch
  // limit and, given a reference ratio, by the ratio. A negative value turns it off.
  real dyn_w = -1.0;
  real dyn_per_cycle = 0.0;    // power LSB per cycle at full dispatch
  int unsigned dyn_ref_ratio = 0;  // ratio of dyn_w, 0 keeps the power flat in ratio

  // Random load steps
  bit          random_steps = 1'b0;
  int unsigned step_min = 200;
  int unsigned step_max = 2000;
  longint unsigned next_step = 0;

  // Events
  bit  evt_en = 1'b1;
  real acc[NumEventsFixed];
  logic [NumEventsFixed-1:0][DeltaW-1:0] delta;
  bit  strobe;
  bit  garble = 1'b0;

  // Slot mode. Current, power and events follow the dispatched slots
  // current_delay cycles later instead of the activity.
  bit          slot_mode = 1'b0;
  int unsigned current_delay = 4;
  int unsigned slot_hist[$];

  // Demand in slots: a linear ramp between two values, or steady traffic in
  // which each of the 15 slots is used with probability 1/2
  bit          traffic = 1'b0;
  int unsigned ramp_from = 0;
  int unsigned ramp_to = 0;
  int unsigned ramp_cycles = 0;
  longint unsigned ramp_start = 0;
  bit          ramp_set = 1'b0;

  // Scripted demand, one value per cycle from script_start, ahead of the ramp
  int unsigned script[$];
  longint unsigned script_start = 0;

  // Slots of the current cycle
  int unsigned demand = 0;
  int unsigned slots = 0;

  // Effect of the block on this core in the current cycle
  real speed;
  real current_a;
  real power_w;

  function new(int unsigned index);
    this.index = index;
    this.domain = index / 4;
    foreach (evt_rate[e]) evt_rate[e] = 0.05 + 0.1 * real'($urandom_range(0, 20)) / 20.0;
    foreach (acc[e]) acc[e] = 0.0;
    delta = '0;
  endfunction

  function void set_activity(real a);
    activity = (a < 0.0) ? 0.0 : ((a > 1.0) ? 1.0 : a);
  endfunction

  // Dynamic power estimate of the core at full dispatch, per window of the given length
  function void set_direct(real watts, int unsigned window, int unsigned ref_ratio = 0);
    dyn_w = watts;
    dyn_ref_ratio = ref_ratio;
    dyn_per_cycle = (watts < 0.0) ? 0.0 : watts * 1024.0 / real'(window);
  endfunction

  // Select slot mode with a constant demand
  function void use_slots(int unsigned level, int unsigned delay = 4);
    slot_mode = 1'b1;
    current_delay = delay;
    slot_hist.delete();
    set_demand(level);
  endfunction

  function void set_demand(int unsigned level);
    traffic = 1'b0;
    script.delete();
    ramp_set = 1'b1;
    ramp_from = (level > 15) ? 15 : level;
    ramp_to = ramp_from;
    ramp_cycles = 0;
    ramp_start = 0;
  endfunction

  // Demand ramps linearly from one value to another over rise cycles from cycle start
  function void load_step(int unsigned from, int unsigned to, int unsigned rise, longint unsigned start);
    traffic = 1'b0;
    script.delete();
    ramp_set = 1'b1;
    ramp_from = (from > 15) ? 15 : from;
    ramp_to = (to > 15) ? 15 : to;
    ramp_cycles = rise;
    ramp_start = start;
  endfunction

  // Replay a demand sequence from a cycle on, then fall back to the ramp
  function void play(int unsigned values[$], longint unsigned start);
    script = values;
    script_start = start;
  endfunction

  function void set_traffic(bit on);
    traffic = on;
  endfunction

  // Demand of a cycle
  function int unsigned demand_at(longint unsigned cycle);
    longint span;
    if (traffic) return $countones(15'($urandom));
    if (!slot_mode || !ramp_set) return int'($floor(activity * 15.0 + 0.5));
    if (cycle >= script_start && cycle < script_start + longint'(script.size())) return script[cycle - script_start];
    if (cycle < ramp_start) return ramp_from;
    if (ramp_cycles == 0 || cycle >= ramp_start + ramp_cycles) return ramp_to;
    span = longint'(ramp_to) - longint'(ramp_from);
    return int'(longint'(ramp_from) + (span * longint'(cycle - ramp_start)) / longint'(ramp_cycles));
  endfunction

  // Dispatched slots of a cycle from the pins of that cycle
  static function int unsigned dispatched(int unsigned want, disp_t dispatch, level_t stretch);
    int unsigned x = (want < int'(dispatch)) ? want : int'(dispatch);
    return (x * (8 - int'(stretch))) / 8;
  endfunction

  // Advance one cycle from the pins of this cycle and of the sampled one, and
  // return the current and power
  function void cycle_step(longint unsigned cycle, int unsigned ratio, core_out_t pins_now,
                           core_out_t pins_sampled, bit strobe_now, output real current, output real power);
    // Slots of this cycle follow the pins of this cycle
    drive_slots(cycle, pins_now.dispatch, pins_now.stretch);
    step(cycle, ratio, pins_sampled.dispatch, pins_sampled.stretch, strobe_now);
    current = current_a;
    power = power_w;
  endfunction

  // Pins of this core with the detector code of the cycle
  function core_in_t pins(logic [NumTapsFixed-1:0] droop_code);
    core_in_t p;
    p.droop_code = droop_code;
    p.evt_valid = strobe;
    p.evt_delta = delta;
    p.slots = disp_t'(slots);
    return p;
  endfunction

  // Slots used in this cycle, driven on the slot pins
  function void drive_slots(longint unsigned cycle, disp_t dispatch, level_t stretch);
    demand = demand_at(cycle);
    slots = dispatched(demand, dispatch, stretch);
  endfunction

  // Draw a new activity at random times
  function void random_load(longint unsigned cycle);
    int unsigned pick;
    if (!random_steps || cycle < next_step) return;
    pick = $urandom_range(0, 9);
    if (pick < 2) set_activity(0.02);
    else if (pick < 5) set_activity(0.3 + 0.4 * real'($urandom_range(0, 100)) / 100.0);
    else set_activity(1.0);
    next_step = cycle + $urandom_range(step_min, step_max);
  endfunction

  // Slot count current_delay cycles ago
  function int unsigned delayed_slots();
    slot_hist.push_back(slots);
    while (slot_hist.size() > current_delay + 1) void'(slot_hist.pop_front());
    return (slot_hist.size() == current_delay + 1) ? slot_hist[0] : 0;
  endfunction

  // Advance one block cycle
  function void step(longint unsigned cycle, int unsigned ratio, disp_t dispatch, level_t stretch,
                     bit strobe_now);
    real core_clocks;
    random_load(cycle);
    speed = (real'(dispatch) / 15.0) * (1.0 - 0.125 * real'(stretch));
    core_clocks = real'(ratio) / 4.0 * (1.0 - 0.125 * real'(stretch));
    if (slot_mode) begin
      real used = real'(delayed_slots()) / 15.0;
      foreach (acc[e]) acc[e] += evt_rate[e] * used * real'(ratio) / 4.0;
      current_a = i_leak + i_dyn_max * used * real'(ratio) / 40.0;
      power_w = p_leak + p_dyn_max * used * real'(ratio) / 40.0;
    end else if (dyn_w >= 0.0) begin
      real f = (dyn_ref_ratio == 0) ? 1.0 : real'(ratio) / real'(dyn_ref_ratio);
      acc[0] += dyn_per_cycle * f * real'(dispatch) / 15.0;
      power_w = p_leak + dyn_w * f * real'(dispatch) / 15.0;
      current_a = power_w;
    end else begin
      foreach (acc[e]) acc[e] += evt_rate[e] * activity * core_clocks * real'(dispatch) / 15.0;
      current_a = i_leak + i_dyn_max * activity * speed * real'(ratio) / 40.0;
      power_w = p_leak + p_dyn_max * activity * speed * real'(ratio) / 40.0;
    end
    strobe = strobe_now && evt_en;
    if (strobe) begin
      foreach (acc[e]) begin
        real whole = (acc[e] > 65535.0) ? 65535.0 : $floor(acc[e]);
        delta[e] = DeltaW'(longint'(whole));
        acc[e] = 0.0;
      end
    end else if (garble) begin
      foreach (delta[e]) delta[e] = DeltaW'($urandom);
      garble = 1'b0;
    end
    if (strobe) garble = 1'b1;
  endfunction
endclass
