// Droop prediction rules model

// The proof harness and the simulation testbench include this file in their
// module scope. Both instantiate the unit as u_dut with NumCore cores and
// name clk, rst_n, glob, dom, dom_state, slots, dispatch, stretch and level.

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

always_comb begin
  for (int unsigned c = 0; c < NumCore; c++) begin
    fast[c] = WideW'(u_dut.fast_q[c]);
    slow[c] = WideW'(u_dut.slow_q[c]);
    mask[c] = u_dut.mask_q[c];
  end
  dom_rise   = SumW'($signed(u_dut.dom_rise_q[0]));
  hold_count = u_dut.hold_q[0];
end

// Keep the input register and pin history of the specification
disp_t  [NumCore-1:0] slots_q;
disp_t  [NumCore-1:0] dispatch_q;
level_t [NumCore-1:0] stretch_q;
ratio_t               ratio_q;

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

// Take the registers of the unit once they are shown equal to the history
disp_t  [NumCore-1:0] slots_reg;
disp_t  [NumCore-1:0] dispatch_reg;
level_t [NumCore-1:0] stretch_reg;
ratio_t               ratio_reg;

assign slots_reg    = u_dut.slots_q;
assign dispatch_reg = u_dut.dispatch_q;
assign stretch_reg  = u_dut.stretch_q;
assign ratio_reg    = u_dut.ratio_q[0];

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
  over = glob.pred_en && (dom[0].pred_entry != '0) && (int'(dom_rise) * 16 > int'(dom[0].pred_thr));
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
logic                     legal_q;
logic                     same_shifts;
pred_fast_t               fast_shift_q;
pred_slow_t               slow_shift_q;
wide_t      [NumCore-1:0] fast_q;
wide_t      [NumCore-1:0] slow_q;
wide_t      [NumCore-1:0] fast_rest_q;
wide_t      [NumCore-1:0] slow_rest_q;
logic       [NumCore-1:0] fast_low_q;
logic       [NumCore-1:0] fast_high_q;
logic       [NumCore-1:0] slow_low_q;
logic       [NumCore-1:0] slow_high_q;
wide_t                    fast_bound_q;
wide_t                    slow_bound_q;
logic       [NumCore-1:0] masked_q;
pred_mask_t [NumCore-1:0] mask_next_q;
wide_t      [NumCore-1:0] fast_next_q;
wide_t      [NumCore-1:0] slow_next_q;
sum_t                     rise_next_q;
level_t                   level_next_q;
time_t                    count_next_q;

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
