// Budget allocator

module kpc_alloc
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the period strobe starts an allocation
    // verilator lint_off UNUSEDSIGNAL
    input  tick_t                           tick_i,
    // verilator lint_on UNUSEDSIGNAL
    input  glob_regs_t                      glob_i,
    input  part_regs_t [  Cfg.NumParts-1:0] part_i,
    input  part_idx_t  [  Cfg.NumCores-1:0] core_map_i,
    input  pwr_t                            plat_pwr_limit_i,
    input  logic                            avg_valid_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0] core_avg_i,
    input  pwr_t       [Cfg.NumDomains-1:0] dom_cap_i,
    input  pwr_t       [Cfg.NumDomains-1:0] dom_sust_pwr_i,
    input  pwr_core_t  [  Cfg.NumCores-1:0] core_leak_i,
    input  pwr_t                            die_limit_i,
    input  logic                            cut_i,
    output logic                            busy_o,
    output logic                            done_o,
    output logic                            cut_done_o,
    output pwr_t       [  Cfg.NumParts-1:0] part_budget_o,
    output pwr_core_t  [  Cfg.NumCores-1:0] core_budget_o,
    output logic                            socket_oversub_o,
    output logic       [Cfg.NumDomains-1:0] dom_oversub_o,
    output logic                            map_error_o,
    output pwr_t                            claim_guar_o,
    output pwr_t                            claim_total_o
);

  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned IdxW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned BoundCycles = 2000;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [CoreW-1:0] core_t;
  typedef logic [CoreW:0] core_count_t;
  typedef logic [IdxW:0] step_t;
  typedef logic [$clog2(BoundCycles)+1:0] cycle_count_t;

  typedef enum logic [3:0] {
    StIdle,
    StSetupLimit,
    StSetupClaim,
    StSetupWeight,
    StFloor,
    StReserveWait,
    StReserve,
    StSurplusSetup,
    StSurplus,
    StStrict,
    StCore,
    StDomain
  } state_e;

  state_e state_q;
  logic boundary;
  logic cut_start;
  logic start;
  logic cut_run_q;
  logic cut_ready_q;
  logic busy_q;
  logic done_q;
  logic cut_done_q;

  // Allocation inputs
  pwr_t ext_limit_q;
  pwr_t limit_q;
  pwr_t [ND-1:0] dom_cap_q;
  pwr_t [ND-1:0] dom_sust_q;
  pwr_t [NP-1:0] demand_q;
  pwr_t [NP-1:0] dmin_cap_q;
  pwr_t [NP-1:0] guar_claim_q;
  logic [NP-1:0] part_on_q;
  logic [NC-1:0] member;
  logic [NC-1:0] member_q;
  logic map_error_q;
  logic [NP-1:0] in_use;
  logic [NP-1:0] has_core;
  logic hard_cap;
  logic strict;

  // Search engine operands
  logic eng_start_q;
  logic eng_floor_q;
  pwr_t eng_budget_q;
  shift_t eng_shift_q;
  shift_t eng_claim_shift_q;
  pwr_t [NP-1:0] eng_claim_q;
  part_weight_t [NP-1:0] part_weight;
  logic eng_done;
  logic eng_fit;
  logic eng_grant_valid;
  part_idx_t eng_grant_idx;
  pwr_t eng_grant;
  pwr_t eng_remain;

  // Phase results
  pwr_t [NP-1:0] floor_q;
  pwr_t floor_remain_q;
  pwr_t [NP-1:0] budget_q;
  logic oversub_q;
  logic budget_wr;
  idx_t budget_idx;
  pwr_t budget_base;
  pwr_t budget_add;

  // Leakage of the cores of each partition
  core_count_t leak_walk_q;
  pwr_cores_t [NP-1:0] leak_sum_q;

  // Serial grants, reservations in index order and strict priority in rank order
  idx_t [NP-1:0] order_pos_q;
  step_t serial_step_q;
  logic serial_valid_q;
  idx_t serial_part_q;
  pwr_t serial_claim_q;
  pwr_t serial_rest_q;
  logic serial_zero_q;
  pwr_t serial_remain_q;
  logic [PwrW:0] serial_diff;
  pwr_t serial_grant;
  pwr_t unmapped_res_q;
  pwr_t serial_leak;
  pwr_t serial_floor;
  pwr_t serial_top;

  // Die claims, one partition per cycle beside the reservations
  step_t die_step_q;
  logic die_d1_valid_q;
  pwr_t die_d1_guar_q;
  pwr_t die_d1_leak_q;
  pwr_t die_d1_top_q;
  logic die_d2_valid_q;
  pwr_t die_d2_guar_q;
  pwr_t die_d2_total_q;
  pwr_t die_guar_q;
  pwr_t die_total_q;
  logic [PwrW:0] die_guar_sum;
  logic [PwrW:0] die_total_sum;
  logic reserve_go;

  // Core and domain phases
  pwr_core_t [NC-1:0] core_claim;
  logic claims_ready;
  logic core_start_q;
  logic core_done;
  pwr_cores_t unmapped;
  pwr_core_t [NC-1:0] core_guar;
  pwr_core_t [NC-1:0] core_surplus;
  logic dom_done;
  pwr_core_t [NC-1:0] dom_budget;
  logic [ND-1:0] dom_oversub;

  // Shared multiplier
  eng_weight_t eng_mul_a;
  pwr_t eng_mul_b;
  eng_weight_t core_mul_a;
  pwr_t core_mul_b;
  eng_weight_t mul_a;
  pwr_t mul_b;
  mul_prod_t mul_p;

  shift_t claim_shift;
  idx_t [NP-1:0] order_pos;
  shift_t remain_bits;

  // Count significant bits
  function automatic shift_t bit_length(input pwr_t value);
    shift_t length;
    length = '0;
    for (int i = 0; i < PwrW; i++) begin
      if (value[i]) begin
        length = shift_t'(i + 1);
      end
    end
    return length;
  endfunction

  // Start a boundary allocation at the strobe, or a cut on the claims of the last one
  assign boundary = tick_i.period && glob_i.cap_en;
  assign cut_start = cut_i && glob_i.cap_en && cut_ready_q && !busy_q && !tick_i.period;
  assign start = boundary || cut_start;
  assign hard_cap = (glob_i.policy == PolicyHardCap);
  assign strict = (glob_i.policy == PolicyStrict);

  // Decode partitions in use and mapped cores
  always_comb begin
    in_use   = '0;
    has_core = '0;
    for (int p = 0; p < NP; p++) begin
      in_use[p] = (p < int'(glob_i.parts_in_use));
    end
    for (int c = 0; c < NC; c++) begin
      for (int p = 0; p < NP; p++) begin
        if (core_map_i[c] == part_idx_t'(p)) begin
          has_core[p] = 1'b1;
        end
      end
    end
  end

  // A reduced build has no partition at or above NP, so such an entry maps nowhere
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      member[c] = (int'(core_map_i[c]) < int'(glob_i.parts_in_use)) && (int'(core_map_i[c]) < NP);
    end
  end

  // Sample the platform and die limits at the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_limit_q <= '0;
    end else if (start) begin
      ext_limit_q <= (die_limit_i < plat_pwr_limit_i) ? die_limit_i : plat_pwr_limit_i;
    end
  end

  // Mark a run as a cut, and keep the claims of a published boundary allocation for cuts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_run_q   <= 1'b0;
      cut_ready_q <= 1'b0;
    end else begin
      if (start) begin
        cut_run_q <= cut_start;
      end
      if (boundary || (tick_i.period && !glob_i.cap_en)) begin
        cut_ready_q <= 1'b0;
      end else if ((state_q == StDomain) && dom_done && !cut_run_q) begin
        cut_ready_q <= 1'b1;
      end
    end
  end

  // Read the active registers after the strobe, and only the limit in a cut
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q     <= '0;
      dom_cap_q   <= '0;
      dom_sust_q  <= '0;
      demand_q    <= '0;
      part_on_q   <= '0;
      member_q    <= '0;
      map_error_q <= 1'b0;
    end else begin
      if (state_q == StSetupLimit) begin
        limit_q <= (glob_i.socket_limit < ext_limit_q) ? glob_i.socket_limit : ext_limit_q;
      end
      if ((state_q == StSetupLimit) && !cut_run_q) begin
        dom_cap_q   <= dom_cap_i;
        dom_sust_q  <= dom_sust_pwr_i;
        map_error_q <= 1'b0;
        for (int p = 0; p < NP; p++) begin
          part_on_q[p] <= in_use[p] && has_core[p];
          demand_q[p]  <= (in_use[p] && has_core[p]) ? part_i[p].demand : '0;
        end
        for (int c = 0; c < NC; c++) begin
          member_q[c] <= member[c];
          if (!member[c]) begin
            map_error_q <= 1'b1;
          end
        end
      end

    end
  end

  // Normalize the floor claims to 16-bit engine weights
  always_comb begin
    pwr_t   claim_or;
    shift_t length;
    claim_or = '0;
    for (int p = 0; p < NP; p++) begin
      claim_or = claim_or | eng_claim_q[p];
    end
    length = bit_length(claim_or);
    claim_shift = (length > shift_t'(EngWeightW)) ? (length - shift_t'(EngWeightW)) : '0;
  end

  assign remain_bits = bit_length(serial_remain_q);

  // Rank the partitions for strict priority, ties by index
  always_comb begin
    order_pos = '0;
    for (int p = 0; p < NP; p++) begin
      for (int q = 0; q < NP; q++) begin
        if ((part_i[q].rank < part_i[p].rank) || ((part_i[q].rank == part_i[p].rank) && (q < p)))
        begin
          order_pos[p] = order_pos[p] + idx_t'(1);
        end
      end
    end
  end

  // Load the engine for each phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_start_q       <= 1'b0;
      eng_floor_q       <= 1'b0;
      eng_budget_q      <= '0;
      eng_shift_q       <= '0;
      eng_claim_shift_q <= '0;
      eng_claim_q       <= '0;
      dmin_cap_q        <= '0;
      guar_claim_q      <= '0;
      order_pos_q       <= '0;
    end else begin
      eng_start_q <= 1'b0;

      // Floor claims, bounded by the cap in hard-cap mode
      if (state_q == StSetupClaim) begin
        for (int p = 0; p < NP; p++) begin
          pwr_t claim;
          claim = (demand_q[p] < part_i[p].guarantee) ? demand_q[p] : part_i[p].guarantee;
          if (hard_cap && (part_i[p].cap < claim)) begin
            claim = part_i[p].cap;
          end
          eng_claim_q[p] <= claim;
          dmin_cap_q[p]  <= (demand_q[p] < part_i[p].cap) ? demand_q[p] : part_i[p].cap;
        end
      end

      // Guarantees of the partitions taking part, whatever they demand
      if (state_q == StSetupClaim) begin
        for (int p = 0; p < NP; p++) begin
          pwr_t guar;
          guar = part_i[p].guarantee;
          if (hard_cap && (part_i[p].cap < guar)) begin
            guar = part_i[p].cap;
          end
          guar_claim_q[p] <= part_on_q[p] ? guar : '0;
        end
      end

      if (state_q == StSetupWeight) begin
        eng_start_q       <= 1'b1;
        eng_floor_q       <= 1'b1;
        eng_budget_q      <= limit_q;
        eng_shift_q       <= shift_t'(PwrW) - claim_shift;
        eng_claim_shift_q <= claim_shift;
      end

      if (serial_valid_q && (state_q == StReserve)) begin
        if (serial_zero_q || (serial_rest_q <= serial_grant)) begin
          eng_claim_q[serial_part_q] <= '0;
        end else begin
          eng_claim_q[serial_part_q] <= serial_rest_q - serial_grant;
        end
      end

      if (state_q == StSurplusSetup) begin
        eng_start_q  <= !strict;
        eng_floor_q  <= 1'b0;
        eng_budget_q <= serial_remain_q;
        eng_shift_q  <= shift_t'(PwrW) - remain_bits;
        order_pos_q  <= order_pos;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      part_weight[p] = part_i[p].weight;
    end
  end

  kpc_alloc_search #(
      .Cfg(Cfg)
  ) u_search (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start),
      .start_i      (eng_start_q),
      .budget_i     (eng_budget_q),
      .shift_i      (eng_shift_q),
      .claim_i      (eng_claim_q),
      .weight_i     (part_weight),
      .floor_i      (eng_floor_q),
      .claim_shift_i(eng_claim_shift_q),
      .done_o       (eng_done),
      .fit_o        (eng_fit),
      .grant_valid_o(eng_grant_valid),
      .grant_idx_o  (eng_grant_idx),
      .grant_o      (eng_grant),
      .remain_o     (eng_remain),
      .mul_a_o      (eng_mul_a),
      .mul_b_o      (eng_mul_b),
      .mul_p_i      (mul_p)
  );

  // Sum the leakage of each partition, one core per cycle from the strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_walk_q <= core_count_t'(NC);
      leak_sum_q  <= '0;
    end else if (boundary) begin
      leak_walk_q <= '0;
      leak_sum_q  <= '0;
    end else if (leak_walk_q < core_count_t'(NC)) begin
      leak_walk_q <= leak_walk_q + core_count_t'(1);
      if (member[core_t'(leak_walk_q)]) begin
        leak_sum_q[idx_t'(core_map_i[core_t'(leak_walk_q)])] <=
            leak_sum_q[idx_t'(core_map_i[core_t'(leak_walk_q)])] +
            pwr_cores_t'(core_leak_i[core_t'(leak_walk_q)]);
      end
    end
  end

  assign reserve_go = (state_q == StReserveWait) && claims_ready &&
      (leak_walk_q == core_count_t'(NC));

  // Select the partition of this reservation step
  assign serial_leak = PwrW'(leak_sum_q[idx_t'(serial_step_q)]);
  assign serial_floor = floor_q[idx_t'(serial_step_q)];
  assign serial_top   = hard_cap ? dmin_cap_q[idx_t'(serial_step_q)] :
      demand_q[idx_t'(serial_step_q)];

  // Grant one partition per cycle through the remaining budget
  assign serial_diff = {1'b0, serial_remain_q} - {1'b0, serial_claim_q};
  assign serial_grant = serial_diff[PwrW] ? serial_remain_q : serial_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_step_q   <= '0;
      serial_valid_q  <= 1'b0;
      serial_part_q   <= '0;
      serial_claim_q  <= '0;
      serial_rest_q   <= '0;
      serial_zero_q   <= 1'b0;
      serial_remain_q <= '0;
      unmapped_res_q  <= '0;
    end else begin
      serial_valid_q <= 1'b0;

      // Reserve the power of unmapped cores first
      if (reserve_go) begin
        serial_step_q <= '0;
        if (PwrW'(unmapped) > floor_remain_q) begin
          unmapped_res_q  <= floor_remain_q;
          serial_remain_q <= '0;
        end else begin
          unmapped_res_q  <= PwrW'(unmapped);
          serial_remain_q <= floor_remain_q - PwrW'(unmapped);
        end
      end

      if ((state_q == StReserve) && (serial_step_q < step_t'(NP))) begin
        serial_step_q  <= serial_step_q + step_t'(1);
        serial_valid_q <= 1'b1;
        serial_part_q  <= idx_t'(serial_step_q);
        serial_claim_q <= (serial_leak > serial_floor) ? serial_leak - serial_floor : '0;
        serial_rest_q  <= serial_top - serial_floor;
        serial_zero_q  <= !strict && (part_i[idx_t'(serial_step_q)].weight == '0);
      end

      if (state_q == StSurplusSetup) begin
        serial_step_q <= '0;
      end

      if ((state_q == StStrict) && (serial_step_q < step_t'(NP))) begin
        serial_step_q  <= serial_step_q + step_t'(1);
        serial_valid_q <= 1'b1;
        for (int p = 0; p < NP; p++) begin
          if (order_pos_q[p] == idx_t'(serial_step_q)) begin
            serial_part_q  <= idx_t'(p);
            serial_claim_q <= eng_claim_q[p];
          end
        end
      end

      if (serial_valid_q) begin
        serial_remain_q <= serial_diff[PwrW] ? '0 : serial_diff[PwrW-1:0];
      end
    end
  end

  // Sum the guaranteed and total claims of the die, one partition per cycle from the
  // reservation check, starting from the power of unmapped cores
  assign die_guar_sum  = {1'b0, die_guar_q} + {1'b0, die_d2_guar_q};
  assign die_total_sum = {1'b0, die_total_q} + {1'b0, die_d2_total_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_step_q     <= step_t'(NP);
      die_d1_valid_q <= 1'b0;
      die_d1_guar_q  <= '0;
      die_d1_leak_q  <= '0;
      die_d1_top_q   <= '0;
      die_d2_valid_q <= 1'b0;
      die_d2_guar_q  <= '0;
      die_d2_total_q <= '0;
      die_guar_q     <= '0;
      die_total_q    <= '0;
    end else begin
      die_d1_valid_q <= 1'b0;
      die_d2_valid_q <= die_d1_valid_q;

      if (start) begin
        die_step_q <= step_t'(NP);
      end else if (reserve_go) begin
        die_step_q  <= '0;
        die_guar_q  <= PwrW'(unmapped);
        die_total_q <= PwrW'(unmapped);
      end else if (die_step_q < step_t'(NP)) begin
        die_step_q <= die_step_q + step_t'(1);
      end

      // Read one partition, its floor claim in place of its demand when it takes no surplus
      if (!start && !reserve_go && (die_step_q < step_t'(NP))) begin
        die_d1_valid_q <= 1'b1;
        die_d1_guar_q  <= guar_claim_q[idx_t'(die_step_q)];
        die_d1_leak_q  <= PwrW'(leak_sum_q[idx_t'(die_step_q)]);
        if (!strict && (part_i[idx_t'(die_step_q)].weight == '0)) begin
          die_d1_top_q <= (demand_q[idx_t'(die_step_q)] < guar_claim_q[idx_t'(die_step_q)]) ?
              demand_q[idx_t'(die_step_q)] : guar_claim_q[idx_t'(die_step_q)];
        end else begin
          die_d1_top_q <= hard_cap ? dmin_cap_q[idx_t'(die_step_q)] : demand_q[idx_t'(die_step_q)];
        end
      end

      // Cover the leakage
      die_d2_guar_q  <= (die_d1_leak_q > die_d1_guar_q) ? die_d1_leak_q : die_d1_guar_q;
      die_d2_total_q <= (die_d1_leak_q > die_d1_top_q) ? die_d1_leak_q : die_d1_top_q;

      // Add with saturation
      if (die_d2_valid_q) begin
        die_guar_q  <= die_guar_sum[PwrW] ? '1 : die_guar_sum[PwrW-1:0];
        die_total_q <= die_total_sum[PwrW] ? '1 : die_total_sum[PwrW-1:0];
      end
    end
  end

  // Collect the phase results
  always_comb begin
    budget_wr   = 1'b0;
    budget_idx  = serial_part_q;
    budget_base = budget_q[serial_part_q];
    budget_add  = serial_grant;
    if (serial_valid_q) begin
      budget_wr = 1'b1;
      if (state_q == StReserve) begin
        budget_base = floor_q[serial_part_q];
      end
    end else if (eng_grant_valid && (state_q == StSurplus)) begin
      budget_wr   = 1'b1;
      budget_idx  = idx_t'(eng_grant_idx);
      budget_base = budget_q[idx_t'(eng_grant_idx)];
      budget_add  = eng_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q        <= '0;
      floor_remain_q <= '0;
      oversub_q      <= 1'b0;
      budget_q       <= '0;
    end else begin
      if (eng_grant_valid && (state_q == StFloor)) begin
        floor_q[idx_t'(eng_grant_idx)] <= eng_grant;
      end
      if ((state_q == StFloor) && eng_done) begin
        floor_remain_q <= eng_remain;
        oversub_q      <= !eng_fit;
      end
      if (budget_wr) begin
        budget_q[budget_idx] <= budget_base + budget_add;
      end
    end
  end

  // Sequence the phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      core_start_q <= 1'b0;
    end else begin
      core_start_q <= 1'b0;
      if (start) begin
        state_q <= StSetupLimit;
      end else begin
        unique case (state_q)
          StIdle:         state_q <= StIdle;
          StSetupLimit:   state_q <= StSetupClaim;
          StSetupClaim:   state_q <= StSetupWeight;
          StSetupWeight:  state_q <= StFloor;
          StFloor:        if (eng_done) state_q <= StReserveWait;
          StReserveWait:  if (reserve_go) state_q <= StReserve;
          StReserve: begin
            if (serial_step_q == step_t'(NP) && !serial_valid_q) begin
              state_q <= StSurplusSetup;
            end
          end
          StSurplusSetup: state_q <= strict ? StStrict : StSurplus;
          StSurplus: begin
            if (eng_done) begin
              core_start_q <= 1'b1;
              state_q      <= StCore;
            end
          end
          StStrict: begin
            if (serial_step_q == step_t'(NP) && !serial_valid_q) begin
              core_start_q <= 1'b1;
              state_q      <= StCore;
            end
          end
          StCore:         if (core_done) state_q <= StDomain;
          StDomain:       if (dom_done) state_q <= StIdle;
          default:        state_q <= StIdle;
        endcase
      end
    end
  end

  kpc_alloc_claim #(
      .Cfg(Cfg)
  ) u_claim (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (boundary),
      .avg_valid_i(avg_valid_i),
      .core_avg_i (core_avg_i),
      .headroom_i (glob_i.headroom),
      .member_i   (member_q),
      .claim_o    (core_claim),
      .unmapped_o (unmapped),
      .ready_o    (claims_ready)
  );

  kpc_alloc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (start),
      .claim_i       (core_claim),
      .claims_ready_i(claims_ready),
      .start_i       (core_start_q),
      .core_map_i    (core_map_i),
      .member_i      (member_q),
      .budget_i      (budget_q),
      .floor_i       (floor_q),
      .done_o        (core_done),
      .guar_o        (core_guar),
      .surplus_o     (core_surplus),
      .mul_a_o       (core_mul_a),
      .mul_b_o       (core_mul_b),
      .mul_p_i       (mul_p)
  );

  // Share one multiplier between the partition searches and the residue shares of the core
  // phase, which never run together
  assign mul_a = (state_q == StCore) ? core_mul_a : eng_mul_a;
  assign mul_b = (state_q == StCore) ? core_mul_b : eng_mul_b;
  assign mul_p = mul_a * mul_b;

  kpc_alloc_dom #(
      .Cfg(Cfg)
  ) u_dom (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (start),
      .start_i  (core_done),
      .guar_i   (core_guar),
      .surplus_i(core_surplus),
      .cap_i    (dom_cap_q),
      .sust_i   (dom_sust_q),
      .done_o   (dom_done),
      .budget_o (dom_budget),
      .oversub_o(dom_oversub)
  );

  // Publish every result in one cycle, a boundary allocation with done_o and a cut with
  // cut_done_o
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      done_q           <= 1'b0;
      cut_done_q       <= 1'b0;
      part_budget_o    <= '0;
      core_budget_o    <= '0;
      socket_oversub_o <= 1'b0;
      dom_oversub_o    <= '0;
      map_error_o      <= 1'b0;
      claim_guar_o     <= '0;
      claim_total_o    <= '0;
    end else begin
      done_q     <= 1'b0;
      cut_done_q <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
      end else if ((state_q == StDomain) && dom_done) begin
        busy_q           <= 1'b0;
        done_q           <= !cut_run_q;
        cut_done_q       <= cut_run_q;
        part_budget_o    <= budget_q;
        core_budget_o    <= dom_budget;
        socket_oversub_o <= oversub_q;
        dom_oversub_o    <= dom_oversub;
        map_error_o      <= map_error_q;
        claim_guar_o     <= die_guar_q;
        claim_total_o    <= die_total_q;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign cut_done_o = cut_done_q;

  // Assertions
`ifndef SYNTHESIS
  pwr_t limit_pub_q;
  pwr_t unmapped_pub_q;
  pwr_t [ND-1:0] cap_pub_q;
  pwr_t [ND-1:0] sust_pub_q;
  cycle_count_t run_cycles_q;
  logic [PwrW+IdxW:0] part_sum;
  logic [NP-1:0][PwrW+1:0] core_sum;
  logic [ND-1:0][PwrW+1:0] dom_sum;
  logic [NP-1:0] part_ok;
  logic [ND-1:0] dom_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_pub_q  <= '0;
      unmapped_pub_q <= '0;
      cap_pub_q    <= '0;
      sust_pub_q   <= '0;
      run_cycles_q <= '0;
    end else begin
      if ((state_q == StDomain) && dom_done) begin
        limit_pub_q <= limit_q;
        unmapped_pub_q <= unmapped_res_q;
        cap_pub_q <= dom_cap_q;
        sust_pub_q <= dom_sust_q;
      end
      if (start) begin
        run_cycles_q <= '0;
      end else if (busy_q && (run_cycles_q != '1)) begin
        run_cycles_q <= run_cycles_q + cycle_count_t'(1);
      end
    end
  end

  always_comb begin
    part_sum = (PwrW + IdxW + 1)'(unmapped_pub_q);
    core_sum = '0;
    dom_sum  = '0;
    for (int p = 0; p < NP; p++) begin
      part_sum = part_sum + (PwrW + IdxW + 1)'(part_budget_o[p]);
    end
    for (int c = 0; c < NC; c++) begin
      for (int p = 0; p < NP; p++) begin
        if (core_map_i[c] == part_idx_t'(p)) begin
          core_sum[p] = core_sum[p] + (PwrW + 2)'(core_budget_o[c]);
        end
      end
      dom_sum[c/Cfg.CoresPerDomain] = dom_sum[c/Cfg.CoresPerDomain] + (PwrW + 2)'(core_budget_o[c]);
    end
    for (int p = 0; p < NP; p++) begin
      part_ok[p] = (core_sum[p] <= (PwrW + 2)'(part_budget_o[p]));
    end
    for (int d = 0; d < ND; d++) begin
      dom_ok[d] = (dom_sum[d] <= (PwrW + 2)'(cap_pub_q[d])) ||
          (dom_sum[d] <= (PwrW + 2)'(sust_pub_q[d]));
    end
  end

  a_socket_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_q || cut_done_q) |-> part_sum <= (PwrW + IdxW + 1)'(limit_pub_q));

  a_part_core_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q || cut_done_q) |-> &part_ok);

  a_dom_core_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q || cut_done_q) |-> &dom_ok);

  a_done_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> run_cycles_q < cycle_count_t'(BoundCycles));

  a_done_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q || cut_done_q) |-> !busy_q);

  a_one_publish :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q && cut_done_q));

  a_no_strobe_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i.period |-> !busy_q);

  a_no_cut_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> !busy_q);

  a_die_claims_summed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StDomain) && dom_done |->
      (die_step_q == step_t'(NP)) && !die_d1_valid_q && !die_d2_valid_q);

  a_surplus_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSurplus |-> serial_remain_q <= floor_remain_q);
`endif

endmodule
