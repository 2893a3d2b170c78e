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
    input  time_t                           release_stagger_i,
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
  localparam int unsigned PosW = (CPD > 1) ? $clog2(CPD) : 1;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [PosW:0] pos_sum_t;
  typedef logic [CPD-1:0] dom_cores_t;

  localparam pos_t LastPos = pos_t'(CPD - 1);
  localparam time_t TimeMax = '1;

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
  logic    [NC-1:0] due;
  logic    [NC-1:0] grant;
  effect_t [NC-1:0] carry_q;
  effect_t [NC-1:0] carry_d;
  level_t  [NC-1:0] stretch_q;
  level_t  [NC-1:0] stretch_d;
  logic    [NC-1:0] evt_q;

  // Release steps due
  for (genvar c = 0; c < NC; c++) begin : g_due
    localparam int unsigned D = c / CPD;

    // Take the larger of the own and the propagated level
    assign target[c] = (req_level_i[c] > prop[D]) ? req_level_i[c] : prop[D];
    assign expire[c] = ({1'b0, hold_q[c]} + 1'b1) >= {1'b0, dom_i[D].hold_time};
    assign due[c]    = (target[c] < level_q[c]) && expire[c];
  end

  // Compare the release count with the stagger less one, shared by every domain.
  // Q + 1 >= S is Q >= S - 1, and a stagger of 0 always passes.
  time_t release_last;
  logic  release_any;

  assign release_any  = (release_stagger_i == '0);
  assign release_last = release_stagger_i - 1'b1;

  // Grant one release step per domain per stagger, round robin
  time_t [ND-1:0] release_q;
  time_t [ND-1:0] release_d;
  pos_t  [ND-1:0] last_q;
  pos_t  [ND-1:0] last_d;

  for (genvar d = 0; d < ND; d++) begin : g_release
    dom_cores_t ready;
    dom_cores_t pick;
    pos_t       pick_pos;
    logic       open;

    assign ready = due[d*CPD+:CPD];
    assign open  = release_q[d] >= release_last;

    // Take the first due core after the last grant
    always_comb begin
      pos_sum_t pos;
      logic     found;
      pick     = '0;
      pick_pos = last_q[d];
      found    = 1'b0;
      for (int unsigned k = 1; k <= CPD; k++) begin
        pos = pos_sum_t'(last_q[d]) + pos_sum_t'(k);
        if (pos > pos_sum_t'(LastPos)) begin
          pos = pos - pos_sum_t'(CPD);
        end
        if (!found && ready[pos_t'(pos)]) begin
          found             = 1'b1;
          pick[pos_t'(pos)] = 1'b1;
          pick_pos          = pos_t'(pos);
        end
      end
    end

    // Step every due core without a stagger, otherwise the pick in a free slot
    assign grant[d*CPD+:CPD] = release_any ? ready : (open ? pick : '0);
    assign last_d[d] = (grant[d*CPD+:CPD] != '0) ? pick_pos : last_q[d];

    // Restart the release count on a step
    assign release_d[d] = (grant[d*CPD+:CPD] != '0) ? '0 :
        (release_q[d] != TimeMax) ? release_q[d] + 1'b1 : release_q[d];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '1;
      last_q    <= '{default: LastPos};
    end else begin
      release_q <= release_d;
      last_q    <= last_d;
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_core
    logic throttle;

    // Rise at once, release one level per hold time and granted slot
    always_comb begin
      level_d[c] = level_q[c];
      hold_d[c]  = '0;
      if (target[c] < level_q[c]) begin
        if (!expire[c]) begin
          hold_d[c] = hold_q[c] + 1'b1;
        end else if (grant[c]) begin
          level_d[c] = level_q[c] - 1'b1;
        end else begin
          hold_d[c] = hold_q[c];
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

  // Release steps and cores waiting for the slot
  localparam int unsigned AgeW = TimeW + PosW + 1;

  typedef logic [AgeW-1:0] age_t;

  logic       [NC-1:0] step;
  logic       [NC-1:0] waiting;
  dom_cores_t [ND-1:0] dom_step;
  dom_cores_t [ND-1:0] dom_wait;
  logic       [ND-1:0] slot_free;
  logic       [ND-1:0] changed;
  age_t       [ND-1:0] bound;
  age_t       [NC-1:0] age_q;
  time_t      [ND-1:0] hold_seen_q;
  time_t               stagger_seen_q;
  logic                stagger_on;

  assign stagger_on = (release_stagger_i != '0);

  for (genvar c = 0; c < NC; c++) begin : g_step
    localparam int unsigned D = c / CPD;

    assign step[c] = level_d[c] < level_q[c];
    assign waiting[c] = (target[c] < level_q[c]) &&
        ({1'b0, hold_q[c]} + 1'b1 >= {1'b0, dom_i[D].hold_time}) && !step[c];
  end

  // Free slot, register changes and release bound per domain. A core whose target
  // stays below its level steps at most max(H, S) + (CPD - 1) x S cycles after its
  // last change, with a hold time of 0 counted as 1.
  for (genvar d = 0; d < ND; d++) begin : g_bound
    age_t hold;
    age_t stagger;

    assign dom_step[d] = step[d*CPD+:CPD];
    assign dom_wait[d] = waiting[d*CPD+:CPD];
    assign slot_free[d] = ({1'b0, release_q[d]} + 1'b1 >= {1'b0, release_stagger_i});
    assign changed[d] = (dom_i[d].hold_time != hold_seen_q[d]) ||
        (release_stagger_i != stagger_seen_q);
    assign hold = (dom_i[d].hold_time == '0) ? age_t'(1) : age_t'(dom_i[d].hold_time);
    assign stagger = age_t'(release_stagger_i);
    assign bound[d] = ((hold > stagger) ? hold : stagger) + age_t'(CPD - 1) * stagger;
  end

  // Count the cycles since the hold count last restarted, the core stepped, or the
  // hold time or the stagger changed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q          <= '0;
      hold_seen_q    <= '0;
      stagger_seen_q <= '0;
    end else begin
      stagger_seen_q <= release_stagger_i;
      for (int unsigned d = 0; d < ND; d++) begin
        hold_seen_q[d] <= dom_i[d].hold_time;
      end
      for (int unsigned c = 0; c < NC; c++) begin
        if ((target[c] >= level_q[c]) || step[c] || changed[c/CPD]) begin
          age_q[c] <= '0;
        end else if (age_q[c] != '1) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_assert_wait
    localparam int unsigned D = c / CPD;

    a_wait_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting[c] |-> (level_d[c] == level_q[c]) && (hold_d[c] == hold_q[c]))
    else $error("kpc_droop_resp: core %0d changed its level or hold count while waiting", c);

    a_no_stagger :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stagger_on |-> !waiting[c])
    else $error("kpc_droop_resp: core %0d waited with the stagger off", c);

    a_release_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (target[c] < level_q[c]) && !changed[D] && ({1'b0, age_q[c]} + 1'b1 >= {1'b0, bound[D]})
        |-> step[c])
    else $error("kpc_droop_resp: core %0d waited past the release bound", c);
  end

  for (genvar d = 0; d < ND; d++) begin : g_assert_dom
    a_one_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stagger_on |-> $onehot0(dom_step[d]))
    else $error("kpc_droop_resp: domain %0d took two release steps in one cycle", d);

    a_release_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stagger_on && (dom_step[d] != '0) |-> slot_free[d])
    else $error("kpc_droop_resp: domain %0d stepped inside the release stagger", d);

    a_slot_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_free[d] && (dom_wait[d] != '0) |-> (dom_step[d] != '0))
    else $error("kpc_droop_resp: domain %0d left a free slot unused", d);

    a_release_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dom_step[d] != '0) |-> (release_d[d] == '0))
    else $error("kpc_droop_resp: domain %0d release count not restarted", d);

    a_release_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dom_step[d] == '0) |->
        (release_d[d] == ((release_q[d] == TimeMax) ? TimeMax : release_q[d] + 1'b1)))
    else $error("kpc_droop_resp: domain %0d release count did not count", d);
  end
`endif

endmodule
