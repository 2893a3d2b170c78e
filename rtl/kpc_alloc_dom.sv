// Domain cap over core budgets

module kpc_alloc_dom
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  pwr_core_t [  Cfg.NumCores-1:0] guar_i,
    input  pwr_core_t [  Cfg.NumCores-1:0] surplus_i,
    input  pwr_t      [Cfg.NumDomains-1:0] cap_i,
    input  pwr_t      [Cfg.NumDomains-1:0] sust_i,
    output logic                           done_o,
    output pwr_core_t [  Cfg.NumCores-1:0] budget_o,
    output logic      [Cfg.NumDomains-1:0] oversub_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned Slots = 4;
  localparam int unsigned Pairs = Slots / 2;
  localparam int unsigned DomW = (ND > 1) ? $clog2(ND) : 1;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned DomShift = (CPD > 1) ? $clog2(CPD) : 0;
  localparam int unsigned RoomW = 18;
  localparam logic [RoomW-1:0] RoomMax = '1;
  // floor(v / 3) = (v * 349526) >> 20 holds exactly for every v below 2^18
  localparam int unsigned ThirdW = 19;
  localparam logic [ThirdW-1:0] Third = ThirdW'(349526);
  localparam int unsigned ThirdShift = 20;
  localparam int unsigned LevelStages = 12;

  typedef logic [DomW-1:0] dom_t;
  typedef logic [CoreW-1:0] core_t;
  typedef logic [RoomW-1:0] room_t;
  typedef logic [RoomW+1:0] room_diff_t;

  typedef enum logic [1:0] {
    ModeKeep,
    ModeSurplus,
    ModeGuar
  } mode_e;

  typedef enum logic [1:0] {
    StIdle,
    StLevel,
    StGrant,
    StDone
  } state_e;

  state_e state_q;
  logic [DomW:0] dom_q;
  logic [CoreW:0] core_q;

  // Level pipeline, one domain per cycle
  logic [LevelStages-1:0] valid_q;
  dom_t [LevelStages-1:0] dom_idx_q;

  pwr_core_t [Slots-1:0] d1_guar_q;
  pwr_core_t [Slots-1:0] d1_surplus_q;
  pwr_t d1_cap_q;
  pwr_t d1_sust_q;
  logic [Pairs-1:0][PwrCoreW:0] d1_guar_pair_q;
  logic [Pairs-1:0][PwrCoreW:0] d1_surplus_pair_q;

  pwr_core_t [Slots-1:0] d2_guar_q;
  pwr_core_t [Slots-1:0] d2_surplus_q;
  pwr_t d2_cap_q;
  pwr_t d2_sust_q;
  logic [PwrCoreW+1:0] d2_guar_sum_q;
  logic [PwrCoreW+1:0] d2_surplus_sum_q;

  pwr_core_t [Slots-1:0] d3_guar_q;
  pwr_core_t [Slots-1:0] d3_surplus_q;
  pwr_t d3_cap_q;
  logic [PwrCoreW+1:0] d3_guar_sum_q;
  logic [PwrCoreW+2:0] d3_total_q;
  logic [PwrW:0] d3_room_q;
  pwr_t d3_guar_limit_q;
  logic d3_over_q;

  mode_e [12:4] mode_q;
  room_t [10:4] budget_q;
  pwr_core_t [Slots-1:0] d4_value_q;
  pwr_core_t [Slots-1:0] d5_value_q;
  pwr_core_t [Slots-2:0] d6_value_q;
  pwr_core_t [Slots-2:0] d7_value_q;

  logic [PwrCoreW:0] d8_prefix2_q;
  pwr_core_t d8_value0_q;
  pwr_core_t d8_value2_q;

  logic [PwrCoreW+1:0] d9_prefix3_q;
  room_diff_t d9_rest1_q;
  room_diff_t d9_rest2_q;

  room_t d10_rest1_q;
  room_t d10_rest2_q;
  room_t d10_rest3_q;

  room_t d11_quarter_q;
  logic [RoomW+18:0] d11_third_q;
  room_t d11_half_q;
  room_t d11_whole_q;

  room_t d12_max01_q;
  room_t d12_max23_q;

  room_t [ND-1:0] level_q;
  mode_e [ND-1:0] dom_mode_q;
  logic [ND-1:0] oversub_q;
  logic level_end_q;

  // Grant pipeline, one core per cycle
  logic b1_valid_q;
  core_t b1_core_q;
  dom_t b1_dom_q;
  pwr_core_t b1_guar_q;
  pwr_core_t b1_surplus_q;
  mode_e b1_mode_q;
  room_t b1_level_q;
  logic b2_valid_q;
  core_t b2_core_q;
  dom_t b2_dom_q;
  pwr_core_t b2_guar_q;
  pwr_core_t b2_surplus_q;
  logic b3_valid_q;
  logic b3_last_q;
  core_t b3_core_q;
  dom_t b3_dom_q;
  pwr_core_t b3_total_q;
  logic grant_end_q;
  pwr_t [ND-1:0] remain_q;
  pwr_core_t [NC-1:0] budget_out_q;

  logic [PwrCoreW:0] b3_sum;
  logic [PwrW:0] remain_diff;
  room_diff_t d10_rest3;
  pwr_t d2_guar_pwr;
  dom_t last_dom;
  pwr_t clip_source;
  room_t clip_budget;
  pwr_t dom_limit;
  core_t first_core;

  // Clamp a non-negative difference to the level range
  function automatic room_t clamp_room(input room_diff_t value);
    if (value[RoomW+1]) begin
      return '0;
    end else if (value[RoomW]) begin
      return RoomMax;
    end
    return value[RoomW-1:0];
  endfunction

  // Return the lesser and the greater of two values
  function automatic pwr_core_t min_core(input pwr_core_t a, input pwr_core_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic pwr_core_t max_core(input pwr_core_t a, input pwr_core_t b);
    return (a < b) ? b : a;
  endfunction

  // Index the domain's cores by shift
  assign first_core = core_t'(dom_t'(dom_q)) << DomShift;

  // Pair sums of the four slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q           <= '0;
      dom_idx_q         <= '0;
      d1_guar_q         <= '0;
      d1_surplus_q      <= '0;
      d1_cap_q          <= '0;
      d1_sust_q         <= '0;
      d1_guar_pair_q    <= '0;
      d1_surplus_pair_q <= '0;
    end else begin
      valid_q <= clear_i ? '0 : {valid_q[LevelStages-2:0], (state_q == StLevel) && (dom_q < (DomW + 1)'(ND))};
      dom_idx_q <= {dom_idx_q[LevelStages-2:0], dom_t'(dom_q)};
      for (int k = 0; k < Slots; k++) begin
        if (k < int'(CPD)) begin
          d1_guar_q[k]    <= guar_i[int'(first_core)+k];
          d1_surplus_q[k] <= surplus_i[int'(first_core)+k];
        end else begin
          d1_guar_q[k]    <= '0;
          d1_surplus_q[k] <= '0;
        end
      end
      d1_cap_q  <= cap_i[dom_t'(dom_q)];
      d1_sust_q <= sust_i[dom_t'(dom_q)];
      for (int h = 0; h < Pairs; h++) begin
        logic [PwrCoreW:0] guar_pair;
        logic [PwrCoreW:0] surplus_pair;
        guar_pair    = '0;
        surplus_pair = '0;
        for (int k = 2 * h; k < 2 * h + 2; k++) begin
          if (k < int'(CPD)) begin
            guar_pair    = guar_pair + (PwrCoreW + 1)'(guar_i[int'(first_core)+k]);
            surplus_pair = surplus_pair + (PwrCoreW + 1)'(surplus_i[int'(first_core)+k]);
          end
        end
        d1_guar_pair_q[h]    <= guar_pair;
        d1_surplus_pair_q[h] <= surplus_pair;
      end
    end
  end

  // Domain sums and the room left after the guaranteed parts
  assign d2_guar_pwr = PwrW'(d2_guar_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_guar_q        <= '0;
      d2_surplus_q     <= '0;
      d2_cap_q         <= '0;
      d2_sust_q        <= '0;
      d2_guar_sum_q    <= '0;
      d2_surplus_sum_q <= '0;
      d3_guar_q        <= '0;
      d3_surplus_q     <= '0;
      d3_cap_q         <= '0;
      d3_guar_sum_q    <= '0;
      d3_total_q       <= '0;
      d3_room_q        <= '0;
      d3_guar_limit_q  <= '0;
      d3_over_q        <= 1'b0;
    end else begin
      d2_guar_q        <= d1_guar_q;
      d2_surplus_q     <= d1_surplus_q;
      d2_cap_q         <= d1_cap_q;
      d2_sust_q        <= d1_sust_q;
      d2_guar_sum_q    <= {1'b0, d1_guar_pair_q[0]} + {1'b0, d1_guar_pair_q[1]};
      d2_surplus_sum_q <= {1'b0, d1_surplus_pair_q[0]} + {1'b0, d1_surplus_pair_q[1]};

      d3_guar_q        <= d2_guar_q;
      d3_surplus_q     <= d2_surplus_q;
      d3_cap_q         <= d2_cap_q;
      d3_guar_sum_q    <= d2_guar_sum_q;
      d3_total_q       <= {1'b0, d2_guar_sum_q} + {1'b0, d2_surplus_sum_q};
      d3_room_q        <= {1'b0, d2_cap_q} - (PwrW + 1)'(d2_guar_sum_q);
      d3_guar_limit_q  <= (d2_cap_q < d2_sust_q) ? d2_sust_q : d2_cap_q;
      d3_over_q        <= (d2_guar_pwr > d2_cap_q) && (d2_guar_pwr > d2_sust_q);
    end
  end

  // Choose what the cap clips. The guaranteed parts give way only beyond the larger of the cap
  // and the sustained limit, and the surplus parts get what the cap leaves of them.
  assign clip_source = d3_over_q ? d3_guar_limit_q : (d3_room_q[PwrW] ? '0 : d3_room_q[PwrW-1:0]);
  assign clip_budget = (|clip_source[PwrW-1:RoomW]) ? RoomMax : clip_source[RoomW-1:0];

  // Bound the grants of the domain
  always_comb begin
    if (d3_over_q) begin
      dom_limit = d3_guar_limit_q;
    end else if (d3_room_q[PwrW]) begin
      dom_limit = PwrW'(d3_guar_sum_q);
    end else begin
      dom_limit = d3_cap_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q[4]   <= ModeKeep;
      budget_q[4] <= '0;
      d4_value_q  <= '0;
    end else begin
      budget_q[4] <= clip_budget;
      if ((PwrW + 1)'(d3_total_q) <= {1'b0, d3_cap_q}) begin
        mode_q[4]  <= ModeKeep;
        d4_value_q <= d3_surplus_q;
      end else if (!d3_over_q) begin
        mode_q[4]  <= ModeSurplus;
        d4_value_q <= d3_surplus_q;
      end else begin
        mode_q[4]  <= ModeGuar;
        d4_value_q <= d3_guar_q;
      end
    end
  end

  // Sort the four values ascending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d5_value_q <= '0;
      d6_value_q <= '0;
      d7_value_q <= '0;
    end else begin
      d5_value_q[0] <= min_core(d4_value_q[0], d4_value_q[1]);
      d5_value_q[1] <= max_core(d4_value_q[0], d4_value_q[1]);
      d5_value_q[2] <= min_core(d4_value_q[2], d4_value_q[3]);
      d5_value_q[3] <= max_core(d4_value_q[2], d4_value_q[3]);

      d6_value_q[0] <= min_core(d5_value_q[0], d5_value_q[2]);
      d6_value_q[2] <= max_core(d5_value_q[0], d5_value_q[2]);
      d6_value_q[1] <= min_core(d5_value_q[1], d5_value_q[3]);

      d7_value_q[0] <= d6_value_q[0];
      d7_value_q[1] <= min_core(d6_value_q[1], d6_value_q[2]);
      d7_value_q[2] <= max_core(d6_value_q[1], d6_value_q[2]);
    end
  end

  // Carry the mode and budget along the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q[12:5]   <= '{default: ModeKeep};
      budget_q[10:5] <= '0;
    end else begin
      mode_q[12:5]   <= mode_q[11:4];
      budget_q[10:5] <= budget_q[9:4];
    end
  end

  // Prefix sums and the budget left beside them
  assign d10_rest3 = (RoomW + 2)'(budget_q[9]) - (RoomW + 2)'(d9_prefix3_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d8_prefix2_q  <= '0;
      d8_value0_q   <= '0;
      d8_value2_q   <= '0;
      d9_prefix3_q  <= '0;
      d9_rest1_q    <= '0;
      d9_rest2_q    <= '0;
      d10_rest1_q   <= '0;
      d10_rest2_q   <= '0;
      d10_rest3_q   <= '0;
      d11_quarter_q <= '0;
      d11_third_q   <= '0;
      d11_half_q    <= '0;
      d11_whole_q   <= '0;
      d12_max01_q   <= '0;
      d12_max23_q   <= '0;
    end else begin
      d8_prefix2_q <= {1'b0, d7_value_q[0]} + {1'b0, d7_value_q[1]};
      d8_value0_q <= d7_value_q[0];
      d8_value2_q <= d7_value_q[2];

      d9_prefix3_q <= {1'b0, d8_prefix2_q} + (PwrCoreW + 2)'(d8_value2_q);
      d9_rest1_q <= (RoomW + 2)'(budget_q[8]) - (RoomW + 2)'(d8_value0_q);
      d9_rest2_q <= (RoomW + 2)'(budget_q[8]) - (RoomW + 2)'(d8_prefix2_q);

      d10_rest1_q <= clamp_room(d9_rest1_q);
      d10_rest2_q <= clamp_room(d9_rest2_q);
      d10_rest3_q <= clamp_room(d10_rest3);

      d11_quarter_q <= budget_q[10] >> 2;
      d11_third_q <= d10_rest1_q * Third;
      d11_half_q <= d10_rest2_q >> 1;
      d11_whole_q <= d10_rest3_q;

      d12_max01_q <= (d11_quarter_q < room_t'(d11_third_q >> ThirdShift)) ?
          room_t'(d11_third_q >> ThirdShift) : d11_quarter_q;
      d12_max23_q <= (d11_half_q < d11_whole_q) ? d11_whole_q : d11_half_q;
    end
  end

  // Keep the level and mode of each domain
  assign last_dom = dom_idx_q[LevelStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q     <= '0;
      dom_mode_q  <= '{default: ModeKeep};
      oversub_q   <= '0;
      level_end_q <= 1'b0;
    end else begin
      level_end_q <= valid_q[LevelStages-1] && (last_dom == dom_t'(ND - 1)) && !clear_i;
      if (valid_q[LevelStages-1]) begin
        level_q[last_dom]    <= (d12_max01_q < d12_max23_q) ? d12_max23_q : d12_max01_q;
        dom_mode_q[last_dom] <= mode_q[12];
        oversub_q[last_dom]  <= (mode_q[12] == ModeGuar);
      end
    end
  end

  // Clip each core and grant through the remaining domain cap
  assign b3_sum = {1'b0, b2_guar_q} + {1'b0, b2_surplus_q};
  assign remain_diff = {1'b0, remain_q[b3_dom_q]} - (PwrW + 1)'(b3_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q   <= 1'b0;
      b1_core_q    <= '0;
      b1_dom_q     <= '0;
      b1_guar_q    <= '0;
      b1_surplus_q <= '0;
      b1_mode_q    <= ModeKeep;
      b1_level_q   <= '0;
      b2_valid_q   <= 1'b0;
      b2_core_q    <= '0;
      b2_dom_q     <= '0;
      b2_guar_q    <= '0;
      b2_surplus_q <= '0;
      b3_valid_q   <= 1'b0;
      b3_last_q    <= 1'b0;
      b3_core_q    <= '0;
      b3_dom_q     <= '0;
      b3_total_q   <= '0;
      grant_end_q  <= 1'b0;
      remain_q     <= '0;
      budget_out_q <= '0;
    end else begin
      b1_valid_q   <= (state_q == StGrant) && (core_q < (CoreW + 1)'(NC)) && !clear_i;
      b1_core_q    <= core_t'(core_q);
      b1_dom_q     <= dom_t'(core_t'(core_q) >> DomShift);
      b1_guar_q    <= guar_i[core_t'(core_q)];
      b1_surplus_q <= surplus_i[core_t'(core_q)];
      b1_mode_q    <= dom_mode_q[dom_t'(core_t'(core_q)>>DomShift)];
      b1_level_q   <= level_q[dom_t'(core_t'(core_q)>>DomShift)];

      b2_valid_q   <= b1_valid_q && !clear_i;
      b2_core_q    <= b1_core_q;
      b2_dom_q     <= b1_dom_q;
      unique case (b1_mode_q)
        ModeSurplus: begin
          b2_guar_q <= b1_guar_q;
          b2_surplus_q <= (room_t'(b1_surplus_q) < b1_level_q) ? b1_surplus_q : pwr_core_t'(b1_level_q);
        end
        ModeGuar: begin
          b2_guar_q    <= (room_t'(b1_guar_q) < b1_level_q) ? b1_guar_q : pwr_core_t'(b1_level_q);
          b2_surplus_q <= '0;
        end
        default: begin
          b2_guar_q    <= b1_guar_q;
          b2_surplus_q <= b1_surplus_q;
        end
      endcase

      b3_valid_q <= b2_valid_q && !clear_i;
      b3_last_q  <= b2_core_q == core_t'(NC - 1);
      b3_core_q  <= b2_core_q;
      b3_dom_q   <= b2_dom_q;
      b3_total_q <= b3_sum[PwrCoreW] ? '1 : b3_sum[PwrCoreW-1:0];

      if (valid_q[2]) begin
        remain_q[dom_idx_q[2]] <= dom_limit;
      end
      grant_end_q <= b3_valid_q && b3_last_q && !clear_i;
      if (b3_valid_q) begin
        if (remain_diff[PwrW]) begin
          budget_out_q[b3_core_q] <= pwr_core_t'(remain_q[b3_dom_q]);
          remain_q[b3_dom_q]      <= '0;
        end else begin
          budget_out_q[b3_core_q] <= b3_total_q;
          remain_q[b3_dom_q]      <= remain_diff[PwrW-1:0];
        end
      end
    end
  end

  // Sequence the levels and the grants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      dom_q   <= '0;
      core_q  <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StLevel;
            dom_q   <= '0;
          end
        end

        StLevel: begin
          if (dom_q < (DomW + 1)'(ND)) begin
            dom_q <= dom_q + (DomW + 1)'(1);
          end
          if (level_end_q) begin
            state_q <= StGrant;
            core_q  <= '0;
          end
        end

        StGrant: begin
          if (core_q < (CoreW + 1)'(NC)) begin
            core_q <= core_q + (CoreW + 1)'(1);
          end
          if (grant_end_q) begin
            state_q <= StDone;
          end
        end

        StDone: state_q <= StIdle;

        default: state_q <= StIdle;
      endcase
    end
  end

  assign done_o    = (state_q == StDone);
  assign budget_o  = budget_out_q;
  assign oversub_o = oversub_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  a_never_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b3_valid_q |-> !remain_diff[PwrW]);

  a_slots :
  assert property (@(posedge clk_i) CPD <= Slots && CPD * ND == NC && (1 << DomShift) == CPD);
`endif

endmodule
