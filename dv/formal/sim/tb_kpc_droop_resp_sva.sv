// Paced release properties in simulation

module tb_kpc_droop_resp_sva;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int unsigned NumCore = 4;
  localparam int unsigned NumSegments = 40;
  localparam int unsigned SegmentCycles = 5000;

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  glob_regs_t               glob = '0;
  dom_regs_t  [        0:0] dom = '0;
  time_t                    stagger = '0;
  baseline_t  [        0:0] baseline = '0;
  dom_state_t [        0:0] dom_state = '0;
  level_t     [NumCore-1:0] req_level = '0;
  droop_thr_t [        0:0] thr;
  level_t     [NumCore-1:0] stretch;
  disp_t      [NumCore-1:0] droop_lim;
  logic       [        0:0] dom_stretch;
  logic       [NumCore-1:0] droop_evt;
  logic                     stretch_only = 1'b1;

  always #5 clk = ~clk;

  kpc_droop_resp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .glob_i           (glob),
      .dom_i            (dom),
      .release_stagger_i(stagger),
      .baseline_i       (baseline),
      .dom_state_i      (dom_state),
      .req_level_i      (req_level),
      .thr_o            (thr),
      .stretch_o        (stretch),
      .droop_lim_o      (droop_lim),
      .dom_stretch_o    (dom_stretch),
      .droop_evt_o      (droop_evt)
  );

  // Effects of an action
  function automatic logic [1:0] effects(input action_e action);
    case (action)
      ActionStretch: return 2'b01;
      ActionThrottle: return 2'b10;
      default: return 2'b11;
    endcase
  endfunction

  // Compute the target of each core
  level_t prop;
  level_t [NumCore-1:0] target;

  always_comb begin
    prop = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (req_level[c] > prop) prop = req_level[c];
    end
    if (prop > dom[0].prop_ceil) prop = dom[0].prop_ceil;
    for (int unsigned c = 0; c < NumCore; c++) begin
      target[c] = (req_level[c] > prop) ? req_level[c] : prop;
    end
  end

  // Reference level, hold count, slot, action and carry from the specification
  localparam int unsigned PosW = $clog2(NumCore);

  level_t  [NumCore-1:0]       level_m = '0;
  logic    [NumCore-1:0][15:0] hold_m = '0;
  logic    [       15:0]       release_m = '1;
  logic    [   PosW-1:0]       pointer_m = '1;
  action_e                     action_m = ActionStretch;
  logic    [NumCore-1:0][ 1:0] carry_m = '0;
  logic    [NumCore-1:0]       evt_m = '0;
  level_t  [NumCore-1:0]       stretch_m = '0;
  logic    [NumCore-1:0]       due;
  logic    [NumCore-1:0]       grant;
  logic                        slot_free;
  logic                        winner_found;
  logic    [   PosW-1:0]       winner;
  level_t  [NumCore-1:0]       level_next;
  logic    [NumCore-1:0][15:0] hold_next;
  logic    [NumCore-1:0][ 1:0] carry_next;

  // Find the due cores and the first one after the pointer
  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      due[c] = (target[c] < level_m[c]) && (17'(hold_m[c]) + 17'd1 >= 17'(dom[0].hold_time));
    end
    slot_free = (stagger == '0) || (17'(release_m) + 17'd1 >= 17'(stagger));
    winner_found = 1'b0;
    winner = '0;
    for (int unsigned k = 1; k <= NumCore; k++) begin
      logic [PosW-1:0] pos;
      pos = pointer_m + PosW'(k);
      if (!winner_found && due[pos]) begin
        winner_found = 1'b1;
        winner = pos;
      end
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      grant[c] = ((stagger == '0) && due[c]) || (slot_free && winner_found && winner == PosW'(c));
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      level_next[c] = level_m[c];
      hold_next[c]  = '0;
      if (target[c] > level_m[c]) begin
        level_next[c] = target[c];
      end else if (target[c] < level_m[c]) begin
        if (due[c] && grant[c]) begin
          level_next[c] = level_m[c] - 2'd1;
        end else if (due[c]) begin
          hold_next[c] = hold_m[c];
        end else begin
          hold_next[c] = hold_m[c] + 16'd1;
        end
      end
      carry_next[c] = carry_m[c];
      if (level_next[c] == '0) begin
        carry_next[c] = '0;
      end else if (glob.action != action_m && level_m[c] != '0) begin
        carry_next[c] = carry_m[c] | effects(action_m);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_m   <= '0;
      hold_m    <= '0;
      release_m <= '1;
      pointer_m <= '1;
      action_m  <= ActionStretch;
      carry_m   <= '0;
      evt_m     <= '0;
      stretch_m <= '0;
    end else begin
      level_m  <= level_next;
      hold_m   <= hold_next;
      action_m <= glob.action;
      carry_m  <= carry_next;
      if (grant != '0) begin
        release_m <= '0;
      end else if (release_m != '1) begin
        release_m <= release_m + 16'd1;
      end
      if (slot_free && winner_found) begin
        pointer_m <= winner;
      end
      for (int unsigned c = 0; c < NumCore; c++) begin
        evt_m[c] <= (level_m[c] == '0) && (level_next[c] != '0);
        stretch_m[c] <= ((effects(glob.action) | carry_next[c]) & 2'b01) != '0 ? level_next[c] : '0;
      end
    end
  end

  // Count cycles since the last drop of each core
  logic   [NumCore-1:0][15:0] since_drop_q = '0;
  logic   [NumCore-1:0]       dropped_q = '0;
  level_t [NumCore-1:0]       stretch_q = '0;

  always_ff @(posedge clk) begin
    stretch_q <= stretch;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (!rst_n) begin
        dropped_q[c]    <= 1'b0;
        since_drop_q[c] <= '0;
      end else if (stretch[c] < stretch_q[c]) begin
        dropped_q[c]    <= 1'b1;
        since_drop_q[c] <= 16'd1;
      end else if (since_drop_q[c] != '1) begin
        since_drop_q[c] <= since_drop_q[c] + 16'd1;
      end
    end
  end

  // Count the cycles since the last release step of the domain and of each core
  logic  [NumCore-1:0]       fell;
  logic  [       15:0]       dom_since_q = '0;
  logic                      dom_stepped_q = 1'b0;
  logic  [NumCore-1:0][15:0] core_since_q = '0;
  logic  [NumCore-1:0]       below_run_q = '0;
  time_t [NumCore-1:0]       run_stagger_q = '0;
  logic  [NumCore-1:0][15:0] bound;

  // Longest gap between release steps of a core whose target stays below its level
  function automatic logic [15:0] release_bound(input logic [15:0] hold, input time_t gap);
    logic [17:0] hold_term;
    logic [17:0] gap_term;
    hold_term = 18'((hold == '0) ? 16'd1 : hold) + 18'(NumCore - 1) * 18'(gap);
    gap_term  = 18'(NumCore) * 18'(gap);
    return 16'((hold_term > gap_term) ? hold_term : gap_term);
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      fell[c]  = stretch[c] < stretch_q[c];
      bound[c] = release_bound(dom[0].hold_time, run_stagger_q[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dom_stepped_q <= 1'b0;
      dom_since_q   <= '0;
    end else if (fell != '0) begin
      dom_stepped_q <= 1'b1;
      dom_since_q   <= 16'd1;
    end else if (dom_since_q != '1) begin
      dom_since_q <= dom_since_q + 16'd1;
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (!rst_n) begin
        below_run_q[c]  <= 1'b0;
        core_since_q[c] <= '0;
      end else if (fell[c]) begin
        below_run_q[c]   <= target[c] < stretch[c];
        run_stagger_q[c] <= stagger;
        core_since_q[c]  <= 16'd1;
      end else begin
        below_run_q[c] <= below_run_q[c] && (target[c] < stretch[c]) && (stagger == run_stagger_q[c]);
        if (core_since_q[c] != '1) begin
          core_since_q[c] <= core_since_q[c] + 16'd1;
        end
      end
    end
  end

  // Properties per core, the same as the proof
  for (genvar c = 0; c < NumCore; c++) begin : g_prop
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> stretch[c] == '0 && !droop_evt[c]);

    a_rise_to_target :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 stretch[c] > $past(
        stretch[c]
    ) |-> stretch[c] == $past(
        target[c]
    ));

    a_rise_at_once :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        target[c] > stretch[c] |=> stretch[c] == $past(
        target[c]
    ));

    a_fall_by_one :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 stretch[c] < $past(
        stretch[c]
    ) |-> stretch[c] == $past(
        stretch[c]
    ) - 2'd1 && $past(
        target[c]
    ) < $past(
        stretch[c]
    ));

    a_drop_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 (stretch[c] < $past(
        stretch[c]
    ) && dropped_q[c]) |-> since_drop_q[c] >=
        ((dom[0].hold_time == '0) ? 16'd1 : dom[0].hold_time));

    a_level_model :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only) stretch[c] == level_m[c]);

    a_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 (below_run_q[c] && !fell[c]) |-> core_since_q[c] < bound[c]);

    a_stretch_action :
    assert property (@(posedge clk) disable iff (!rst_n) stretch[c] == stretch_m[c]);

    a_limit_action :
    assert property (@(posedge clk) disable iff (!rst_n) droop_lim[c] == ((((effects(
        action_m
    ) | carry_m[c]) & 2'b10) != '0) ? glob.droop_disp[level_m[c]] : DispFull));

    a_event :
    assert property (@(posedge clk) disable iff (!rst_n) droop_evt[c] == evt_m[c]);
  end

  a_slot_one :
  assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
      rst_n && stagger != '0 |=> $countones(
      fell
  ) <= 1);

  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
      rst_n ##1 (fell != '0 && dom_stepped_q) |-> dom_since_q >= $past(
      stagger
  ));

  a_dom_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) dom_stretch[0] == (stretch != '0));

  // Count drops and carried actions so that the run is known to exercise them
  int unsigned drops = 0;
  int unsigned carried = 0;
  int unsigned slot_steps = 0;
  int unsigned waits = 0;
  int unsigned bounded = 0;
  int unsigned bound_tight = 0;

  always @(posedge clk) begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (rst_n && stretch[c] < stretch_q[c]) drops++;
      if (rst_n && carry_m[c] != '0 && level_m[c] != '0) carried++;
      if (rst_n && stagger != '0 && due[c] && grant[c]) slot_steps++;
      if (rst_n && due[c] && !grant[c]) waits++;
      if (rst_n && stretch_only && fell[c] && below_run_q[c]) begin
        bounded++;
        if (core_since_q[c] == bound[c]) bound_tight++;
      end
    end
  end

  // Stagger of one kind: off, 1, below, equal to or above the hold time, reset value, random
  function automatic time_t stagger_value(int unsigned kind, logic [15:0] hold);
    case (kind)
      0: return '0;
      1: return 16'd1;
      2: return (hold > 16'd2) ? 16'($urandom_range(hold - 1, 2)) : 16'd1;
      3: return (hold == '0) ? 16'd1 : hold;
      4: return hold + 16'($urandom_range(30, 1));
      5: return 16'd64;
      default: return 16'($urandom_range(40, 1));
    endcase
  endfunction

  // Run segments, each from reset with its own hold time, ceiling and stagger
  bench_tally tally = new("paced release properties");

  initial begin
    logic [15:0] hold;
    for (int unsigned seg = 0; seg < NumSegments; seg++) begin
      rst_n <= 1'b0;
      stretch_only <= (seg < NumSegments / 2);
      glob.action <= ActionStretch;
      hold = 16'($urandom_range(12));
      dom[0].hold_time <= hold;
      dom[0].prop_ceil <= level_t'($urandom_range(3));
      stagger <= stagger_value($urandom_range(6), hold);
      for (int unsigned l = 0; l < NumLevels; l++) begin
        glob.droop_disp[l] <= disp_t'($urandom);
      end
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;

      for (int unsigned cycle = 0; cycle < SegmentCycles; cycle++) begin
        @(posedge clk);
        for (int unsigned c = 0; c < NumCore; c++) begin
          if ($urandom_range(30) == 0) begin
            req_level[c] <= level_t'($urandom);
          end else if ($urandom_range(6) == 0) begin
            req_level[c] <= '0;
          end
        end
        if (!stretch_only && $urandom_range(80) == 0) begin
          glob.action <= action_e'($urandom_range(3));
        end
        if ($urandom_range(500) == 0) begin
          dom[0].prop_ceil <= level_t'($urandom_range(3));
        end

        // Change a stagger that is on, also to 0, but never turn it on again
        if (stagger != '0 && $urandom_range(300) == 0) begin
          stagger <= stagger_value($urandom_range(6), dom[0].hold_time);
        end
      end
      if (seg % 10 == 9) begin
        $display("[%0t] %0d segments, %0d drops, %0d carried cycles, %0d slot steps, %0d waits",
                 $time, seg + 1, drops, carried, slot_steps, waits);
        $display("[%0t] %0d steps within the bound, %0d of them at the bound", $time, bounded,
                 bound_tight);
      end
    end

    // Fail a run that exercised too little
    tally.require(drops >= 1000, $sformatf("too little activity: %0d drops", drops));
    tally.require(carried >= 100, $sformatf("too little activity: %0d carried cycles", carried));
    tally.require(slot_steps >= 1000, $sformatf("too little activity: %0d slot steps", slot_steps));
    tally.require(waits >= 1000, $sformatf("too little activity: %0d waiting cycles", waits));
    tally.require(bounded >= 100, $sformatf("too little activity: %0d bound steps", bounded));
    tally.finish();
  end

endmodule
