// Thermal screening cycle model

`ifndef IND_THERM_MODEL_SVH
`define IND_THERM_MODEL_SVH

class ind_therm_model extends kpc_ref_model;
  localparam int unsigned NumSensors = 32;
  localparam int unsigned Sat8 = 255;

  kpc_reg_ref regs;
  ind_capture cap;

  // Flags and stuck state per sensor
  bit warn[NumSensors];
  bit trip[NumSensors];
  bit oor[NumSensors];
  bit stuck[NumSensors];
  bit fault[NumSensors];
  int unsigned temp[NumSensors];
  int unsigned last_code[NumSensors];
  longint unsigned ref_pwr[NumSensors];
  bit moved[NumSensors];
  int unsigned age[NumSensors];
  bit pend[NumSensors];

  // Screening started in the cycle before, waiting for the global fields
  typedef struct {
    bit valid;
    int unsigned sensor;
    int unsigned code;
    logic [31:0] sreg;
    longint unsigned pwr;
    bit bucket;
  } screen_t;
  screen_t open_screen;
  int unsigned ptr = 0;

  // PROCHOT synchronizer and filter
  bit sync1 = 1'b1, sync2 = 1'b1;
  int unsigned filt_cnt = 0;
  bit prochot = 1'b0;

  // Flags by cycle, for register reads
  typedef struct {
    logic [31:0] warn;
    logic [31:0] trip;
    logic [31:0] fault;
    bit prochot;
  } flag_view_t;
  flag_view_t hist[longint unsigned];

  bit seen_reset = 1'b0;
  bit in_reset = 1'b1;

  // Figures
  longint unsigned cycles = 0, screenings = 0, warn_sets = 0, trip_sets = 0, oor_sets = 0, stuck_sets = 0;
  longint unsigned masked_screens = 0, prochot_rises = 0, prochot_falls = 0, moves = 0, band_holds = 0;
  longint unsigned stuck_off_clears = 0;

  function new(kpc_reg_ref regs);
    super.new("ind_therm_model");
    this.regs = regs;
    reset_state();
  endfunction

  function void reset_state();
    for (int i = 0; i < NumSensors; i++) begin
      warn[i] = 1'b0;
      trip[i] = 1'b0;
      oor[i] = 1'b0;
      stuck[i] = 1'b0;
      fault[i] = 1'b0;
      temp[i] = 0;
      last_code[i] = 0;
      ref_pwr[i] = 0;
      moved[i] = 1'b0;
      age[i] = 0;
      pend[i] = 1'b0;
    end
    open_screen.valid = 1'b0;
    ptr = 0;
    sync1 = 1'b1;
    sync2 = 1'b1;
    filt_cnt = 0;
    prochot = 1'b0;
  endfunction

  function flag_view_t view();
    flag_view_t v;
    for (int i = 0; i < NumSensors; i++) begin
      v.warn[i] = warn[i];
      v.trip[i] = trip[i];
      v.fault[i] = fault[i];
    end
    v.prochot = prochot;
    return v;
  endfunction

  // Flags a register read sampled in cycle k shows
  function bit flags_at(longint unsigned k, output flag_view_t v);
    if (!hist.exists(k)) return 1'b0;
    v = hist[k];
    return 1'b1;
  endfunction

  // Finish the screening of the cycle before with this cycle's global fields
  function void finish_screen(const ref glob_regs_t g);
    screen_t sc = open_screen;
    int unsigned i = sc.sensor;
    int unsigned x = sc.code;
    int unsigned wthr = sc.sreg[11:0];
    int unsigned tthr = sc.sreg[27:16];
    bit mask = sc.sreg[31];
    int unsigned hy = g.therm_hyst;
    longint unsigned diff;
    if (!sc.valid) return;
    screenings++;

    // Stuck rule, tracked for masked sensors too
    if (x != last_code[i]) begin
      last_code[i] = x;
      ref_pwr[i] = sc.pwr;
      moved[i] = 1'b0;
      age[i] = 0;
      stuck[i] = 1'b0;
    end else if (!moved[i]) begin
      age[i] = 0;
      diff = (sc.pwr > ref_pwr[i]) ? sc.pwr - ref_pwr[i] : ref_pwr[i] - sc.pwr;
      if (diff > g.stuck_delta) begin
        moved[i] = 1'b1;
        moves++;
      end
    end else begin
      age[i] = age[i] + sc.bucket;
      if (age[i] > Sat8) age[i] = Sat8;
      if (g.stuck_buckets != 0 && age[i] >= g.stuck_buckets) begin
        if (!stuck[i]) stuck_sets++;
        stuck[i] = 1'b1;
      end
    end

    // Rule off, age held at 0 and stuck cleared
    if (g.stuck_buckets == 0) begin
      age[i] = 0;
      if (stuck[i]) stuck_off_clears++;
      stuck[i] = 1'b0;
    end

    // Range
    if (x < g.sensor_min || x > g.sensor_max) begin
      if (!oor[i]) oor_sets++;
      oor[i] = 1'b1;
    end else oor[i] = 1'b0;

    // Flags
    if (mask) begin
      masked_screens++;
      warn[i] = 1'b0;
      trip[i] = 1'b0;
      fault[i] = 1'b0;
      temp[i] = x;
    end else if (oor[i] || stuck[i]) begin
      fault[i] = 1'b1;
      temp[i] = 12'hFFF;
      warn[i] = 1'b1;
      trip[i] = 1'b1;
    end else begin
      fault[i] = 1'b0;
      temp[i] = x;
      if (x >= wthr) begin
        if (!warn[i]) warn_sets++;
        warn[i] = 1'b1;
      end else if (x + hy < wthr) warn[i] = 1'b0;
      else if (warn[i]) band_holds++;
      if (x >= tthr) begin
        if (!trip[i]) trip_sets++;
        trip[i] = 1'b1;
      end else if (x + hy < tthr) trip[i] = 1'b0;
      else if (trip[i]) band_holds++;
    end
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r;
    if (cap == null) return;
    r = cap.take(s.cycle);
    if (!r.valid) return;

    // Reset clears every flag and puts the pointer at sensor 0
    if (!r.rst_n) begin
      if (seen_reset && in_reset) begin
        checks++;
        if (r.dom_warn != '0 || r.dom_floor != '0)
          error($sformatf("cycle %0d in reset: domain warn 0x%02h floor 0x%02h", s.cycle, r.dom_warn, r.dom_floor));
      end
      seen_reset = 1'b1;
      in_reset = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;
    in_reset = 1'b0;
    cycles++;

    // Domain outputs of this cycle
    for (int d = 0; d < MaxDomains; d++) begin
      bit w = 1'b0, f = prochot;
      for (int i = 4 * d; i < 4 * d + 4; i++) begin
        w |= warn[i];
        f |= trip[i] | fault[i];
      end
      checks++;
      if (r.dom_warn[d] !== w || r.dom_floor[d] !== f)
        error($sformatf("cycle %0d: domain %0d warn %0b floor %0b, model warn %0b floor %0b (PROCHOT %0b)", s.cycle, d,
                        r.dom_warn[d], r.dom_floor[d], w, f, prochot));
    end
    // Screened codes at the estimator's temperature input
    for (int i = 0; i < NumSensors; i++) begin
      checks++;
      if (r.temp[i] != temp_t'(temp[i]))
        error($sformatf("cycle %0d: sensor %0d screened code %0d, model %0d", s.cycle, i, r.temp[i], temp[i]));
    end
    hist[s.cycle] = view();
    if (hist.size() > 4096) begin
      longint unsigned oldest;
      void'(hist.first(oldest));
      hist.delete(oldest);
    end

    // Screening of the cycle before completes at this edge
    finish_screen(r.glob);

    // Screening of this cycle, bucket pending consumed first
    open_screen.valid = 1'b1;
    open_screen.sensor = ptr;
    open_screen.code = s.sensor[ptr];
    open_screen.sreg = regs.get(sensor_addr(ptr));
    open_screen.pwr = r.core_est[ptr] - r.core_leak[ptr];
    open_screen.bucket = pend[ptr];
    pend[ptr] = 1'b0;
    if (r.tick.bucket) foreach (pend[i]) pend[i] = 1'b1;
    ptr = (ptr + 1) % NumSensors;

    // PROCHOT filter on the second synchronizer flop, then the flops shift
    if (!sync2 == prochot) filt_cnt = 0;
    else if (filt_cnt + 1 >= 4) begin
      prochot = !sync2;
      filt_cnt = 0;
      if (prochot) prochot_rises++;
      else prochot_falls++;
    end else filt_cnt++;
    sync2 = sync1;
    sync1 = s.prochot_n;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles, %0d screenings (%0d masked)", name, checks, errors, cycles,
             screenings, masked_screens);
    $display("%s: warn sets %0d, trip sets %0d, holds in the hysteresis band %0d, out-of-range sets %0d, power moves %0d, stuck sets %0d, stuck cleared by the rule off %0d, PROCHOT rises %0d falls %0d",
             name, warn_sets, trip_sets, band_holds, oor_sets, moves, stuck_sets, stuck_off_clears, prochot_rises,
             prochot_falls);
  endfunction
endclass

`endif
