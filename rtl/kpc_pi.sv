// PI loops and frequency map

module kpc_pi
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_t                           tick_i,
    input  glob_regs_t                      glob_i,
    input  part_idx_t  [  Cfg.NumCores-1:0] core_map_i,
    input  logic                            alloc_done_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0] core_budget_i,
    input  pwr_t       [  Cfg.NumParts-1:0] part_avg_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0] core_est_i,
    input  logic       [Cfg.NumDomains-1:0] dom_held_i,
    input  logic       [Cfg.NumDomains-1:0] peak_thr_i,
    output logic                            busy_o,
    output logic                            ratio_valid_o,
    output ratio_t     [Cfg.NumDomains-1:0] dom_ratio_o,
    output ratio_t     [  Cfg.NumParts-1:0] part_ratio_o,
    output disp_t      [  Cfg.NumCores-1:0] guard_cap_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned CoreCntW = $clog2(NC);
  localparam int unsigned PartCntW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned GrantW = PwrCoreW + CoreCntW;
  localparam int unsigned ErrW = PwrW + 1;
  localparam int unsigned ProdW = GainW + 1 + ErrW;
  localparam int unsigned MapW = PiOutW + RatioW;
  localparam int unsigned StepW = 4;
  localparam pi_out_t OutOne = pi_out_t'(65536);
  localparam logic [MapW-1:0] MapRound = MapW'(32768);
  localparam ratio_t BootRatio = ratio_t'(Cfg.BootRatio);
  localparam disp_t GuardMin = disp_t'(1);

  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef pi_loop_t loop_t;
  typedef pi_out_t out_t;
  typedef logic [GrantW-1:0] grant_t;

  typedef enum logic [2:0] {
    PiIdle,
    PiSum,
    PiLoop,
    PiForm,
    PiCeil,
    PiDone
  } pi_state_e;

  // Update steps of one partition
  typedef enum logic [StepW-1:0] {
    StepError,
    StepMulP,
    StepSatP,
    StepMulI,
    StepSatI,
    StepInteg,
    StepHold,
    StepOut,
    StepMulMap,
    StepRatio
  } step_e;

  // Saturate a shifted product to the loop term range
  function automatic loop_t sat_term(input prod_t value);
    prod_t limit_hi;
    prod_t limit_lo;
    limit_hi = prod_t'((1 << (PiTermW - 1)) - 1);
    limit_lo = -prod_t'(1 << (PiTermW - 1));
    if (value > limit_hi) begin
      return loop_t'(limit_hi);
    end else if (value < limit_lo) begin
      return loop_t'(limit_lo);
    end
    return loop_t'(value);
  endfunction

  // Clamp a loop value to 0..1.0
  function automatic out_t clamp_unit(input loop_t value);
    if (value < 0) begin
      return '0;
    end else if (value > loop_t'(OutOne)) begin
      return OutOne;
    end
    return out_t'(value);
  endfunction

  pi_state_e state_q;
  step_e step_q;
  logic [CoreCntW-1:0] core_q;
  logic [PartCntW-1:0] part_q;
  logic valid_q;

  grant_t [NP-1:0] grant_q;
  logic [NP-1:0] part_hold_q;
  out_t [NP-1:0] integ_q;
  ratio_t [NP-1:0] stage_q;
  ratio_t [NP-1:0] part_ratio_q;
  ratio_t [ND-1:0] dom_ratio_q;

  err_t err_q;
  prod_t prod_q;
  loop_t prop_q;
  loop_t step_i_q;
  out_t integ_cand_q;
  out_t integ_new_q;
  out_t out_q;
  logic [MapW-1:0] map_q;

  logic [ND-1:0] dom_acc_q;
  logic [ND-1:0] dom_snap_q;
  logic [NC-1:0] guard_acc_q;
  logic [NC-1:0] guard_snap_q;
  disp_t [NC-1:0] guard_q;

  logic last_core;
  logic last_part;
  logic part_in_use;
  part_idx_t sum_part;
  logic sum_member;
  gain_t gain;
  prod_t product;
  prod_t shifted;
  loop_t integ_sum;
  loop_t wind_sum;
  logic wound;
  logic hold;
  out_t integ_new;
  ratio_t map_step;
  ratio_t span;
  ratio_t [NC-1:0] core_req;
  ratio_t [ND-1:0] dom_req;
  logic [NC-1:0] core_snap;
  logic unused_tick;

  assign unused_tick = tick_i.bucket;

  assign last_core = core_q == CoreCntW'(NC - 1);
  assign last_part = part_q == PartCntW'(NP - 1);
  assign part_in_use = part_count_t'(part_q) < glob_i.parts_in_use;
  assign sum_part = core_map_i[core_q];
  assign sum_member = int'(sum_part) < NP;

  // Combine the held flags of each core and its domain
  for (genvar c = 0; c < NC; c++) begin : g_core_snap
    assign core_snap[c] = dom_snap_q[c/CPD] || guard_snap_q[c];
  end

  // Share one multiplier between both gains
  assign gain = (step_q == StepMulP) ? glob_i.kp : glob_i.ki;
  assign product = prod_t'($signed({1'b0, gain})) * prod_t'(err_q);
  assign shifted = prod_q >>> glob_i.gain_shift;

  // Integrate and check windup
  assign integ_sum = loop_t'(integ_q[part_q]) + step_i_q;
  assign wind_sum = prop_q + loop_t'(integ_cand_q);
  assign wound = (wind_sum > loop_t'(OutOne)) && (err_q > 0);

  // Hold only upward steps. A throttled partition that is over budget must
  // still wind its integrator down, or its ratio never falls.
  assign hold = (part_hold_q[part_q] || wound) && (err_q > 0);
  assign integ_new = !part_in_use ? '0 : hold ? integ_q[part_q] : integ_cand_q;

  // Map the output to a ratio
  assign span = (glob_i.ceil_ratio > glob_i.floor_ratio) ?
      glob_i.ceil_ratio - glob_i.floor_ratio : '0;
  assign map_step = ratio_t'((map_q + MapRound) >> (PiOutW - 1));

  // Sequence the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PiIdle;
      step_q  <= StepError;
      core_q  <= '0;
      part_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= 1'b0;
      case (state_q)
        PiIdle: begin
          core_q <= '0;
          part_q <= '0;
          step_q <= StepError;
          if (alloc_done_i) begin
            state_q <= PiSum;
          end else if (tick_i.period && !glob_i.cap_en) begin
            state_q <= PiCeil;
          end
        end
        PiSum: begin
          core_q <= core_q + 1'b1;
          if (last_core) begin
            state_q <= PiLoop;
          end
        end
        PiLoop: begin
          if (step_q == StepRatio) begin
            step_q <= StepError;
            part_q <= part_q + 1'b1;
            if (last_part) begin
              state_q <= PiForm;
            end
          end else begin
            step_q <= step_e'(StepW'(step_q) + StepW'(1'b1));
          end
        end
        PiForm, PiCeil: begin
          valid_q <= 1'b1;
          state_q <= PiDone;
        end
        PiDone: begin
          state_q <= PiIdle;
        end
        default: begin
          state_q <= PiIdle;
        end
      endcase
    end
  end

  // Sum the granted budgets and holds per partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      part_hold_q <= '0;
    end else if (state_q == PiIdle && alloc_done_i) begin
      grant_q <= '0;
      part_hold_q <= '0;
    end else if (state_q == PiSum && sum_member) begin
      grant_q[sum_part] <= grant_q[sum_part] + grant_t'(core_budget_i[core_q]);
      if (core_snap[core_q]) begin
        part_hold_q[sum_part] <= 1'b1;
      end
    end
  end

  // Run the loop datapath
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      prod_q <= '0;
      prop_q <= '0;
      step_i_q <= '0;
      integ_cand_q <= '0;
      integ_new_q <= '0;
      out_q <= '0;
      map_q <= '0;
    end else if (state_q == PiLoop) begin
      case (step_q)
        StepError: err_q <= err_t'(grant_q[part_q]) - err_t'(part_avg_i[part_q]);
        StepMulP, StepMulI: prod_q <= product;
        StepSatP: prop_q <= sat_term(shifted);
        StepSatI: step_i_q <= sat_term(shifted);
        StepInteg: integ_cand_q <= clamp_unit(integ_sum);
        StepHold: integ_new_q <= integ_new;
        StepOut: out_q <= part_in_use ? clamp_unit(prop_q + loop_t'(integ_new_q)) : '0;
        StepMulMap: map_q <= MapW'(out_q) * MapW'(span);
        StepRatio: ;
        default: ;
      endcase
    end
  end

  // Keep the integrators and staged ratios
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      stage_q <= '{default: BootRatio};
    end else if (state_q == PiCeil) begin
      integ_q <= '0;
    end else if (state_q == PiLoop) begin
      if (step_q == StepHold) begin
        integ_q[part_q] <= integ_new;
      end
      if (step_q == StepRatio) begin
        stage_q[part_q] <= part_in_use ? glob_i.floor_ratio + map_step : glob_i.floor_ratio;
      end
    end
  end

  // Form the core and domain requests
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      if (part_count_t'(core_map_i[c]) < glob_i.parts_in_use) begin
        core_req[c] = stage_q[core_map_i[c]];
      end else begin
        core_req[c] = glob_i.floor_ratio;
      end
    end
    for (int unsigned d = 0; d < ND; d++) begin
      dom_req[d] = core_req[d*CPD];
      for (int unsigned k = 1; k < CPD; k++) begin
        if (core_req[d*CPD+k] > dom_req[d]) begin
          dom_req[d] = core_req[d*CPD+k];
        end
      end
    end
  end

  // Publish all ratios in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_ratio_q  <= '{default: BootRatio};
      part_ratio_q <= '{default: BootRatio};
    end else if (state_q == PiForm) begin
      dom_ratio_q  <= dom_req;
      part_ratio_q <= stage_q;
    end else if (state_q == PiCeil) begin
      dom_ratio_q  <= '{default: glob_i.ceil_ratio};
      part_ratio_q <= '{default: glob_i.ceil_ratio};
    end
  end

  // Collect the hold flags over the period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_acc_q <= '0;
      dom_snap_q <= '0;
      guard_acc_q <= '0;
      guard_snap_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NC; c++) begin
        if (tick_i.period) begin
          guard_snap_q[c] <= guard_acc_q[c] || (guard_q[c] != DispFull);
          guard_acc_q[c]  <= 1'b0;
        end else if (guard_q[c] != DispFull) begin
          guard_acc_q[c] <= 1'b1;
        end
      end
      if (tick_i.period) begin
        dom_snap_q <= dom_acc_q | dom_held_i | peak_thr_i;
        dom_acc_q  <= '0;
      end else begin
        dom_acc_q <= dom_acc_q | dom_held_i | peak_thr_i;
      end
    end
  end

  // Step the budget guard at each window
  for (genvar c = 0; c < NC; c++) begin : g_guard
    logic [PwrCoreW:0] limit;
    logic over;
    logic under;

    assign limit = {1'b0, core_budget_i[c]} + {1'b0, glob_i.guard_margin};
    assign over  = {1'b0, core_est_i[c]} > limit;
    assign under = core_est_i[c] < core_budget_i[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        guard_q[c] <= DispFull;
      end else if (!glob_i.guard_en) begin
        guard_q[c] <= DispFull;
      end else if (tick_i.window) begin
        if (over && guard_q[c] > GuardMin) begin
          guard_q[c] <= guard_q[c] - 1'b1;
        end else if (!over && under && guard_q[c] < DispFull) begin
          guard_q[c] <= guard_q[c] + 1'b1;
        end
      end
    end
  end

  assign busy_o = state_q != PiIdle;
  assign ratio_valid_o = valid_q;
  assign dom_ratio_o = dom_ratio_q;
  assign part_ratio_o = part_ratio_q;
  assign guard_cap_o = guard_q;

  // Assertions
`ifndef SYNTHESIS
  a_done_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_done_i |-> state_q == PiIdle)
  else $error("kpc_pi: allocation done while an update is running");

  a_valid_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ratio_valid_o |=> !ratio_valid_o)
  else $error("kpc_pi: ratio_valid_o longer than one cycle");

  a_valid_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ratio_valid_o |-> busy_o)
  else $error("kpc_pi: ratio_valid_o outside an update");

  a_ratios_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ratio_valid_o |-> dom_ratio_o == $past(
      dom_ratio_o
  ) && part_ratio_o == $past(
      part_ratio_o
  ))
  else $error("kpc_pi: ratios changed without ratio_valid_o");

  a_guard_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_q[0] >= GuardMin)
  else $error("kpc_pi: guard cap below its minimum");

  for (genvar p = 0; p < NP; p++) begin : g_assert_part
    a_integ_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) integ_q[p] <= OutOne)
    else $error("kpc_pi: integrator of partition %0d out of range", p);
  end

  for (genvar d = 0; d < ND; d++) begin : g_assert_dom
    a_dom_ratio_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ratio_valid_o && $past(
        state_q == PiForm
    ) |-> dom_ratio_o[d] >= glob_i.floor_ratio &&
        (dom_ratio_o[d] <= glob_i.ceil_ratio || dom_ratio_o[d] == glob_i.floor_ratio))
    else $error("kpc_pi: domain %0d ratio outside the map range", d);
  end
`endif

endmodule
