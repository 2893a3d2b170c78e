// Droop prediction properties in simulation

module tb_kpc_droop_pred_sva;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int unsigned NumCore = 4;
  localparam int unsigned NumSegments = 40;
  localparam int unsigned SegmentCycles = 5000;
  localparam int unsigned HeldW = 16;
  localparam int unsigned ThrOutOfReach = 16 * 15 * NumCore;
  localparam int unsigned FastSettlesMin = 10000;
  localparam int unsigned SlowSettlesMin = 1000;
  localparam int unsigned MaskedUpdatesMin = 100000;
  localparam int unsigned AboveBoundMin = 1000;

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  glob_regs_t               glob = '0;
  dom_regs_t  [        0:0] dom = '0;
  dom_state_t [        0:0] dom_state = '0;
  disp_t      [NumCore-1:0] slots = '0;
  disp_t      [NumCore-1:0] dispatch = '{default: DispFull};
  level_t     [NumCore-1:0] stretch = '0;
  disp_t      [        0:0] pred_lim;
  level_t     [        0:0] pred_level;
  logic       [        0:0] pred_evt;

  always #5 clk = ~clk;

  kpc_droop_pred #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .glob_i      (glob),
      .dom_i       (dom),
      .dom_state_i (dom_state),
      .slots_i     (slots),
      .dispatch_i  (dispatch),
      .stretch_i   (stretch),
      .pred_lim_o  (pred_lim),
      .pred_level_o(pred_level),
      .pred_evt_o  (pred_evt)
  );

  // Track the previous cycle and how long the level has held
  level_t                level_q = '0;
  level_t                entry_q = '0;
  pred_thr_t             thr_q = '0;
  logic                  en_q = 1'b0;
  logic                  rst_n_q = 1'b0;
  logic      [HeldW-1:0] held_q = '0;
  logic                  quiet_q = 1'b0;
  logic                  quiet;
  logic      [HeldW-1:0] hold_min;
  level_t                level;

  assign level    = pred_level[0];
  assign quiet    = !glob.pred_en || (dom[0].pred_entry == '0);
  assign hold_min = (dom[0].pred_hold == '0) ? HeldW'(1) : dom[0].pred_hold;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    level_q <= level;
    entry_q <= dom[0].pred_entry;
    thr_q   <= dom[0].pred_thr;
    en_q    <= glob.pred_en;
    if (!rst_n) begin
      held_q  <= '0;
      quiet_q <= 1'b0;
    end else if (rst_n_q && level != level_q) begin
      held_q  <= HeldW'(1);
      quiet_q <= quiet;
    end else begin
      quiet_q <= quiet_q && quiet;
      if (held_q != '1) held_q <= held_q + 1'b1;
    end
  end

  // Properties, the same as the proof
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> level == '0 && !pred_evt[0] && pred_lim[0] == DispFull);

  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pred_lim[0] == ((level == '0) ? DispFull : glob.pred_disp[level-2'd1]));

  a_rise_to_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 level > level_q |-> level == entry_q && en_q);

  a_rise_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 level > level_q |-> 32'(thr_q) < ThrOutOfReach);

  a_rise_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 1'b1 |-> level <= ((entry_q > level_q) ? entry_q : level_q));

  a_fall_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 level < level_q |-> level == level_q - 2'd1);

  a_fall_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 level < level_q |-> held_q >= hold_min);

  a_fall_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 (level_q != '0 && quiet_q && held_q == hold_min) |-> level == level_q - 2'd1);

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n ##1 1'b1 |-> pred_evt[0] == (level != '0 && level_q == '0));

  // Read the state of the unit that the specification names
  localparam int unsigned WideW = 20;
  localparam int unsigned SumW = 8;
  localparam logic [WideW-1:0] SlowSat = WideW'((1 << PredSlowAccW) - 1);

  typedef logic [WideW-1:0] wide_t;
  typedef logic signed [SumW-1:0] sum_t;

  wide_t      [NumCore-1:0] fast;
  wide_t      [NumCore-1:0] slow;
  pred_mask_t [NumCore-1:0] mask;
  sum_t                     dom_rise;
  time_t                    hold_count;
  disp_t      [NumCore-1:0] slots_reg;
  disp_t      [NumCore-1:0] dispatch_reg;
  level_t     [NumCore-1:0] stretch_reg;
  ratio_t                   ratio_reg;

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      fast[c] = WideW'(u_dut.fast_q[c]);
      slow[c] = WideW'(u_dut.slow_q[c]);
      mask[c] = u_dut.mask_q[c];
    end
    dom_rise     = SumW'($signed(u_dut.dom_rise_q[0]));
    hold_count   = u_dut.hold_q[0];
    slots_reg    = u_dut.slots_q;
    dispatch_reg = u_dut.dispatch_q;
    stretch_reg  = u_dut.stretch_q;
    ratio_reg    = u_dut.ratio_q[0];
  end

  // Keep the input register and pin history of the specification
  disp_t  [NumCore-1:0] slots_q = '0;
  disp_t  [NumCore-1:0] dispatch_q = '{default: DispFull};
  level_t [NumCore-1:0] stretch_q = '0;
  ratio_t               ratio_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_q    <= '0;
      dispatch_q <= '{default: DispFull};
      stretch_q  <= '0;
      ratio_q    <= '0;
    end else begin
      slots_q    <= slots;
      dispatch_q <= dispatch;
      stretch_q  <= stretch;
      ratio_q    <= dom_state[0].ratio;
    end
  end

  // Compute the next state by the rules of the specification
  pred_fast_t               fast_shift;
  pred_slow_t               slow_shift;
  logic                     shift_legal;
  wide_t                    fast_bound;
  wide_t                    slow_bound;
  logic       [NumCore-1:0] start;
  logic       [NumCore-1:0] masked;
  pred_mask_t [NumCore-1:0] mask_next;
  wide_t      [NumCore-1:0] fast_next;
  wide_t      [NumCore-1:0] slow_next;
  wide_t      [NumCore-1:0] fast_rest;
  wide_t      [NumCore-1:0] slow_rest;
  sum_t       [NumCore-1:0] core_rise;
  sum_t                     rise_next;
  logic                     over;
  level_t                   level_next;
  time_t                    count_next;

  assign fast_shift = glob.pred_fast_shift;
  assign slow_shift = glob.pred_slow_shift;
  assign shift_legal = (fast_shift <= pred_fast_t'(PredFastMax)) &&
      (slow_shift <= pred_slow_t'(PredSlowMax)) && (slow_shift > pred_slow_t'(fast_shift));
  assign fast_bound = WideW'(16) << fast_shift;
  assign slow_bound = WideW'(16) << slow_shift;

  always_comb begin
    rise_next = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      wide_t fast_whole;
      wide_t slow_whole;
      wide_t fast_load;

      // Mask start and count
      start[c] = ((dispatch[c] > dispatch_reg[c]) && (slots_reg[c] == dispatch_reg[c])) ||
          (stretch[c] < stretch_reg[c]) || (dom_state[0].ratio > ratio_reg);
      masked[c] = (mask[c] != '0);
      mask_next[c] = start[c] ? glob.pred_mask : masked[c] ? mask[c] - 1'b1 : '0;

      // Averages, the masked one loaded from the fast one
      fast_next[c] = fast[c] + WideW'(slots_reg[c]) - (fast[c] >> fast_shift);
      fast_load = fast_next[c] << (slow_shift - pred_slow_t'(fast_shift));
      if (masked[c]) begin
        slow_next[c] = (fast_load > SlowSat) ? SlowSat : fast_load;
      end else begin
        slow_next[c] = slow[c] + WideW'(slots_reg[c]) - (slow[c] >> slow_shift);
      end
      fast_rest[c] = WideW'(slots_reg[c]) << fast_shift;
      slow_rest[c] = WideW'(slots_reg[c]) << slow_shift;

      // Whole slots clipped at 15
      fast_whole   = fast[c] >> fast_shift;
      slow_whole   = slow[c] >> slow_shift;
      if (fast_whole > WideW'(DispFull)) fast_whole = WideW'(DispFull);
      if (slow_whole > WideW'(DispFull)) slow_whole = WideW'(DispFull);
      core_rise[c] = sum_t'(fast_whole) - sum_t'(slow_whole);
      rise_next    = rise_next + core_rise[c];
    end

    // Threshold compare and the level table, a hold time of 0 acting as 1
    over = glob.pred_en && (dom[0].pred_entry != '0) &&
        (int'(dom_rise) * 16 > int'(dom[0].pred_thr));
    level_next = level;
    count_next = '0;
    if (over) begin
      level_next = (dom[0].pred_entry > level) ? dom[0].pred_entry : level;
    end else if (level == '0) begin
      level_next = '0;
    end else if (32'(hold_count) + 1 >= ((dom[0].pred_hold == '0) ? 32'd1 : 32'(dom[0].pred_hold)))
    begin
      level_next = level - 2'd1;
    end else begin
      count_next = hold_count + 1'b1;
    end
  end

  // Hold the state, the rules and the shifts of the cycle before
  logic                     legal_q = 1'b0;
  logic                     same_shifts;
  pred_fast_t               fast_shift_q = '0;
  pred_slow_t               slow_shift_q = '0;
  wide_t      [NumCore-1:0] fast_q = '0;
  wide_t      [NumCore-1:0] slow_q = '0;
  wide_t      [NumCore-1:0] fast_rest_q = '0;
  wide_t      [NumCore-1:0] slow_rest_q = '0;
  logic       [NumCore-1:0] fast_low_q = '0;
  logic       [NumCore-1:0] fast_high_q = '0;
  logic       [NumCore-1:0] slow_low_q = '0;
  logic       [NumCore-1:0] slow_high_q = '0;
  wide_t                    fast_bound_q = '0;
  wide_t                    slow_bound_q = '0;
  logic       [NumCore-1:0] masked_q = '0;
  pred_mask_t [NumCore-1:0] mask_next_q = '0;
  wide_t      [NumCore-1:0] fast_next_q = '0;
  wide_t      [NumCore-1:0] slow_next_q = '0;
  sum_t                     rise_next_q = '0;
  level_t                   level_next_q = '0;
  time_t                    count_next_q = '0;

  always_ff @(posedge clk) begin
    legal_q      <= shift_legal;
    fast_shift_q <= fast_shift;
    slow_shift_q <= slow_shift;
    fast_bound_q <= fast_bound;
    slow_bound_q <= slow_bound;
    fast_q       <= fast;
    slow_q       <= slow;
    fast_rest_q  <= fast_rest;
    slow_rest_q  <= slow_rest;
    masked_q     <= masked;
    mask_next_q  <= mask_next;
    fast_next_q  <= fast_next;
    slow_next_q  <= slow_next;
    rise_next_q  <= rise_next;
    level_next_q <= level_next;
    count_next_q <= count_next;
    for (int unsigned c = 0; c < NumCore; c++) begin
      fast_low_q[c]  <= (fast[c] >> fast_shift) < WideW'(slots_reg[c]);
      fast_high_q[c] <= (fast[c] >> fast_shift) > WideW'(slots_reg[c]);
      slow_low_q[c]  <= (slow[c] >> slow_shift) < WideW'(slots_reg[c]);
      slow_high_q[c] <= (slow[c] >> slow_shift) > WideW'(slots_reg[c]);
    end
  end

  assign same_shifts = (fast_shift == fast_shift_q) && (slow_shift == slow_shift_q);

  // Rules of the averages, masks, rise and level, the same as the proof
  a_reset_state :
  assert property (@(posedge clk) !rst_n || !rst_n_q |->
      fast == '0 && slow == '0 && mask == '0 && dom_rise == '0 && hold_count == '0);

  a_input_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_reg == slots_q && dispatch_reg == dispatch_q && stretch_reg == stretch_q &&
      ratio_reg == ratio_q);

  a_mask_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> mask == mask_next_q);

  a_dom_rise :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> dom_rise == rise_next_q);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> level == level_next_q);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> hold_count == count_next_q);

  a_fast_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && legal_q |-> fast == fast_next_q);

  a_slow_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && legal_q |-> slow == slow_next_q);

  for (genvar c = 0; c < NumCore; c++) begin : g_core
    a_fast_up :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && legal_q && fast_low_q[c] |->
        fast[c] > fast_q[c] && fast[c] <= fast_rest_q[c]);

    a_fast_down :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && legal_q && fast_high_q[c] |->
        fast[c] < fast_q[c] && fast[c] >= fast_rest_q[c]);

    a_fast_rest :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !fast_low_q[c] && !fast_high_q[c] |-> fast[c] == fast_q[c]);

    a_slow_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !masked_q[c] && slow_low_q[c] |->
        slow[c] > slow_q[c] && slow[c] <= slow_rest_q[c]);

    a_slow_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !masked_q[c] && slow_high_q[c] |->
        slow[c] < slow_q[c] && slow[c] >= slow_rest_q[c]);

    a_slow_rest :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !masked_q[c] && !slow_low_q[c] && !slow_high_q[c] |->
        slow[c] == slow_q[c]);

    a_fast_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && fast_q[c] < fast_bound_q |-> fast[c] < fast_bound_q);

    a_fast_above :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && fast_q[c] >= fast_bound_q |-> fast[c] < fast_q[c]);

    a_slow_load_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && legal_q && masked_q[c] |->
        fast[c] >= fast_bound_q || slow[c] < slow_bound_q);

    a_slow_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !masked_q[c] && slow_q[c] < slow_bound_q |-> slow[c] < slow_bound_q);

    a_slow_above :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && !masked_q[c] && slow_q[c] >= slow_bound_q |-> slow[c] < slow_q[c]);

    a_masked_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && legal_q && masked_q[c] && same_shifts |-> core_rise[c] == '0);
  end

  // Count rises, drops and releases on time so that the run is known to exercise them
  int unsigned rises = 0;
  int unsigned drops = 0;
  int unsigned on_time = 0;
  int unsigned out_of_reach = 0;

  always @(posedge clk) begin
    if (rst_n && rst_n_q) begin
      if (glob.pred_en && dom[0].pred_entry != '0 && 32'(dom[0].pred_thr) >= ThrOutOfReach)
        out_of_reach++;
      if (level > level_q) rises++;
      if (level < level_q) drops++;
      if (level_q != '0 && quiet_q && held_q == hold_min) on_time++;
    end
  end

  // Count settles from either side, masked updates and accumulators above a lowered bound
  int unsigned fast_settles = 0;
  int unsigned slow_settles = 0;
  int unsigned masked_updates = 0;
  int unsigned above_bound = 0;

  always @(posedge clk) begin
    if (rst_n && rst_n_q && legal_q) begin
      for (int unsigned c = 0; c < NumCore; c++) begin
        if ((fast_low_q[c] || fast_high_q[c]) &&
            (fast[c] >> fast_shift_q) == (fast_rest_q[c] >> fast_shift_q))
          fast_settles++;
        if (!masked_q[c] && (slow_low_q[c] || slow_high_q[c]) &&
            (slow[c] >> slow_shift_q) == (slow_rest_q[c] >> slow_shift_q))
          slow_settles++;
        if (masked_q[c]) masked_updates++;
        if (fast_q[c] >= fast_bound_q || (!masked_q[c] && slow_q[c] >= slow_bound_q)) above_bound++;
      end
    end
  end

  // Draw a legal pair of shifts
  task automatic draw_shifts();
    int unsigned fast;
    fast = $urandom_range(PredFastMax);
    glob.pred_fast_shift <= pred_fast_t'(fast);
    glob.pred_slow_shift <= pred_slow_t'($urandom_range(PredSlowMax, fast + 1));
  endtask

  // Draw a low threshold, or one near the top of the range in one draw of ten
  function automatic pred_thr_t draw_thr();
    if ($urandom_range(9) == 0) return pred_thr_t'($urandom_range(1023, ThrOutOfReach - 60));
    return pred_thr_t'($urandom_range(40));
  endfunction

  // Run segments, each from reset with its own hold time
  bench_tally tally = new("prediction properties");

  initial begin
    for (int unsigned seg = 0; seg < NumSegments; seg++) begin
      rst_n <= 1'b0;
      glob.pred_en <= 1'b1;
      draw_shifts();
      glob.pred_mask <= pred_mask_t'($urandom_range(3) == 0 ? 0 : $urandom_range(40));
      for (int unsigned l = 0; l < PredLevels; l++) begin
        glob.pred_disp[l] <= disp_t'($urandom);
      end
      dom[0].pred_hold  <= time_t'(($urandom_range(4) == 0) ? 0 : $urandom_range(12));
      dom[0].pred_thr   <= draw_thr();
      dom[0].pred_entry <= level_t'($urandom_range(3, 1));
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;

      for (int unsigned cycle = 0; cycle < SegmentCycles; cycle++) begin
        @(posedge clk);
        for (int unsigned c = 0; c < NumCore; c++) begin
          if ($urandom_range(15) == 0) slots[c] <= disp_t'($urandom);
          if ($urandom_range(60) == 0) dispatch[c] <= disp_t'($urandom);
          if ($urandom_range(200) == 0) stretch[c] <= level_t'($urandom);
        end
        if ($urandom_range(300) == 0) dom_state[0].ratio <= ratio_t'($urandom);
        if ($urandom_range(80) == 0) glob.pred_en <= !glob.pred_en;
        if ($urandom_range(200) == 0) dom[0].pred_entry <= level_t'($urandom);
        if ($urandom_range(300) == 0) dom[0].pred_thr <= draw_thr();
        if ($urandom_range(500) == 0) glob.pred_mask <= pred_mask_t'($urandom);
        if ($urandom_range(1000) == 0) draw_shifts();
      end
      if (seg % 10 == 9) begin
        $display(
            "[%0t] %0d segments, %0d rises, %0d drops, %0d releases on time, %0d cycles out of reach",
            $time, seg + 1, rises, drops, on_time, out_of_reach);
        $display("[%0t] %0d fast and %0d slow settles, %0d masked updates, %0d above a bound",
                 $time, fast_settles, slow_settles, masked_updates, above_bound);
      end
    end

    // Fail a run that exercised too little
    tally.require(rises >= 1000, $sformatf("too little activity: %0d rises", rises));
    tally.require(drops >= 1000, $sformatf("too little activity: %0d drops", drops));
    tally.require(on_time >= 200, $sformatf("too little activity: %0d releases on time", on_time));
    tally.require(out_of_reach >= 2000, $sformatf(
                  "too little activity: %0d cycles out of reach", out_of_reach));
    tally.require(fast_settles >= FastSettlesMin, $sformatf(
                  "too little activity: %0d fast settles", fast_settles));
    tally.require(slow_settles >= SlowSettlesMin, $sformatf(
                  "too little activity: %0d slow settles", slow_settles));
    tally.require(masked_updates >= MaskedUpdatesMin, $sformatf(
                  "too little activity: %0d masked updates", masked_updates));
    tally.require(above_bound >= AboveBoundMin, $sformatf(
                  "too little activity: %0d cycles above a bound", above_bound));
    tally.finish();
  end

endmodule
