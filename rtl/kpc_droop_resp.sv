// Droop response

module kpc_droop_resp
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  glob_regs_t                      glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0] dom_i,
    input  baseline_t  [Cfg.NumDomains-1:0] baseline_i,
    input  dom_state_t [Cfg.NumDomains-1:0] dom_state_i,
    input  level_t     [  Cfg.NumCores-1:0] req_level_i,
    output droop_thr_t [Cfg.NumDomains-1:0] thr_o,
    output level_t     [  Cfg.NumCores-1:0] stretch_o,
    output disp_t      [  Cfg.NumCores-1:0] droop_lim_o,
    output logic       [Cfg.NumDomains-1:0] dom_stretch_o,
    output logic       [  Cfg.NumCores-1:0] droop_evt_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned NL = NumLevels - 1;
  localparam int unsigned BaseIdxW = $clog2(BaselineEntries);
  localparam thr_count_t ThrMax = '1;

  // Effects of a droop action
  typedef struct packed {
    logic stretch;
    logic throttle;
  } effect_t;

  function automatic effect_t action_effect(action_e action);
    effect_t effect;
    case (action)
      ActionStretch: effect = '{stretch: 1'b1, throttle: 1'b0};
      ActionThrottle: effect = '{stretch: 1'b0, throttle: 1'b1};
      ActionBoth: effect = '{stretch: 1'b1, throttle: 1'b1};
      default: effect = '{stretch: 1'b1, throttle: 1'b1};
    endcase
    return effect;
  endfunction

  // Count thresholds per domain
  droop_thr_t [ND-1:0] thr_d;
  droop_thr_t [ND-1:0] thr_q;

  for (genvar d = 0; d < ND; d++) begin : g_thr
    logic   [BaseIdxW-1:0] idx_now;
    logic   [BaseIdxW-1:0] idx_next;
    count_t                base_now;
    count_t                base_next;
    count_t                base;

    // Select the baseline, the larger entry during a clock change
    assign idx_now   = dom_state_i[d].ratio[RatioW-1-:BaseIdxW];
    assign idx_next  = dom_state_i[d].ratio_next[RatioW-1-:BaseIdxW];
    assign base_now  = baseline_i[d][idx_now];
    assign base_next = baseline_i[d][idx_next];
    assign base      = (dom_state_i[d].f_busy && base_next > base_now) ? base_next : base_now;

    // Add the level margins and the hysteresis
    for (genvar l = 0; l < NL; l++) begin : g_level
      thr_count_t               enter;
      logic       [ThrCountW:0] leave;

      assign enter = thr_count_t'(base) + thr_count_t'(dom_i[d].droop_thr[l]);
      assign leave = {1'b0, enter} + (ThrCountW + 1)'(dom_i[d].droop_hyst);
      assign thr_d[d].enter[l] = enter;
      assign thr_d[d].leave[l] = leave[ThrCountW] ? ThrMax : leave[ThrCountW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= '0;
    end else begin
      thr_q <= thr_d;
    end
  end

  assign thr_o = thr_q;

  // Propagation level per domain
  level_t [ND-1:0] prop;

  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      level_t dom_max;
      dom_max = '0;
      for (int unsigned k = 0; k < CPD; k++) begin
        if (req_level_i[d*CPD+k] > dom_max) begin
          dom_max = req_level_i[d*CPD+k];
        end
      end
      prop[d] = (dom_max > dom_i[d].prop_ceil) ? dom_i[d].prop_ceil : dom_max;
    end
  end

  // Droop action register
  // The unit acts on its own copy of the action, one cycle behind the register, so the
  // stretch register and the limit lookup switch to a new action on the same edge.
  action_e action_q;
  logic    action_change;
  effect_t effect_now;
  logic    stretch_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      action_q <= ActionStretch;
    end else begin
      action_q <= glob_i.action;
    end
  end

  assign action_change = (glob_i.action != action_q);
  assign effect_now    = action_effect(action_q);
  assign stretch_next  = (glob_i.action != ActionThrottle);

  // Per-core level, hold timer and action carry
  level_t  [NC-1:0] level_q;
  level_t  [NC-1:0] level_d;
  level_t  [NC-1:0] target;
  time_t   [NC-1:0] hold_q;
  time_t   [NC-1:0] hold_d;
  logic    [NC-1:0] expire;
  effect_t [NC-1:0] carry_q;
  effect_t [NC-1:0] carry_d;
  level_t  [NC-1:0] stretch_q;
  level_t  [NC-1:0] stretch_d;
  logic    [NC-1:0] evt_q;

  for (genvar c = 0; c < NC; c++) begin : g_core
    localparam int unsigned D = c / CPD;

    logic throttle;

    // Take the larger of the own and the propagated level
    assign target[c] = (req_level_i[c] > prop[D]) ? req_level_i[c] : prop[D];
    assign expire[c] = ({1'b0, hold_q[c]} + 1'b1) >= {1'b0, dom_i[D].hold_time};

    // Rise at once, release one level per hold time
    always_comb begin
      level_d[c] = level_q[c];
      hold_d[c]  = '0;
      if (target[c] < level_q[c]) begin
        if (expire[c]) begin
          level_d[c] = level_q[c] - 1'b1;
        end else begin
          hold_d[c] = hold_q[c] + 1'b1;
        end
      end else begin
        level_d[c] = target[c];
      end
    end

    // Keep the old action effects until the level is back at 0
    always_comb begin
      carry_d[c] = carry_q[c];
      if (level_d[c] == '0) begin
        carry_d[c] = '0;
      end else if (action_change && level_q[c] != '0) begin
        carry_d[c] = carry_q[c] | effect_now;
      end
    end

    // Drive the stretch level under the effective action
    assign stretch_d[c]   = (stretch_next | carry_d[c].stretch) ? level_d[c] : '0;

    // Look up the droop dispatch limit
    assign throttle       = effect_now.throttle | carry_q[c].throttle;
    assign droop_lim_o[c] = throttle ? glob_i.droop_disp[level_q[c]] : DispFull;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      hold_q    <= '0;
      carry_q   <= '0;
      stretch_q <= '0;
      evt_q     <= '0;
    end else begin
      level_q   <= level_d;
      hold_q    <= hold_d;
      carry_q   <= carry_d;
      stretch_q <= stretch_d;
      for (int unsigned c = 0; c < NC; c++) begin
        evt_q[c] <= (level_q[c] == '0) && (level_d[c] != '0);
      end
    end
  end

  assign stretch_o   = stretch_q;
  assign droop_evt_o = evt_q;

  // Flag stretch per domain
  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      dom_stretch_o[d] = 1'b0;
      for (int unsigned k = 0; k < CPD; k++) begin
        dom_stretch_o[d] = dom_stretch_o[d] | (stretch_q[d*CPD+k] != '0);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NC == ND * CPD)
    else $error("kpc_droop_resp: cores must fill the domains");
  end

  for (genvar c = 0; c < NC; c++) begin : g_assert
    localparam int unsigned D = c / CPD;

    a_rise_to_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[c] > level_q[c]) |-> (level_d[c] == target[c]))
    else $error("kpc_droop_resp: core %0d rose past its target", c);

    a_fall_by_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[c] < level_q[c]) |-> (level_d[c] == level_q[c] - 1'b1))
    else $error("kpc_droop_resp: core %0d skipped a level", c);

    a_fall_on_expiry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[c] < level_q[c]) |-> (target[c] < level_q[c]) &&
        ({1'b0, hold_q[c]} + 1'b1 >= {1'b0, dom_i[D].hold_time}))
    else $error("kpc_droop_resp: core %0d released before its hold time", c);

    a_hold_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (target[c] >= level_q[c]) |=> (hold_q[c] == '0))
    else $error("kpc_droop_resp: core %0d hold timer not restarted", c);

    a_stretch_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (stretch_o[c] != '0) |-> (stretch_o[c] == level_q[c]) &&
        (effect_now.stretch || carry_q[c].stretch))
    else $error("kpc_droop_resp: core %0d stretch without a stretch level", c);

    a_stretch_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_q[c] != '0) && effect_now.stretch |-> (stretch_o[c] == level_q[c]))
    else $error("kpc_droop_resp: core %0d not stretched in a stretch mode", c);

    a_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        droop_evt_o[c] |-> (level_q[c] != '0) && ($past(
        level_q[c]
    ) == '0))
    else $error("kpc_droop_resp: core %0d event without a level leaving 0", c);

    a_carry_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_q[c] == '0) |-> (carry_q[c] == '0))
    else $error("kpc_droop_resp: core %0d carries an action at level 0", c);
  end
`endif

endmodule
