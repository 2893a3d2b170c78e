// Paced release proof harness

module kpc_droop_resp_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumCore = 4,
    parameter int unsigned HoldMax = 7
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input action_e                               action_i,
    input logic       [NumLevels-1:0][DispW-1:0] droop_disp_i,
    input logic       [         15:0]            hold_time_i,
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .glob_i       (glob),
      .dom_i        (dom),
      .baseline_i   (baseline_i),
      .dom_state_i  (dom_state_i),
      .req_level_i  (req_level_i),
      .thr_o        (thr),
      .stretch_o    (stretch),
      .droop_lim_o  (droop_lim),
      .dom_stretch_o(dom_stretch),
      .droop_evt_o  (droop_evt)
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
  level_t [NumCore-1:0]      target_q;
  level_t [NumCore-1:0]      stretch_q;
  logic   [NumCore-1:0][3:0] since_drop_q;
  logic   [NumCore-1:0]      dropped_q;

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    rst_n_q     <= rst_ni;
    hold_time_q <= hold_time_i;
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

  // Reference level, hold count, action and carry from the specification
  level_t  [NumCore-1:0]       level_m;
  logic    [NumCore-1:0][15:0] hold_m;
  action_e                     action_m;
  logic    [NumCore-1:0][ 1:0] carry_m;
  level_t  [NumCore-1:0]       level_next;
  logic    [NumCore-1:0][15:0] hold_next;
  logic    [NumCore-1:0][ 1:0] carry_next;
  logic    [NumCore-1:0]       evt_m;
  level_t  [NumCore-1:0]       stretch_m;

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      level_next[c] = level_m[c];
      hold_next[c]  = '0;
      if (target[c] > level_m[c]) begin
        level_next[c] = target[c];
      end else if (target[c] < level_m[c]) begin
        if (17'(hold_m[c]) + 17'd1 >= 17'(hold_time_i)) begin
          level_next[c] = level_m[c] - 2'd1;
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
      action_m  <= ActionStretch;
      carry_m   <= '0;
      evt_m     <= '0;
      stretch_m <= '0;
    end else begin
      level_m  <= level_next;
      hold_m   <= hold_next;
      action_m <= action_i;
      carry_m  <= carry_next;
      for (int unsigned c = 0; c < NumCore; c++) begin
        evt_m[c] <= (level_m[c] == '0) && (level_next[c] != '0);
        stretch_m[c] <= ((effects(action_i) | carry_next[c]) & 2'b01) != '0 ? level_next[c] : '0;
      end
    end
  end

  // Constrain reset and a small, stable hold time
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (hold_time_i <= 16'(HoldMax));
    if (!first_q) begin
      assume (hold_time_i == hold_time_q);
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
`ifdef KPC_FV_STRETCH_ONLY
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

  // Reach a paced release and a carried action
  always_comb begin
    if (!first_q && rst_n_q && rst_ni) begin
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
