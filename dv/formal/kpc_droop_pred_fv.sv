// Droop prediction proof harness

module kpc_droop_pred_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumCore = 4,
    parameter int unsigned HoldMax = 7
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   pred_en_i,
    input pred_fast_t                             fast_shift_i,
    input pred_slow_t                             slow_shift_i,
    input pred_mask_t                             mask_i,
    input logic       [PredLevels-1:0][DispW-1:0] pred_disp_i,
    input pred_thr_t                              thr_i,
    input level_t                                 entry_i,
    input time_t                                  hold_i,
    input ratio_t                                 ratio_i,
    input disp_t      [   NumCore-1:0]            slots_i,
    input disp_t      [   NumCore-1:0]            dispatch_i,
    input level_t     [   NumCore-1:0]            stretch_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore);
  localparam int unsigned HeldW = 4;
  localparam logic [HeldW-1:0] HeldMax = '1;

  // Lowest threshold that a domain rise of 15 slots per core cannot pass
  localparam int unsigned ThrOutOfReach = 16 * 15 * NumCore;

  glob_regs_t       glob;
  dom_regs_t  [0:0] dom;
  dom_state_t [0:0] dom_state;
  disp_t            pred_lim;
  level_t           pred_level;
  logic             pred_evt;

  // Build the register views, unread fields at zero
  always_comb begin
    glob = '0;
    glob.pred_en = pred_en_i;
    glob.pred_fast_shift = fast_shift_i;
    glob.pred_slow_shift = slow_shift_i;
    glob.pred_mask = mask_i;
    glob.pred_disp = pred_disp_i;
    dom = '0;
    dom[0].pred_thr = thr_i;
    dom[0].pred_entry = entry_i;
    dom[0].pred_hold = hold_i;
    dom_state = '0;
    dom_state[0].ratio = ratio_i;
  end

  kpc_droop_pred #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .glob_i      (glob),
      .dom_i       (dom),
      .dom_state_i (dom_state),
      .slots_i     (slots_i),
      .dispatch_i  (dispatch_i),
      .stretch_i   (stretch_i),
      .pred_lim_o  (pred_lim),
      .pred_level_o(pred_level),
      .pred_evt_o  (pred_evt)
  );

  // Track the previous cycle and how long the level has held
  logic                  first_q = 1'b1;
  logic                  rst_n_q;
  level_t                level_q;
  level_t                entry_q;
  pred_thr_t             thr_q;
  logic                  en_q;
  time_t                 hold_q;
  logic      [HeldW-1:0] held_q;
  logic                  quiet_q;
  logic                  dropped_q;
  logic                  quiet;

  // Never over while disabled or at entry level 0
  assign quiet = !pred_en_i || (entry_i == '0);

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    rst_n_q <= rst_ni;
    level_q <= pred_level;
    entry_q <= entry_i;
    thr_q   <= thr_i;
    en_q    <= pred_en_i;
    hold_q  <= hold_i;
    if (!rst_ni) begin
      held_q    <= '0;
      quiet_q   <= 1'b0;
      dropped_q <= 1'b0;
    end else if (!first_q && rst_n_q && pred_level != level_q) begin
      held_q    <= HeldW'(1);
      quiet_q   <= quiet;
      dropped_q <= dropped_q || (pred_level < level_q);
    end else begin
      quiet_q <= quiet_q && quiet;
      if (held_q != HeldMax) begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  // Hold time of the cycle before, 0 acting as 1
  logic [HeldW-1:0] hold_min;
  assign hold_min = (hold_q == '0) ? HeldW'(1) : hold_q[HeldW-1:0];

  // Constrain reset, and for the level checks a small hold time held from reset on
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
`ifndef KPC_FV_RULES
    assume (hold_i <= time_t'(HoldMax));
    if (!first_q) begin
      assume (hold_i == hold_q);
    end
`endif
  end

`ifndef KPC_FV_RULES
  // Check the level, the limit and the event
  always_comb begin
    if (!rst_ni) begin
      a_reset_quiet : assert (pred_level == '0 && !pred_evt && pred_lim == DispFull);
    end

    if (rst_ni) begin
      a_limit : assert (pred_lim == ((pred_level == '0) ? DispFull : pred_disp_i[pred_level-2'd1]));
    end

    if (!first_q && rst_n_q && rst_ni) begin
      // Rise only to the entry level, and only while enabled
      if (pred_level > level_q) begin
        a_rise_to_entry : assert (pred_level == entry_q);
        a_rise_enabled : assert (en_q);
        a_rise_reach : assert (32'(thr_q) < ThrOutOfReach);
      end
      a_rise_bound : assert (pred_level <= ((entry_q > level_q) ? entry_q : level_q));

      // Fall by one level, after the level has held for the hold time
      if (pred_level < level_q) begin
        a_fall_by_one : assert (pred_level == level_q - 2'd1);
        a_fall_spacing : assert (held_q >= hold_min);
      end

      // Fall exactly one hold time after a level change with no cycle over since
      if (level_q != '0 && quiet_q && held_q == hold_min) begin
        a_fall_on_time : assert (pred_level == level_q - 2'd1);
      end

      a_event : assert (pred_evt == (pred_level != '0 && level_q == '0));
    end
  end
`endif

  // Name the signals that the rules model reads
  logic                 clk;
  logic                 rst_n;
  disp_t  [NumCore-1:0] slots;
  disp_t  [NumCore-1:0] dispatch;
  level_t [NumCore-1:0] stretch;
  level_t               level;

  assign clk      = clk_i;
  assign rst_n    = rst_ni;
  assign slots    = slots_i;
  assign dispatch = dispatch_i;
  assign stretch  = stretch_i;
  assign level    = pred_level;

  `include "kpc_droop_pred_rules.svh"

`ifdef KPC_FV_RULES
  // Check the averages, masks, rise and level against the rules
  always_comb begin
    if (first_q || !rst_ni || !rst_n_q) begin
      a_reset_state :
      assert (fast == '0 && slow == '0 && mask == '0 && dom_rise == '0 && hold_count == '0);
    end

    if (!first_q && rst_ni) begin
      a_input_register :
      assert (slots_reg == slots_q && dispatch_reg == dispatch_q &&
                                 stretch_reg == stretch_q && ratio_reg == ratio_q);
    end

    if (!first_q && rst_n_q && rst_ni) begin
      a_mask_step : assert (mask == mask_next_q);
      a_dom_rise : assert (dom_rise == rise_next_q);
      a_level_step : assert (pred_level == level_next_q);
      a_count_step : assert (hold_count == count_next_q);

      if (legal_q) begin
        a_fast_step : assert (fast == fast_next_q);
        a_slow_step : assert (slow == slow_next_q);
      end
    end
  end

  for (genvar c = 0; c < NumCore; c++) begin : g_core
    always_comb begin
      if (!first_q && rst_n_q && rst_ni && legal_q) begin
        // Settle on the input register exactly, from either side, and stay there
        if (fast_low_q[c]) begin
          a_fast_up : assert (fast[c] > fast_q[c] && fast[c] <= fast_rest_q[c]);
        end else if (fast_high_q[c]) begin
          a_fast_down : assert (fast[c] < fast_q[c] && fast[c] >= fast_rest_q[c]);
        end else begin
          a_fast_rest : assert (fast[c] == fast_q[c]);
        end
        if (!masked_q[c]) begin
          if (slow_low_q[c]) begin
            a_slow_up : assert (slow[c] > slow_q[c] && slow[c] <= slow_rest_q[c]);
          end else if (slow_high_q[c]) begin
            a_slow_down : assert (slow[c] < slow_q[c] && slow[c] >= slow_rest_q[c]);
          end else begin
            a_slow_rest : assert (slow[c] == slow_q[c]);
          end
        end

        // Stay below the bound, or fall towards it
        if (fast_q[c] < fast_bound_q) begin
          a_fast_bound : assert (fast[c] < fast_bound_q);
        end else begin
          a_fast_above : assert (fast[c] < fast_q[c]);
        end
        if (masked_q[c]) begin
          a_slow_load_bound : assert (fast[c] >= fast_bound_q || slow[c] < slow_bound_q);
        end else if (slow_q[c] < slow_bound_q) begin
          a_slow_bound : assert (slow[c] < slow_bound_q);
        end else begin
          a_slow_above : assert (slow[c] < slow_q[c]);
        end

        // A masked update leaves no rise while the shifts hold
        if (masked_q[c] && same_shifts) begin
          a_masked_rise : assert (core_rise[c] == '0);
        end
      end
    end
  end
`endif

  // Reach the entry level, a rise at the highest threshold in reach, a paced release, a release
  // while disabled and one on time
  always_comb begin
    if (!first_q && rst_n_q && rst_ni) begin
      c_rise_to_three : cover (pred_level == 2'd3 && level_q == '0);
      c_step_up : cover (pred_level == 2'd3 && level_q == 2'd1);
      c_rise_top : cover (pred_level > level_q && 32'(thr_q) == ThrOutOfReach - 1);
      c_spaced_drop : cover (pred_level == 2'd1 && level_q == 2'd2 && dropped_q && hold_i == 16'd3);
      c_release_disabled : cover (pred_level < level_q && !en_q && hold_i == 16'd2);
      c_release_on_time :
      cover (level_q == 2'd3 && pred_level == 2'd2 && quiet_q && held_q == hold_min &&
             hold_i == 16'd4);
    end
  end

  // Reach a settle from above, accumulators above a lowered bound, a masked load and a saturated
  // one
  always_comb begin
    if (!first_q && rst_n_q && rst_ni && legal_q) begin
      c_fast_settle_down :
      cover (fast_high_q[0] && (fast[0] >> fast_shift_q) == (fast_rest_q[0] >> fast_shift_q));
      c_fast_above : cover (fast_q[0] >= fast_bound_q);
      c_slow_above : cover (!masked_q[0] && slow_q[0] >= slow_bound_q);
      c_masked_load : cover (masked_q[0] && slow[0] != '0 && slow[0] != slow_q[0]);
      c_masked_full : cover (masked_q[0] && slow[0] == SlowSat);
    end
  end

endmodule
