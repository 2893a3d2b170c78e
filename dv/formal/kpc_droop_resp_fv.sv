// Paced release proof harness

module kpc_droop_resp_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumCore = 4,
    parameter int unsigned HoldMax = 7,
    parameter int unsigned StaggerMax = 7
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input action_e                               action_i,
    input logic       [NumLevels-1:0][DispW-1:0] droop_disp_i,
    input logic       [         15:0]            hold_time_i,
    input time_t                                 release_stagger_i,
    input level_t                                prop_ceil_i,
    input baseline_t                             baseline_i,
    input dom_state_t                            dom_state_i,
    input level_t     [  NumCore-1:0]            req_level_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore);

  glob_regs_t               glob;
  dom_regs_t                dom;
  droop_thr_t               thr;
  level_t     [NumCore-1:0] stretch;
  disp_t      [NumCore-1:0] droop_lim;
  logic                     dom_stretch;
  logic       [NumCore-1:0] droop_evt;

  // Build the register views, unread fields at zero
  always_comb begin
    glob = '0;
    glob.droop_en = 1'b1;
    glob.action = action_i;
    glob.droop_disp = droop_disp_i;
    dom = '0;
    dom.hold_time = hold_time_i;
    dom.prop_ceil = prop_ceil_i;
  end

  kpc_droop_resp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glob_i           (glob),
      .dom_i            (dom),
      .release_stagger_i(release_stagger_i),
      .baseline_i       (baseline_i),
      .dom_state_i      (dom_state_i),
      .req_level_i      (req_level_i),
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
  level_t               prop;
  level_t [NumCore-1:0] target;

  always_comb begin
    prop = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (req_level_i[c] > prop) prop = req_level_i[c];
    end
    if (prop > prop_ceil_i) prop = prop_ceil_i;
    for (int unsigned c = 0; c < NumCore; c++) begin
      target[c] = (req_level_i[c] > prop) ? req_level_i[c] : prop;
    end
  end

  // Track the previous cycle
  logic                      first_q = 1'b1;
  logic                      rst_n_q;
  logic   [       15:0]      hold_time_q;
  time_t                     stagger_q;
  level_t [NumCore-1:0]      target_q;
  level_t [NumCore-1:0]      stretch_q;
  logic   [NumCore-1:0][3:0] since_drop_q;
  logic   [NumCore-1:0]      dropped_q;

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    rst_n_q     <= rst_ni;
    hold_time_q <= hold_time_i;
    stagger_q   <= release_stagger_i;
    target_q    <= target;
    stretch_q   <= stretch;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (!rst_ni) begin
        dropped_q[c]    <= 1'b0;
        since_drop_q[c] <= '0;
      end else if (stretch[c] < stretch_q[c] && rst_n_q) begin
        dropped_q[c]    <= 1'b1;
        since_drop_q[c] <= 4'd1;
      end else if (since_drop_q[c] != '1) begin
        since_drop_q[c] <= since_drop_q[c] + 4'd1;
      end
    end
  end

  // Reference level, hold count, slot, action and carry from the specification
  localparam int unsigned PosW = $clog2(NumCore);

  level_t  [NumCore-1:0]       level_m;
  logic    [NumCore-1:0][15:0] hold_m;
  logic    [       15:0]       release_m;
  logic    [   PosW-1:0]       pointer_m;
  action_e                     action_m;
  logic    [NumCore-1:0][ 1:0] carry_m;
  logic    [NumCore-1:0]       due;
  logic    [NumCore-1:0]       grant;
  logic                        slot_free;
  logic                        winner_found;
  logic    [   PosW-1:0]       winner;
  level_t  [NumCore-1:0]       level_next;
  logic    [NumCore-1:0][15:0] hold_next;
  logic    [NumCore-1:0][ 1:0] carry_next;
  logic    [NumCore-1:0]       evt_m;
  level_t  [NumCore-1:0]       stretch_m;

  // Find the due cores and the first one after the pointer
  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      due[c] = (target[c] < level_m[c]) && (17'(hold_m[c]) + 17'd1 >= 17'(hold_time_i));
    end
    slot_free = (release_stagger_i == '0) || (17'(release_m) + 17'd1 >= 17'(release_stagger_i));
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
      grant[c] = ((release_stagger_i == '0) && due[c]) ||
          (slot_free && winner_found && winner == PosW'(c));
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
      end else if (action_i != action_m && level_m[c] != '0) begin
        carry_next[c] = carry_m[c] | effects(action_m);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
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
      action_m <= action_i;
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
        stretch_m[c] <= ((effects(action_i) | carry_next[c]) & 2'b01) != '0 ? level_next[c] : '0;
      end
    end
  end

  // Count the cycles since the last release step of the domain and of each core
  localparam int unsigned GapW = 6;

  logic                          fell_valid;
  logic  [NumCore-1:0]           fell;
  logic  [        3:0]           dom_since_q;
  logic                          dom_stepped_q;
  logic  [NumCore-1:0][GapW-1:0] core_since_q;
  logic  [NumCore-1:0]           below_run_q;
  time_t [NumCore-1:0]           run_stagger_q;
  logic  [NumCore-1:0][GapW-1:0] bound;

  always_comb begin
    fell_valid = !first_q && rst_n_q && rst_ni;
    for (int unsigned c = 0; c < NumCore; c++) begin
      fell[c]  = fell_valid && (stretch[c] < stretch_q[c]);
      bound[c] = release_bound(hold_time_i, run_stagger_q[c]);
    end
  end

  // Longest gap between release steps of a core whose target stays below its level
  function automatic logic [GapW-1:0] release_bound(input logic [15:0] hold, input time_t gap);
    logic [GapW-1:0] hold_term;
    logic [GapW-1:0] gap_term;
    hold_term = GapW'((hold == '0) ? 16'd1 : hold) + GapW'(NumCore - 1) * GapW'(gap);
    gap_term  = GapW'(NumCore) * GapW'(gap);
    return (hold_term > gap_term) ? hold_term : gap_term;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dom_stepped_q <= 1'b0;
      dom_since_q   <= '0;
    end else if (fell != '0) begin
      dom_stepped_q <= 1'b1;
      dom_since_q   <= 4'd1;
    end else if (dom_since_q != '1) begin
      dom_since_q <= dom_since_q + 4'd1;
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (!rst_ni) begin
        below_run_q[c]  <= 1'b0;
        core_since_q[c] <= '0;
      end else if (fell[c]) begin
        below_run_q[c]   <= target[c] < stretch[c];
        run_stagger_q[c] <= release_stagger_i;
        core_since_q[c]  <= GapW'(1);
      end else begin
        below_run_q[c] <= below_run_q[c] && (target[c] < stretch[c]) &&
            (release_stagger_i == run_stagger_q[c]);
        if (core_since_q[c] != '1) begin
          core_since_q[c] <= core_since_q[c] + GapW'(1);
        end
      end
    end
  end

  // Constrain reset and a small, stable hold time
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (hold_time_i <= 16'(HoldMax));
    assume (release_stagger_i <= time_t'(StaggerMax));
    if (!first_q) begin
      assume (hold_time_i == hold_time_q);
    end

    // Keep the stagger off once it is off, so that no pointer left by several grants is read
    if (!first_q && stagger_q == '0) begin
      assume (release_stagger_i == '0);
    end
`ifdef KPC_FV_STRETCH_ONLY
    assume (action_i == ActionStretch);
`endif
  end

  // Check each core
  for (genvar c = 0; c < NumCore; c++) begin : g_check
    always_comb begin
      if (!rst_ni) begin
        a_reset_quiet : assert (stretch[c] == '0 && !droop_evt[c]);
      end

      if (!first_q && rst_n_q && rst_ni) begin
`ifdef KPC_FV_BOUND
        // Step again within the bound while the target stays below the level
        if (below_run_q[c] && !fell[c]) begin
          a_release_bound : assert (core_since_q[c] < bound[c]);
        end
`elsif KPC_FV_STRETCH_ONLY
        // Rise only to the target of the cycle before
        if (stretch[c] > stretch_q[c]) begin
          a_rise_to_target : assert (stretch[c] == target_q[c]);
        end

        // Take a higher target at once
        if (target_q[c] > stretch_q[c]) begin
          a_rise_at_once : assert (stretch[c] == target_q[c]);
        end

        // Fall by one level, and only below a lower target
        if (stretch[c] < stretch_q[c]) begin
          a_fall_by_one : assert (stretch[c] == stretch_q[c] - 2'd1);
          a_fall_below_target : assert (target_q[c] < stretch_q[c]);
        end

        // Space the drops by the hold time, 0 acting as 1
        if (stretch[c] < stretch_q[c] && dropped_q[c]) begin
          a_drop_spacing :
          assert (since_drop_q[c] >= ((hold_time_i == '0) ? 4'd1 : hold_time_i[3:0]));
        end

        // Follow the release timing of the specification exactly
        a_level_model : assert (stretch[c] == level_m[c]);
`else
        // Drive stretch, limit and event under the action rule
        a_stretch_action : assert (stretch[c] == stretch_m[c]);
        a_limit_action :
        assert (droop_lim[c] == ((((effects(
            action_m
        ) | carry_m[c]) & 2'b10) != '0) ? droop_disp_i[level_m[c]] : DispFull));
        a_event : assert (droop_evt[c] == evt_m[c]);
`endif
      end
    end
  end

`ifndef KPC_FV_BOUND
`ifdef KPC_FV_STRETCH_ONLY
  // Space the release steps of the domain by the stagger of the cycle before
  always_comb begin
    if (fell_valid && stagger_q != '0) begin
      a_slot_one : assert ($countones(fell) <= 1);
    end
    if (fell_valid && fell != '0 && dom_stepped_q) begin
      a_slot_spacing : assert (17'(dom_since_q) >= 17'(stagger_q));
    end
  end
`endif
`endif

  // Reach a paced release, a wait for the slot and a carried action
  always_comb begin
    if (!first_q && rst_n_q && rst_ni) begin
      c_slot_wait : cover (release_stagger_i == 16'd2 && $countones(due & ~grant) >= 2);
      c_slot_last : cover (fell[3] && stagger_q == 16'd1 && due[0]);
      c_release_bound :
      cover (fell[1] && below_run_q[1] && core_since_q[1] == bound[1] && run_stagger_q[1] != '0);
      c_spaced_drop :
      cover (stretch[0] == 2'd1 && stretch_q[0] == 2'd2 && dropped_q[0] && hold_time_i == 16'd3);
      c_release_to_zero : cover (stretch[1] == '0 && stretch_q[1] == 2'd1 && hold_time_i == 16'd2);
      c_carry_stretch :
      cover (action_m == ActionThrottle && stretch[2] != '0 && droop_lim[2] != DispFull);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_dom_stretch : assert (dom_stretch == (stretch != '0));
    end
  end

endmodule
