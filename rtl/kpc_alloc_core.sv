// Core budget phase

module kpc_alloc_core
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  pwr_core_t   [Cfg.NumCores-1:0] claim_i,
    input  logic                           claims_ready_i,
    input  logic                           start_i,
    input  part_idx_t   [Cfg.NumCores-1:0] core_map_i,
    input  logic        [Cfg.NumCores-1:0] member_i,
    input  pwr_t        [Cfg.NumParts-1:0] budget_i,
    input  pwr_t        [Cfg.NumParts-1:0] floor_i,
    output logic                           done_o,
    output pwr_core_t   [Cfg.NumCores-1:0] guar_o,
    output pwr_core_t   [Cfg.NumCores-1:0] surplus_o,
    output eng_weight_t                    mul_a_o,
    output pwr_t                           mul_b_o,
    input  mul_prod_t                      mul_p_i
);

  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned Lanes = (NC >= 4) ? 4 : NC;
  localparam int unsigned Beats = NC / Lanes;
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfLanes = (Lanes + 1) / Halves;
  localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned CoreCountW = $clog2(NC + 1);
  localparam int unsigned PartW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned ItemW = PartW + 1;
  localparam int unsigned SumW = PwrCoreW + CoreW + 1;
  localparam int unsigned LevelBits = PwrCoreW;

  typedef logic [BeatW-1:0] beat_t;
  typedef logic [CoreW-1:0] core_t;
  typedef logic [CoreCountW-1:0] count_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [ItemW-1:0] item_t;
  typedef logic [SumW-1:0] acc_t;
  typedef logic [$clog2(LevelBits)-1:0] bit_t;

  typedef enum logic [2:0] {
    StIdle,
    StWait,
    StSearch,
    StShare,
    StGrant,
    StDone
  } state_e;

  // Look up floor(65536 / n), saturated to 16 bits
  function automatic eng_weight_t recip(input count_t n);
    eng_weight_t value;
    unique case (int'(n))
      1: value = 16'd65535;
      2: value = 16'd32768;
      3: value = 16'd21845;
      4: value = 16'd16384;
      5: value = 16'd13107;
      6: value = 16'd10922;
      7: value = 16'd9362;
      8: value = 16'd8192;
      9: value = 16'd7281;
      10: value = 16'd6553;
      11: value = 16'd5957;
      12: value = 16'd5461;
      13: value = 16'd5041;
      14: value = 16'd4681;
      15: value = 16'd4369;
      16: value = 16'd4096;
      17: value = 16'd3855;
      18: value = 16'd3640;
      19: value = 16'd3449;
      20: value = 16'd3276;
      21: value = 16'd3120;
      22: value = 16'd2978;
      23: value = 16'd2849;
      24: value = 16'd2730;
      25: value = 16'd2621;
      26: value = 16'd2520;
      27: value = 16'd2427;
      28: value = 16'd2340;
      29: value = 16'd2259;
      30: value = 16'd2184;
      31: value = 16'd2114;
      32: value = 16'd2048;
      default: value = 16'd0;
    endcase
    return value;
  endfunction

  state_e state_q;

  // Level search
  logic issuing_q;
  beat_t beat_q;
  bit_t bit_q;
  pwr_core_t trial_bit;
  pwr_core_t [NP-1:0] tot_level_q;
  pwr_core_t [NP-1:0] guar_level_q;
  acc_t [NP-1:0] tot_sum_q;
  acc_t [NP-1:0] guar_sum_q;
  acc_t [NP-1:0] tot_acc_q;
  acc_t [NP-1:0] guar_acc_q;
  logic acc_end_q;

  logic k1_valid_q;
  logic k1_first_q;
  logic k1_last_q;
  pwr_core_t [Lanes-1:0] k1_claim_q;
  part_t [Lanes-1:0] k1_part_q;
  logic [Lanes-1:0] k1_member_q;

  logic k2_valid_q;
  logic k2_first_q;
  logic k2_last_q;
  pwr_core_t [Lanes-1:0] k2_tot_q;
  pwr_core_t [Lanes-1:0] k2_guar_q;
  logic [Lanes-1:0][NP-1:0] k2_hit_q;

  logic k3_valid_q;
  logic k3_first_q;
  logic k3_last_q;
  logic [NP-1:0][Halves-1:0][PwrCoreW:0] k3_tot_q;
  logic [NP-1:0][Halves-1:0][PwrCoreW:0] k3_guar_q;

  logic k4_valid_q;
  logic k4_first_q;
  logic k4_last_q;
  logic [NP-1:0][PwrCoreW+1:0] k4_tot_q;
  logic [NP-1:0][PwrCoreW+1:0] k4_guar_q;

  // Core counts
  count_t [NP-1:0] count_q;
  logic [CoreW:0] walk_q;

  // Residue shares
  pwr_core_t [NP-1:0] tot_share_q;
  pwr_core_t [NP-1:0] guar_share_q;
  logic [ItemW:0] item_q;
  logic ms_valid_q;
  logic ms_one_q;
  item_t ms_item_q;
  pwr_t ms_base_q;
  acc_t ms_used_q;
  eng_weight_t ms_recip_q;
  logic m0_valid_q;
  logic m0_one_q;
  item_t m0_item_q;
  pwr_t m0_res_q;
  eng_weight_t m0_recip_q;
  logic m1_valid_q;
  logic m1_one_q;
  item_t m1_item_q;
  pwr_t m1_res_q;
  pwr_t m1_prod_q;
  logic share_end_q;

  // Core grants
  logic [CoreW:0] core_q;
  logic a1_valid_q;
  core_t a1_core_q;
  part_t a1_part_q;
  logic a1_member_q;
  pwr_core_t a1_claim_q;
  logic a2_valid_q;
  core_t a2_core_q;
  part_t a2_part_q;
  logic a2_member_q;
  pwr_core_t a2_tot_q;
  pwr_core_t a2_guar_q;
  pwr_core_t a2_tot_share_q;
  pwr_core_t a2_guar_share_q;
  logic a3_valid_q;
  core_t a3_core_q;
  part_t a3_part_q;
  logic a3_member_q;
  pwr_core_t a3_tot_q;
  pwr_core_t a3_guar_q;
  logic a4_valid_q;
  core_t a4_core_q;
  part_t a4_part_q;
  logic a4_member_q;
  pwr_core_t a4_tot_q;
  pwr_core_t a4_guar_q;
  logic a5_valid_q;
  core_t a5_core_q;
  part_t a5_part_q;
  logic a5_member_q;
  pwr_core_t a5_tot_q;
  pwr_core_t a5_guar_q;
  logic a6_valid_q;
  logic a6_last_q;
  core_t a6_core_q;
  pwr_core_t a6_tot_q;
  pwr_core_t a6_guar_q;
  logic grant_end_q;
  pwr_t [NP-1:0] tot_remain_q;
  pwr_t [NP-1:0] guar_remain_q;
  pwr_core_t [NC-1:0] guar_q;
  pwr_core_t [NC-1:0] surplus_q;

  logic [PwrCoreW:0] a3_tot_sum;
  logic [PwrCoreW:0] a3_guar_sum;
  logic [PwrW:0] tot_diff;
  logic [PwrW:0] guar_diff;

  // Saturate to a core budget
  function automatic pwr_core_t sat_core(input logic [PwrCoreW:0] value);
    return value[PwrCoreW] ? '1 : value[PwrCoreW-1:0];
  endfunction

  // The trial level of a partition is its level with the bit under test set
  assign trial_bit = pwr_core_t'(1) << bit_q;

  // Read four claims and their partitions per beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_valid_q  <= 1'b0;
      k1_first_q  <= 1'b0;
      k1_last_q   <= 1'b0;
      k1_claim_q  <= '0;
      k1_part_q   <= '0;
      k1_member_q <= '0;
    end else begin
      k1_valid_q <= issuing_q && !clear_i;
      k1_first_q <= beat_q == '0;
      k1_last_q  <= beat_q == beat_t'(Beats - 1);
      for (int k = 0; k < Lanes; k++) begin
        k1_claim_q[k]  <= claim_i[int'(beat_q)*Lanes+k];
        k1_part_q[k]   <= part_t'(core_map_i[int'(beat_q)*Lanes+k]);
        k1_member_q[k] <= member_i[int'(beat_q)*Lanes+k];
      end
    end
  end

  // Clip each claim at the trial levels of its partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k2_valid_q <= 1'b0;
      k2_first_q <= 1'b0;
      k2_last_q  <= 1'b0;
      k2_tot_q   <= '0;
      k2_guar_q  <= '0;
      k2_hit_q   <= '0;
    end else begin
      k2_valid_q <= k1_valid_q && !clear_i;
      k2_first_q <= k1_first_q;
      k2_last_q  <= k1_last_q;
      for (int k = 0; k < Lanes; k++) begin
        pwr_core_t tot_trial;
        pwr_core_t guar_trial;
        tot_trial  = tot_level_q[k1_part_q[k]] | trial_bit;
        guar_trial = guar_level_q[k1_part_q[k]] | trial_bit;
        k2_tot_q[k]  <= (k1_claim_q[k] < tot_trial) ? k1_claim_q[k] : tot_trial;
        k2_guar_q[k] <= (k1_claim_q[k] < guar_trial) ? k1_claim_q[k] : guar_trial;
        for (int p = 0; p < NP; p++) begin
          k2_hit_q[k][p] <= k1_member_q[k] && (k1_part_q[k] == part_t'(p));
        end
      end
    end
  end

  // Sum the lanes of each partition in two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k3_valid_q <= 1'b0;
      k3_first_q <= 1'b0;
      k3_last_q  <= 1'b0;
      k3_tot_q   <= '0;
      k3_guar_q  <= '0;
    end else begin
      k3_valid_q <= k2_valid_q && !clear_i;
      k3_first_q <= k2_first_q;
      k3_last_q  <= k2_last_q;
      for (int p = 0; p < NP; p++) begin
        for (int h = 0; h < Halves; h++) begin
          logic [PwrCoreW:0] half_tot;
          logic [PwrCoreW:0] half_guar;
          half_tot  = '0;
          half_guar = '0;
          for (int k = h * HalfLanes; k < (h + 1) * HalfLanes; k++) begin
            if (k < Lanes && k2_hit_q[k][p]) begin
              half_tot  = half_tot + (PwrCoreW + 1)'(k2_tot_q[k]);
              half_guar = half_guar + (PwrCoreW + 1)'(k2_guar_q[k]);
            end
          end
          k3_tot_q[p][h]  <= half_tot;
          k3_guar_q[p][h] <= half_guar;
        end
      end
    end
  end

  // Join the halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k4_valid_q <= 1'b0;
      k4_first_q <= 1'b0;
      k4_last_q  <= 1'b0;
      k4_tot_q   <= '0;
      k4_guar_q  <= '0;
    end else begin
      k4_valid_q <= k3_valid_q && !clear_i;
      k4_first_q <= k3_first_q;
      k4_last_q  <= k3_last_q;
      for (int p = 0; p < NP; p++) begin
        k4_tot_q[p]  <= {1'b0, k3_tot_q[p][0]} + {1'b0, k3_tot_q[p][1]};
        k4_guar_q[p] <= {1'b0, k3_guar_q[p][0]} + {1'b0, k3_guar_q[p][1]};
      end
    end
  end

  // Accumulate a sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_acc_q  <= '0;
      guar_acc_q <= '0;
      acc_end_q  <= 1'b0;
    end else begin
      acc_end_q <= k4_valid_q && k4_last_q && !clear_i;
      if (k4_valid_q) begin
        for (int p = 0; p < NP; p++) begin
          if (k4_first_q) begin
            tot_acc_q[p]  <= acc_t'(k4_tot_q[p]);
            guar_acc_q[p] <= acc_t'(k4_guar_q[p]);
          end else begin
            tot_acc_q[p]  <= tot_acc_q[p] + acc_t'(k4_tot_q[p]);
            guar_acc_q[p] <= guar_acc_q[p] + acc_t'(k4_guar_q[p]);
          end
        end
      end
    end
  end

  // Keep each trial bit whose sum fits the budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_level_q  <= '0;
      guar_level_q <= '0;
      tot_sum_q    <= '0;
      guar_sum_q   <= '0;
    end else if (state_q == StWait) begin
      tot_level_q  <= '0;
      guar_level_q <= '0;
      tot_sum_q    <= '0;
      guar_sum_q   <= '0;
    end else if ((state_q == StSearch) && acc_end_q) begin
      for (int p = 0; p < NP; p++) begin
        if (tot_acc_q[p] <= acc_t'(budget_i[p])) begin
          tot_level_q[p] <= tot_level_q[p] | trial_bit;
          tot_sum_q[p]   <= tot_acc_q[p];
        end
        if (guar_acc_q[p] <= acc_t'(floor_i[p])) begin
          guar_level_q[p] <= guar_level_q[p] | trial_bit;
          guar_sum_q[p]   <= guar_acc_q[p];
        end
      end
    end
  end

  // Count the cores of each partition, one core per cycle during the search
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      walk_q  <= (CoreW + 1)'(NC);
    end else if ((state_q == StWait) && claims_ready_i && !clear_i) begin
      count_q <= '0;
      walk_q  <= '0;
    end else if (walk_q < (CoreW + 1)'(NC)) begin
      walk_q <= walk_q + (CoreW + 1)'(1);
      if (member_i[core_t'(walk_q)]) begin
        count_q[part_t'(core_map_i[core_t'(walk_q)])] <=
            count_q[part_t'(core_map_i[core_t'(walk_q)])] + count_t'(1);
      end
    end
  end

  // Spread each residue over the cores of its partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ms_valid_q   <= 1'b0;
      ms_one_q     <= 1'b0;
      ms_item_q    <= '0;
      ms_base_q    <= '0;
      ms_used_q    <= '0;
      ms_recip_q   <= '0;
      m0_valid_q   <= 1'b0;
      m0_one_q     <= 1'b0;
      m0_item_q    <= '0;
      m0_res_q     <= '0;
      m0_recip_q   <= '0;
      m1_valid_q   <= 1'b0;
      m1_one_q     <= 1'b0;
      m1_item_q    <= '0;
      m1_res_q     <= '0;
      m1_prod_q    <= '0;
      tot_share_q  <= '0;
      guar_share_q <= '0;
      share_end_q  <= 1'b0;
    end else begin
      ms_valid_q <= (state_q == StShare) && (item_q < (ItemW + 1)'(2 * NP)) && !clear_i;
      ms_item_q <= item_t'(item_q);
      ms_one_q <= count_q[part_t'(item_q>>1)] == count_t'(1);
      ms_recip_q <= recip(count_q[part_t'(item_q>>1)]);
      ms_base_q <= item_q[0] ? floor_i[part_t'(item_q>>1)] : budget_i[part_t'(item_q>>1)];
      ms_used_q <= item_q[0] ? guar_sum_q[part_t'(item_q>>1)] : tot_sum_q[part_t'(item_q>>1)];

      m0_valid_q <= ms_valid_q && !clear_i;
      m0_item_q <= ms_item_q;
      m0_one_q <= ms_one_q;
      m0_recip_q <= ms_recip_q;
      m0_res_q <= ms_base_q - pwr_t'(ms_used_q);

      m1_valid_q <= m0_valid_q && !clear_i;
      m1_item_q <= m0_item_q;
      m1_one_q <= m0_one_q;
      m1_res_q <= m0_res_q;
      m1_prod_q <= pwr_t'(mul_p_i >> EngWeightW);

      share_end_q <= m1_valid_q && (m1_item_q == item_t'(2 * NP - 1)) && !clear_i;
      if (m1_valid_q) begin
        pwr_t share;
        share = m1_one_q ? m1_res_q : m1_prod_q;
        if (m1_item_q[0]) begin
          guar_share_q[part_t'(m1_item_q >> 1)] <= (|share[PwrW-1:PwrCoreW]) ? '1 : share[PwrCoreW-1:0];
        end else begin
          tot_share_q[part_t'(m1_item_q >> 1)] <= (|share[PwrW-1:PwrCoreW]) ? '1 : share[PwrCoreW-1:0];
        end
      end
    end
  end

  // Read one core per cycle for the grants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q      <= 1'b0;
      a1_core_q       <= '0;
      a1_part_q       <= '0;
      a1_member_q     <= 1'b0;
      a1_claim_q      <= '0;
      a2_valid_q      <= 1'b0;
      a2_core_q       <= '0;
      a2_part_q       <= '0;
      a2_member_q     <= 1'b0;
      a2_tot_q        <= '0;
      a2_guar_q       <= '0;
      a2_tot_share_q  <= '0;
      a2_guar_share_q <= '0;
      a3_valid_q      <= 1'b0;
      a3_core_q       <= '0;
      a3_part_q       <= '0;
      a3_member_q     <= 1'b0;
      a3_tot_q        <= '0;
      a3_guar_q       <= '0;
    end else begin
      a1_valid_q <= (state_q == StGrant) && (core_q < (CoreW + 1)'(NC)) && !clear_i;
      a1_core_q <= core_t'(core_q);
      a1_part_q <= part_t'(core_map_i[core_t'(core_q)]);
      a1_member_q <= member_i[core_t'(core_q)];
      a1_claim_q <= claim_i[core_t'(core_q)];

      a2_valid_q <= a1_valid_q && !clear_i;
      a2_core_q <= a1_core_q;
      a2_part_q <= a1_part_q;
      a2_member_q <= a1_member_q;
      a2_tot_q <= (a1_claim_q < tot_level_q[a1_part_q]) ? a1_claim_q : tot_level_q[a1_part_q];
      a2_guar_q <= (a1_claim_q < guar_level_q[a1_part_q]) ? a1_claim_q : guar_level_q[a1_part_q];
      a2_tot_share_q <= tot_share_q[a1_part_q];
      a2_guar_share_q <= guar_share_q[a1_part_q];

      a3_valid_q <= a2_valid_q && !clear_i;
      a3_core_q <= a2_core_q;
      a3_part_q <= a2_part_q;
      a3_member_q <= a2_member_q;
      a3_tot_q <= a2_member_q ? sat_core(a3_tot_sum) : '0;
      a3_guar_q <= a2_member_q ? sat_core(a3_guar_sum) : '0;
    end
  end

  assign a3_tot_sum = {1'b0, a2_tot_q} + {1'b0, a2_tot_share_q};
  assign a3_guar_sum = {1'b0, a2_guar_q} + {1'b0, a2_guar_share_q};

  // Grant through the remaining partition budgets
  assign tot_diff = {1'b0, tot_remain_q[a3_part_q]} - (PwrW + 1)'(a3_tot_q);
  assign guar_diff = {1'b0, guar_remain_q[a5_part_q]} - (PwrW + 1)'(a5_guar_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_remain_q  <= '0;
      guar_remain_q <= '0;
      a4_valid_q    <= 1'b0;
      a4_core_q     <= '0;
      a4_part_q     <= '0;
      a4_member_q   <= 1'b0;
      a4_tot_q      <= '0;
      a4_guar_q     <= '0;
      a5_valid_q    <= 1'b0;
      a5_core_q     <= '0;
      a5_part_q     <= '0;
      a5_member_q   <= 1'b0;
      a5_tot_q      <= '0;
      a5_guar_q     <= '0;
      a6_valid_q    <= 1'b0;
      a6_last_q     <= 1'b0;
      a6_core_q     <= '0;
      a6_tot_q      <= '0;
      a6_guar_q     <= '0;
      grant_end_q   <= 1'b0;
      guar_q        <= '0;
      surplus_q     <= '0;
    end else begin
      if ((state_q == StShare) && share_end_q) begin
        tot_remain_q  <= budget_i;
        guar_remain_q <= floor_i;
      end

      a4_valid_q <= a3_valid_q && !clear_i;
      a4_core_q  <= a3_core_q;
      a4_part_q  <= a3_part_q;
      a4_member_q <= a3_member_q;
      a4_guar_q  <= (a3_guar_q < a3_tot_q) ? a3_guar_q : a3_tot_q;
      // Touch only the budget of a member's partition, since the map entry of
      // a core outside every partition may lie beyond the array
      if (a3_valid_q && a3_member_q && tot_diff[PwrW]) begin
        a4_tot_q                <= pwr_core_t'(tot_remain_q[a3_part_q]);
        tot_remain_q[a3_part_q] <= '0;
      end else begin
        a4_tot_q <= a3_tot_q;
        if (a3_valid_q && a3_member_q) begin
          tot_remain_q[a3_part_q] <= tot_diff[PwrW-1:0];
        end
      end

      a5_valid_q <= a4_valid_q && !clear_i;
      a5_core_q  <= a4_core_q;
      a5_part_q  <= a4_part_q;
      a5_member_q <= a4_member_q;
      a5_tot_q   <= a4_tot_q;
      a5_guar_q  <= (a4_guar_q < a4_tot_q) ? a4_guar_q : a4_tot_q;

      a6_valid_q <= a5_valid_q && !clear_i;
      a6_last_q  <= a5_core_q == core_t'(NC - 1);
      a6_core_q  <= a5_core_q;
      a6_tot_q   <= a5_tot_q;
      if (a5_valid_q && a5_member_q && guar_diff[PwrW]) begin
        a6_guar_q                <= pwr_core_t'(guar_remain_q[a5_part_q]);
        guar_remain_q[a5_part_q] <= '0;
      end else begin
        a6_guar_q <= a5_guar_q;
        if (a5_valid_q && a5_member_q) begin
          guar_remain_q[a5_part_q] <= guar_diff[PwrW-1:0];
        end
      end

      grant_end_q <= a6_valid_q && a6_last_q && !clear_i;
      if (a6_valid_q) begin
        guar_q[a6_core_q]    <= a6_guar_q;
        surplus_q[a6_core_q] <= a6_tot_q - a6_guar_q;
      end
    end
  end

  // Sequence the core phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      issuing_q <= 1'b0;
      beat_q    <= '0;
      bit_q     <= '0;
      item_q    <= '0;
      core_q    <= '0;
    end else if (clear_i) begin
      state_q   <= StIdle;
      issuing_q <= 1'b0;
    end else begin
      if (issuing_q) begin
        beat_q <= beat_q + beat_t'(1);
        if (beat_q == beat_t'(Beats - 1)) begin
          issuing_q <= 1'b0;
        end
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StWait;
          end
        end

        StWait: begin
          if (claims_ready_i) begin
            state_q   <= StSearch;
            issuing_q <= 1'b1;
            beat_q    <= '0;
            bit_q     <= bit_t'(LevelBits - 1);
          end
        end

        StSearch: begin
          if (acc_end_q) begin
            if (bit_q == '0) begin
              state_q <= StShare;
              item_q  <= '0;
            end else begin
              bit_q     <= bit_q - bit_t'(1);
              issuing_q <= 1'b1;
              beat_q    <= '0;
            end
          end
        end

        StShare: begin
          if (item_q < (ItemW + 1)'(2 * NP)) begin
            item_q <= item_q + (ItemW + 1)'(1);
          end
          if (share_end_q) begin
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
  assign guar_o    = guar_q;
  assign surplus_o = surplus_q;
  assign mul_a_o   = m0_recip_q;
  assign mul_b_o   = m0_res_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  a_tot_never_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a3_valid_q |-> !tot_diff[PwrW]);

  a_guar_never_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a5_valid_q |-> !guar_diff[PwrW]);

  a_counted_before_shares :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StShare |-> walk_q == (CoreW + 1)'(NC));

  a_lanes_divide :
  assert property (@(posedge clk_i) Beats * Lanes == NC);
`endif

endmodule
