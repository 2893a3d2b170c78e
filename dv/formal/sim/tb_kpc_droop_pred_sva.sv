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

  `include "kpc_droop_pred_rules.svh"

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
