// Thermal unit reference model

package therm_tb_pkg;
  import kpc_pkg::*;

  localparam int NS = KpcDefaultCfg.NumSensors;
  localparam int ND = KpcDefaultCfg.NumDomains;
  localparam int CPD = KpcDefaultCfg.CoresPerDomain;
  localparam int Filter = 4;

  typedef temp_t [NS-1:0] temp_pins_t;
  typedef sensor_regs_t [NS-1:0] sensor_regs_pins_t;
  typedef pwr_core_t [NS-1:0] pwr_pins_t;

  // Inputs of one cycle
  class therm_inputs;
    int code[NS];
    int warn_thr[NS];
    int trip_thr[NS];
    bit mask[NS];
    int pwr[NS];
    int hyst;
    int smin;
    int smax;
    int stuck_buckets;
    int stuck_delta;
    bit bucket;
    bit prochot_n;

    // Pin values of the registers and sensors
    function glob_regs_t glob_pins();
      glob_regs_t pins;
      pins = '0;
      pins.therm_hyst = temp_t'(hyst);
      pins.sensor_min = temp_t'(smin);
      pins.sensor_max = temp_t'(smax);
      pins.stuck_buckets = 8'(stuck_buckets);
      pins.stuck_delta = pwr_core_t'(stuck_delta);
      return pins;
    endfunction

    function temp_pins_t sensor_pins();
      temp_pins_t pins;
      for (int i = 0; i < NS; i++) pins[i] = temp_t'(code[i]);
      return pins;
    endfunction

    function sensor_regs_pins_t sensor_regs_pins();
      sensor_regs_pins_t pins;
      for (int i = 0; i < NS; i++) begin
        pins[i].warn = temp_t'(warn_thr[i]);
        pins[i].trip = temp_t'(trip_thr[i]);
        pins[i].mask = mask[i];
      end
      return pins;
    endfunction

    // Random leakage on top of the power, which the stuck rule must not see
    function pwr_pins_t random_leak_pins();
      pwr_pins_t pins;
      for (int i = 0; i < NS; i++) pins[i] = pwr_core_t'($urandom_range(0, 65535 - (pwr[i] & 16'hFFFF)));
      return pins;
    endfunction

    function pwr_pins_t est_pins(pwr_pins_t leak);
      pwr_pins_t pins;
      for (int i = 0; i < NS; i++) pins[i] = pwr_core_t'(pwr[i]) + leak[i];
      return pins;
    endfunction
  endclass

  // Model written from the thermal specification, stepped once per cycle
  class therm_model;
    // Visible state
    bit warn[NS];
    bit trip[NS];
    bit fault[NS];
    int temp[NS];
    bit prochot;

    // Stuck-sensor state
    int last_code[NS];
    int age[NS];
    int ref_pwr[NS];
    bit stuck[NS];
    bit moved[NS];
    bit pend[NS];

    // Screening pipeline
    longint unsigned cycle;
    bit s1_valid;
    int s1_idx;
    int s1_code;
    int s1_warn;
    int s1_trip;
    bit s1_mask;
    bit s1_pend;
    int s1_pwr;

    // PROCHOT synchronizer and filter
    bit meta;
    bit sync;
    int count;

    // Coverage
    int n_warn_set;
    int n_warn_clr;
    int n_trip_set;
    int n_trip_clr;
    int n_range;
    int n_stuck;
    int n_stuck_off;
    int n_masked;
    int n_hold;
    int n_prochot;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (warn[i]) begin
        warn[i] = 0;
        trip[i] = 0;
        fault[i] = 0;
        temp[i] = 0;
        last_code[i] = 0;
        age[i] = 0;
        ref_pwr[i] = 0;
        stuck[i] = 0;
        moved[i] = 0;
        pend[i] = 0;
      end
      prochot = 0;
      cycle = 0;
      s1_valid = 0;
      meta = 1;
      sync = 1;
      count = 0;
    endfunction

    function bit dom_warn(int d);
      for (int j = 0; j < CPD; j++) if (warn[d*CPD+j]) return 1;
      return 0;
    endfunction

    function bit dom_floor(int d);
      if (prochot) return 1;
      for (int j = 0; j < CPD; j++) if (trip[d*CPD+j] || fault[d*CPD+j]) return 1;
      return 0;
    endfunction

    // Compare every output with the model, a message for each mismatch
    string mismatches[$];

    function void compare(temp_pins_t temp_pins, logic [NS-1:0] warn_pins, logic [NS-1:0] trip_pins,
                          logic [NS-1:0] fault_pins, logic [ND-1:0] dom_warn_pins,
                          logic [ND-1:0] dom_floor_pins, logic prochot_pin);
      for (int i = 0; i < NS; i++) begin
        if (temp_pins[i] !== temp_t'(temp[i]))
          mismatches.push_back($sformatf("temp[%0d] %h expected %h", i, temp_pins[i], temp[i]));
        if (warn_pins[i] !== warn[i])
          mismatches.push_back($sformatf("warn[%0d] %b expected %b", i, warn_pins[i], warn[i]));
        if (trip_pins[i] !== trip[i])
          mismatches.push_back($sformatf("trip[%0d] %b expected %b", i, trip_pins[i], trip[i]));
        if (fault_pins[i] !== fault[i])
          mismatches.push_back($sformatf("fault[%0d] %b expected %b", i, fault_pins[i], fault[i]));
      end
      for (int d = 0; d < ND; d++) begin
        if (dom_warn_pins[d] !== dom_warn(d))
          mismatches.push_back($sformatf("dom_warn[%0d] %b expected %b", d, dom_warn_pins[d],
                                         dom_warn(d)));
        if (dom_floor_pins[d] !== dom_floor(d))
          mismatches.push_back($sformatf("dom_floor[%0d] %b expected %b", d, dom_floor_pins[d],
                                         dom_floor(d)));
      end
      if (prochot_pin !== prochot)
        mismatches.push_back($sformatf("prochot %b expected %b", prochot_pin, prochot));
    endfunction

    // Apply one clock edge with the inputs of the cycle before it
    function void edge_step(therm_inputs in);
      int i;
      bit changed;
      int age_next;
      int move;
      bit stuck_next;
      bit moved_next;
      bit faulted;
      bit out_of_range;
      bit request;

      // Stage 1, uses the global fields of this cycle
      if (s1_valid) begin
        i = s1_idx;
        out_of_range = (s1_code < in.smin) || (s1_code > in.smax);
        changed = (s1_code != last_code[i]);
        move = (s1_pwr > ref_pwr[i]) ? s1_pwr - ref_pwr[i] : ref_pwr[i] - s1_pwr;
        // Buckets count from the screening after the one that saw the move
        moved_next = !changed && (moved[i] || move > in.stuck_delta);
        // The rule off holds the age at 0 and clears a stuck fault
        if (changed || !moved[i] || in.stuck_buckets == 0) age_next = 0;
        else if (s1_pend && age[i] != 255) age_next = age[i] + 1;
        else age_next = age[i];
        stuck_next = !changed && in.stuck_buckets != 0 && (stuck[i] ||
            (moved[i] && age_next >= in.stuck_buckets));
        if (stuck[i] && !stuck_next && !changed) n_stuck_off++;
        faulted = out_of_range || stuck_next;
        if (s1_mask) begin
          warn[i] = 0;
          trip[i] = 0;
          fault[i] = 0;
          temp[i] = s1_code;
          n_masked++;
        end else if (faulted) begin
          warn[i] = 1;
          trip[i] = 1;
          fault[i] = 1;
          temp[i] = 'hFFF;
          if (out_of_range) n_range++;
          if (stuck_next && !stuck[i]) n_stuck++;
        end else begin
          fault[i] = 0;
          temp[i] = s1_code;
          if (s1_code >= s1_warn) begin
            if (!warn[i]) n_warn_set++;
            warn[i] = 1;
          end else if (s1_code + in.hyst < s1_warn) begin
            if (warn[i]) n_warn_clr++;
            warn[i] = 0;
          end else begin
            n_hold++;
          end
          if (s1_code >= s1_trip) begin
            if (!trip[i]) n_trip_set++;
            trip[i] = 1;
          end else if (s1_code + in.hyst < s1_trip) begin
            if (trip[i]) n_trip_clr++;
            trip[i] = 0;
          end
        end
        stuck[i] = stuck_next;
        moved[i] = moved_next;
        last_code[i] = s1_code;
        age[i] = age_next;
        if (changed) ref_pwr[i] = s1_pwr;
      end

      // Stage 0, screened sensor of this cycle
      i = int'(cycle % NS);
      s1_valid = 1;
      s1_idx = i;
      s1_code = in.code[i];
      s1_warn = in.warn_thr[i];
      s1_trip = in.trip_thr[i];
      s1_mask = in.mask[i];
      s1_pend = pend[i];
      s1_pwr = in.pwr[i];
      if (in.bucket) begin
        foreach (pend[j]) pend[j] = 1;
      end else begin
        pend[i] = 0;
      end

      // PROCHOT filter sees the synchronized sample of this cycle
      request = !sync;
      if (request == prochot) begin
        count = 0;
      end else if (count == Filter - 1) begin
        prochot = request;
        count = 0;
        n_prochot++;
      end else begin
        count++;
      end
      sync = meta;
      meta = in.prochot_n;

      cycle++;
    endfunction
  endclass

endpackage
