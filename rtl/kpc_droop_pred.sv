// Droop prediction

module kpc_droop_pred
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  glob_regs_t                      glob_i,
    input  dom_regs_t  [Cfg.NumDomains-1:0] dom_i,
    input  dom_state_t [Cfg.NumDomains-1:0] dom_state_i,
    input  disp_t      [  Cfg.NumCores-1:0] slots_i,
    input  disp_t      [  Cfg.NumCores-1:0] dispatch_i,
    input  level_t     [  Cfg.NumCores-1:0] stretch_i,
    output disp_t      [Cfg.NumDomains-1:0] pred_lim_o,
    output level_t     [Cfg.NumDomains-1:0] pred_level_o,
    output logic       [Cfg.NumDomains-1:0] pred_evt_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam disp_t DispatchReset = disp_t'(Cfg.DispatchReset);

  // Accumulator and rise formats
  localparam int unsigned ShiftedW = PredFastAccW + PredSlowMax;
  localparam int unsigned SumW = PredRiseW + $clog2(CPD);
  localparam int unsigned ThrFracW = 4;  // pred_thr in 1/16 slot
  localparam int unsigned ScaledW = SumW + ThrFracW;
  localparam int unsigned CmpW = (ScaledW > PredThrW + 1) ? ScaledW : PredThrW + 1;

  typedef logic [PredFastAccW-1:0] fast_acc_t;
  typedef logic [PredSlowAccW-1:0] slow_acc_t;
  typedef logic signed [PredRiseW-1:0] rise_t;
  typedef logic signed [SumW-1:0] dom_rise_t;
  typedef logic signed [CmpW-1:0] cmp_t;

  localparam slow_acc_t SlowMax = '1;

  // Take the whole slots of an accumulator, clipped at 15
  function automatic disp_t whole_slots(slow_acc_t value, shift_t shift);
    slow_acc_t whole;
    whole = value >> shift;
    return (whole > slow_acc_t'(DispFull)) ? DispFull : disp_t'(whole);
  endfunction

  shift_t fast_shift;
  shift_t slow_shift;
  shift_t gap_shift;

  assign fast_shift = shift_t'(glob_i.pred_fast_shift);
  assign slow_shift = shift_t'(glob_i.pred_slow_shift);
  assign gap_shift  = slow_shift - fast_shift;

  // Input register and pin history
  disp_t      [NC-1:0] slots_q;
  disp_t      [NC-1:0] dispatch_q;
  level_t     [NC-1:0] stretch_q;
  ratio_t     [ND-1:0] ratio_q;

  // Release mask and averages per core
  logic       [NC-1:0] mask_start;
  pred_mask_t [NC-1:0] mask_q;
  pred_mask_t [NC-1:0] mask_d;
  logic       [NC-1:0] masked;
  fast_acc_t  [NC-1:0] fast_q;
  fast_acc_t  [NC-1:0] fast_d;
  slow_acc_t  [NC-1:0] slow_q;
  slow_acc_t  [NC-1:0] slow_d;
  rise_t      [NC-1:0] rise;

  // Start a mask on a release seen at the pins, else count down
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic limit_rose;
      logic limit_used;
      limit_rose = dispatch_i[c] > dispatch_q[c];
      limit_used = slots_q[c] == dispatch_q[c];
      mask_start[c] = (limit_rose && limit_used) || (stretch_i[c] < stretch_q[c]) ||
          (dom_state_i[c/CPD].ratio > ratio_q[c/CPD]);
      masked[c] = (mask_q[c] != '0);
      mask_d[c] = mask_start[c] ? glob_i.pred_mask : masked[c] ? mask_q[c] - 1'b1 : '0;
    end
  end

  // Update the fast and slow accumulators
  // The sums need no carry bit. With a legal shift an accumulator below its bound stays below it,
  // and one above its bound falls, so neither can pass its width.
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic [ShiftedW-1:0] fast_load;
      fast_d[c] = fast_q[c] - (fast_q[c] >> fast_shift) + fast_acc_t'(slots_q[c]);
      fast_load = ShiftedW'(fast_d[c]) << gap_shift;
      if (!masked[c]) begin
        slow_d[c] = slow_q[c] - (slow_q[c] >> slow_shift) + slow_acc_t'(slots_q[c]);
      end else if (fast_load > ShiftedW'(SlowMax)) begin
        slow_d[c] = SlowMax;
      end else begin
        slow_d[c] = slow_acc_t'(fast_load);
      end
    end
  end

  // Subtract the whole slots of the two averages
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      disp_t fast_avg;
      disp_t slow_avg;
      fast_avg = whole_slots(slow_acc_t'(fast_q[c]), fast_shift);
      slow_avg = whole_slots(slow_q[c], slow_shift);
      rise[c]  = $signed({1'b0, fast_avg}) - $signed({1'b0, slow_avg});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q    <= '0;
      dispatch_q <= '{default: DispatchReset};
      stretch_q  <= '0;
      ratio_q    <= '0;
      mask_q     <= '0;
      fast_q     <= '0;
      slow_q     <= '0;
    end else begin
      slots_q    <= slots_i;
      dispatch_q <= dispatch_i;
      stretch_q  <= stretch_i;
      for (int unsigned d = 0; d < ND; d++) begin
        ratio_q[d] <= dom_state_i[d].ratio;
      end
      mask_q <= mask_d;
      fast_q <= fast_d;
      slow_q <= slow_d;
    end
  end

  // Domain rise
  dom_rise_t [ND-1:0] dom_rise_d;
  dom_rise_t [ND-1:0] dom_rise_q;

  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      dom_rise_d[d] = '0;
      for (int unsigned k = 0; k < CPD; k++) begin
        dom_rise_d[d] = dom_rise_d[d] + SumW'($signed(rise[d*CPD+k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_rise_q <= '0;
    end else begin
      dom_rise_q <= dom_rise_d;
    end
  end

  // Prediction level and hold count per domain
  level_t [ND-1:0] level_q;
  level_t [ND-1:0] level_d;
  time_t  [ND-1:0] hold_q;
  time_t  [ND-1:0] hold_d;
  logic   [ND-1:0] over;
  logic   [ND-1:0] expire;
  logic   [ND-1:0] evt_q;

  for (genvar d = 0; d < ND; d++) begin : g_dom
    cmp_t   rise_ext;
    cmp_t   thr_ext;
    level_t entry;

    assign entry    = dom_i[d].pred_entry;
    assign rise_ext = cmp_t'($signed(dom_rise_q[d])) <<< ThrFracW;
    assign thr_ext  = cmp_t'(dom_i[d].pred_thr);
    assign over[d]  = glob_i.pred_en && (entry != '0) && (rise_ext > thr_ext);
    assign expire[d] = ({1'b0, hold_q[d]} + 1'b1) >= {1'b0, dom_i[d].pred_hold};

    // Rise to the entry level, release one level per hold time
    always_comb begin
      level_d[d] = level_q[d];
      hold_d[d]  = '0;
      if (over[d]) begin
        level_d[d] = (entry > level_q[d]) ? entry : level_q[d];
      end else if (level_q[d] == '0) begin
        level_d[d] = '0;
      end else if (expire[d]) begin
        level_d[d] = level_q[d] - 1'b1;
      end else begin
        hold_d[d] = hold_q[d] + 1'b1;
      end
    end

    // Look up the prediction dispatch limit
    assign pred_lim_o[d] = (level_q[d] == '0) ? DispFull : glob_i.pred_disp[level_q[d]-1'b1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      hold_q  <= '0;
      evt_q   <= '0;
    end else begin
      level_q <= level_d;
      hold_q  <= hold_d;
      for (int unsigned d = 0; d < ND; d++) begin
        evt_q[d] <= (level_q[d] == '0) && (level_d[d] != '0);
      end
    end
  end

  assign pred_level_o = level_q;
  assign pred_evt_o   = evt_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NC == ND * CPD)
    else $error("kpc_droop_pred: cores must fill the domains");
  end

  logic shift_legal;
  assign shift_legal = (glob_i.pred_fast_shift <= pred_fast_t'(PredFastMax)) &&
      (glob_i.pred_slow_shift <= pred_slow_t'(PredSlowMax)) &&
      (glob_i.pred_slow_shift > pred_slow_t'(glob_i.pred_fast_shift));

  // Check the cores as bit vectors, one bit per core, to keep the simulation model small
  localparam logic [ShiftedW-1:0] AvgBase = ShiftedW'(1) << DispW;

  logic [ShiftedW-1:0] fast_bound;
  logic [ShiftedW-1:0] slow_bound;
  logic [NC-1:0] fast_held;
  logic [NC-1:0] slow_held;
  logic [NC-1:0] rise_zero;

  assign fast_bound = AvgBase << fast_shift;
  assign slow_bound = AvgBase << slow_shift;

  // Below its bound an accumulator stays below it, above it falls
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic fast_inside;
      logic slow_inside;
      logic load_inside;
      fast_inside  = ShiftedW'(fast_q[c]) < fast_bound;
      slow_inside  = ShiftedW'(slow_q[c]) < slow_bound;
      load_inside  = ShiftedW'(fast_d[c]) < fast_bound;
      fast_held[c] = fast_inside ? (ShiftedW'(fast_d[c]) < fast_bound) : (fast_d[c] < fast_q[c]);
      if (masked[c]) begin
        slow_held[c] = !load_inside || (ShiftedW'(slow_d[c]) < slow_bound);
      end else begin
        slow_held[c] = slow_inside ? (ShiftedW'(slow_d[c]) < slow_bound) : (slow_d[c] < slow_q[c]);
      end
      rise_zero[c] = (rise[c] == '0);
    end
  end

  // Load M on a start, else count down to 0
  function automatic logic [NC-1:0] mask_stepped(pred_mask_t [NC-1:0] now,
                                                 pred_mask_t [NC-1:0] last, logic [NC-1:0] started,
                                                 pred_mask_t length);
    logic [NC-1:0] ok;
    for (int unsigned c = 0; c < NC; c++) begin
      if (started[c]) begin
        ok[c] = (now[c] == length);
      end else if (last[c] != '0) begin
        ok[c] = (now[c] == last[c] - 1'b1);
      end else begin
        ok[c] = (now[c] == '0);
      end
    end
    return ok;
  endfunction

  a_fast_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_legal |-> (&fast_held))
  else $error("kpc_droop_pred: fast accumulator out of its bound, cores %b", ~fast_held);

  a_slow_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_legal |-> (&slow_held))
  else $error("kpc_droop_pred: slow accumulator out of its bound, cores %b", ~slow_held);

  a_masked_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_legal ##1 shift_legal && $stable(
      glob_i.pred_fast_shift
  ) && $stable(
      glob_i.pred_slow_shift
  ) |-> (&(rise_zero | ~$past(
      masked
  ))))
  else $error("kpc_droop_pred: rise after a masked update, cores %b", ~rise_zero);

  a_mask_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (&mask_stepped(
      mask_q, $past(mask_q), $past(mask_start), $past(glob_i.pred_mask)
  )))
  else $error("kpc_droop_pred: mask count neither loaded nor stepped down by one");

  for (genvar d = 0; d < ND; d++) begin : g_assert_dom
    a_rise_to_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[d] > level_q[d]) |-> over[d] && (level_d[d] == dom_i[d].pred_entry))
    else $error("kpc_droop_pred: domain %0d rose past its entry level", d);

    a_fall_by_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[d] < level_q[d]) |-> (level_d[d] == level_q[d] - 1'b1))
    else $error("kpc_droop_pred: domain %0d skipped a level", d);

    a_fall_on_expiry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_d[d] < level_q[d]) |-> !over[d] && expire[d])
    else $error("kpc_droop_pred: domain %0d released before its hold time", d);

    a_hold_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) over[d] |=> (hold_q[d] == '0))
    else $error("kpc_droop_pred: domain %0d hold count not restarted", d);

    a_idle_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (level_q[d] == '0) |-> (hold_q[d] == '0))
    else $error("kpc_droop_pred: domain %0d counts a hold at level 0", d);

    a_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pred_evt_o[d] |-> (level_q[d] != '0) && ($past(
        level_q[d]
    ) == '0))
    else $error("kpc_droop_pred: domain %0d event without a level leaving 0", d);

    a_event_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (level_q[d] == '0) && (level_d[d] != '0) |=> pred_evt_o[d])
    else $error("kpc_droop_pred: domain %0d level left 0 without an event", d);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
