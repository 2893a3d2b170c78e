// Allocator conservation proof harness

// Split the proof in four tasks that each assume what the ones before them
// proved. Task phases proves the phase, stage, floor and reservation
// invariants and the statement on the core budgets, task serial the sums of
// the strict phase, task surplus the sums of the surplus phase, and task
// prove the statement on the partition budgets. A check that a task leaves
// to a later one is compiled as a cover, which a prove task drops.
`ifdef KPC_FV_PARTITION
`define KPC_FV_HEAD_CHECK(name, expr) name : assume (expr)
`define KPC_FV_MID_CHECK(name, expr) name : assume (expr)
`define KPC_FV_TAIL_CHECK(name, expr) name : assume (expr)
`define KPC_FV_LAST_CHECK(name, expr) name : assert (expr)
`elsif KPC_FV_SURPLUS
`define KPC_FV_HEAD_CHECK(name, expr) name : assume (expr)
`define KPC_FV_MID_CHECK(name, expr) name : assume (expr)
`define KPC_FV_TAIL_CHECK(name, expr) name : assert (expr)
`define KPC_FV_LAST_CHECK(name, expr) name : cover (expr)
`elsif KPC_FV_SERIAL
`define KPC_FV_HEAD_CHECK(name, expr) name : assume (expr)
`define KPC_FV_MID_CHECK(name, expr) name : assert (expr)
`define KPC_FV_TAIL_CHECK(name, expr) name : cover (expr)
`define KPC_FV_LAST_CHECK(name, expr) name : cover (expr)
`elsif KPC_FV_PHASES
`define KPC_FV_HEAD_CHECK(name, expr) name : assert (expr)
`define KPC_FV_MID_CHECK(name, expr) name : cover (expr)
`define KPC_FV_TAIL_CHECK(name, expr) name : cover (expr)
`define KPC_FV_LAST_CHECK(name, expr) name : cover (expr)
`else
`define KPC_FV_HEAD_CHECK(name, expr) name : assert (expr)
`define KPC_FV_MID_CHECK(name, expr) name : assert (expr)
`define KPC_FV_TAIL_CHECK(name, expr) name : assert (expr)
`define KPC_FV_LAST_CHECK(name, expr) name : assert (expr)
`endif

module kpc_alloc_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumPart = 2,
    parameter int unsigned NumCore = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     period_i,
    input logic                     cap_en_i,
    input policy_e                  policy_i,
    input logic       [        3:0] parts_in_use_i,
    input pwr_t                     socket_limit_i,
    input logic       [        7:0] headroom_i,
    input part_regs_t [NumPart-1:0] part_i,
    input part_idx_t  [NumCore-1:0] core_map_i,
    input pwr_t                     plat_pwr_limit_i,
    input logic                     avg_valid_i,
    input pwr_core_t  [NumCore-1:0] core_avg_i,
    input pwr_t                     dom_cap_i,
    input pwr_t                     dom_sust_pwr_i,
    input pwr_core_t  [NumCore-1:0] core_leak_i,
    input pwr_t                     die_limit_i,
    input logic                     cut_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore, NumPart);
  localparam int unsigned SumW = PwrW + 2;
  localparam int unsigned PartW = (NumPart > 1) ? $clog2(NumPart) : 1;

  tick_t                    tick;
  glob_regs_t               glob;
  logic                     busy;
  logic                     done;
  logic                     cut_done;
  pwr_t       [NumPart-1:0] part_budget;
  pwr_core_t  [NumCore-1:0] core_budget;
  logic                     socket_oversub;
  logic       [        0:0] dom_oversub;
  logic                     map_error;

  // Build the register views, unread fields at zero
  always_comb begin
    tick = '0;
    tick.period = period_i;
    glob = '0;
    glob.cap_en = cap_en_i;
    glob.policy = policy_i;
    glob.parts_in_use = parts_in_use_i;
    glob.socket_limit = socket_limit_i;
    glob.headroom = headroom_i;
  end

  kpc_alloc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tick_i          (tick),
      .glob_i          (glob),
      .part_i          (part_i),
      .core_map_i      (core_map_i),
      .plat_pwr_limit_i(plat_pwr_limit_i),
      .avg_valid_i     (avg_valid_i),
      .core_avg_i      (core_avg_i),
      .dom_cap_i       (dom_cap_i),
      .dom_sust_pwr_i  (dom_sust_pwr_i),
      .core_leak_i     (core_leak_i),
      .die_limit_i     (die_limit_i),
      .cut_i           (cut_i),
      .busy_o          (busy),
      .done_o          (done),
      .cut_done_o      (cut_done),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error),
      .claim_guar_o    (),
      .claim_total_o   ()
  );

  // Accept a cut while capping is enabled once a boundary allocation has published and no
  // strobe has come since
  logic ready_q;
  logic cut_go;

  assign cut_go = cut_i && cap_en_i && (ready_q || done) && !busy && !period_i;

  // Track the previous cycle
  logic                     first_q = 1'b1;
  logic                     start_q;
  logic                     cut_q;
  logic                     period_q;
  policy_e                  policy_q;
  logic       [        3:0] parts_in_use_q;
  pwr_t                     socket_limit_q;
  logic       [        7:0] headroom_q;
  part_regs_t [NumPart-1:0] part_q;
  part_idx_t  [NumCore-1:0] core_map_q;
  pwr_core_t  [NumCore-1:0] core_avg_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    start_q <= ((period_i && cap_en_i) || cut_go) && rst_ni;
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else if ((period_i && cap_en_i) || cut_go) begin
      cut_q <= cut_go;
    end
    period_q       <= period_i;
    policy_q       <= policy_i;
    parts_in_use_q <= parts_in_use_i;
    socket_limit_q <= socket_limit_i;
    headroom_q     <= headroom_i;
    part_q         <= part_i;
    core_map_q     <= core_map_i;
    core_avg_q     <= core_avg_i;
  end

  // Record the limits and the cap of the running allocation
  pwr_t plat_q;
  pwr_t limit_q;
  pwr_t cap_q;
  pwr_t sust_q;
  logic ran_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ran_q   <= 1'b0;
      plat_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      if ((period_i && cap_en_i) || cut_go) begin
        plat_q <= (die_limit_i < plat_pwr_limit_i) ? die_limit_i : plat_pwr_limit_i;
      end
      if (period_i) begin
        ready_q <= 1'b0;
      end else if (done) begin
        ready_q <= 1'b1;
      end
      if (start_q) begin
        ran_q   <= 1'b1;
        limit_q <= (socket_limit_i < plat_q) ? socket_limit_i : plat_q;
      end
      if (start_q && !cut_q) begin
        cap_q  <= dom_cap_i;
        sust_q <= dom_sust_pwr_i;
      end
    end
  end

  // Constrain reset, strobes and the active register copies. Every map
  // entry is legal input, including one that names no partition.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (busy) begin
      assume (!period_i);
      assume (!cut_i);
    end
    // Active copies load only on the edge after a period strobe
    if (!first_q && !period_q) begin
      assume (policy_i == policy_q);
      assume (parts_in_use_i == parts_in_use_q);
      assume (socket_limit_i == socket_limit_q);
      assume (headroom_i == headroom_q);
      assume (part_i == part_q);
      assume (core_map_i == core_map_q);
    end
    if (!first_q && !avg_valid_i) begin
      assume (core_avg_i == core_avg_q);
    end
  end

  // Form the floor claims of the specification
  logic [NumPart-1:0] in_use;
  logic [NumPart-1:0] has_core;
  pwr_t [NumPart-1:0] demand;
  pwr_t [NumPart-1:0] claim;
  logic [   SumW-1:0] claim_sum;
  logic               claims_fit;

  always_comb begin
    claim_sum = '0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      in_use[p]   = p < 32'(parts_in_use_i);
      has_core[p] = 1'b0;
      for (int unsigned c = 0; c < NumCore; c++) begin
        if (32'(core_map_i[c]) == p) begin
          has_core[p] = 1'b1;
        end
      end
      demand[p] = (in_use[p] && has_core[p]) ? part_i[p].demand : '0;
      claim[p]  = (demand[p] < part_i[p].guarantee) ? demand[p] : part_i[p].guarantee;
      if (policy_i == PolicyHardCap && part_i[p].cap < claim[p]) begin
        claim[p] = part_i[p].cap;
      end
      claim_sum = claim_sum + SumW'(claim[p]);
    end
  end

  assign claims_fit = claim_sum <= SumW'(limit_q);

  // Sum the published budgets and the domain bound
  logic [   SumW-1:0]           socket_sum;
  logic [NumPart-1:0][SumW-1:0] part_sum;
  logic [   SumW-1:0]           dom_sum;
  logic [   SumW-1:0]           guar_sum;
  logic [   SumW-1:0]           rail;
  logic [   SumW-1:0]           dom_bound;
  logic                         stray;

  always_comb begin
    socket_sum = SumW'(u_dut.unmapped_res_q);
    part_sum   = '0;
    dom_sum    = '0;
    guar_sum   = '0;
    stray      = 1'b0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      socket_sum = socket_sum + SumW'(part_budget[p]);
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_sum  = dom_sum + SumW'(core_budget[c]);
      guar_sum = guar_sum + SumW'(u_dut.core_guar[c]);
      if (32'(core_map_i[c]) < NumPart && 4'(core_map_i[c]) < parts_in_use_i) begin
        part_sum[PartW'(core_map_i[c])] = part_sum[PartW'(core_map_i[c])] + SumW'(core_budget[c]);
      end else if (core_budget[c] != '0) begin
        stray = 1'b1;
      end
    end
    // Bound the domain by max(C, min(Q, max(C, S)))
    rail = (cap_q > sust_q) ? SumW'(cap_q) : SumW'(sust_q);
    dom_bound = (guar_sum < rail) ? guar_sum : rail;
    if (SumW'(cap_q) > dom_bound) begin
      dom_bound = SumW'(cap_q);
    end
  end

  // Check conservation and the guarantees at every publication, of a boundary allocation or
  // of a cut
  always_comb begin
    if (rst_ni && (done || cut_done)) begin
      `KPC_FV_HEAD_CHECK(a_done_after_start, ran_q);
      `KPC_FV_HEAD_CHECK(a_one_publish, !(done && cut_done));
      `KPC_FV_HEAD_CHECK(a_publish_kind, cut_done == cut_q);
      `KPC_FV_LAST_CHECK(a_socket_sum, socket_sum <= SumW'(limit_q));
      `KPC_FV_HEAD_CHECK(a_dom_sum, dom_sum <= dom_bound);
      `KPC_FV_HEAD_CHECK(a_unmapped_zero, !stray);
    end
    if (!rst_ni) begin
      `KPC_FV_HEAD_CHECK(a_reset_quiet, !busy && !done);
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    always_comb begin
      if (rst_ni && (done || cut_done)) begin
        `KPC_FV_HEAD_CHECK(a_part_sum, part_sum[p] <= SumW'(part_budget[p]));
      end
      if (rst_ni && (done || cut_done) && claims_fit) begin
        `KPC_FV_LAST_CHECK(a_guarantee, part_budget[p] >= claim[p]);
      end
    end
  end

  // Reach publications with fitting guarantees, reserved power and a capped domain
  always_comb begin
    if (rst_ni) begin
      c_done : cover (done && part_budget != '0 && claims_fit && claim_sum != '0);
      c_reserved : cover (done && u_dut.unmapped_res_q != '0 && part_budget != '0);
      c_dom_capped : cover (done && dom_oversub[0] && core_budget != '0);
      c_cut : cover (cut_done && part_budget != '0 && u_dut.limit_q < socket_limit_i);
    end
  end

  // Stage contracts. Each stage is proved alone against the contract in its
  // own harness. Here the stages are black boxes whose outputs are free
  // except for the contract, assumed for what a stage returns and asserted
  // for what it is given.
  logic                       search_run_q;
  logic                       core_run_q;
  logic                       core_quiet_q;
  logic                       dom_run_q;

  pwr_t                       eng_budget_prev_q;
  shift_t                     eng_shift_prev_q;
  pwr_t         [NumPart-1:0] eng_claim_prev_q;
  part_weight_t [NumPart-1:0] eng_weight_prev_q;
  logic                       eng_floor_prev_q;
  shift_t                     eng_claim_shift_prev_q;
  logic         [NumCore-1:0] member_prev_q;
  pwr_t         [NumPart-1:0] budget_prev_q;
  pwr_t         [NumPart-1:0] floor_prev_q;
  pwr_core_t    [NumCore-1:0] guar_prev_q;
  pwr_core_t    [NumCore-1:0] surplus_prev_q;
  pwr_t                       dom_cap_prev_q;
  pwr_t                       dom_sust_prev_q;

  always_ff @(posedge clk_i) begin
    eng_budget_prev_q <= u_dut.eng_budget_q;
    eng_shift_prev_q <= u_dut.eng_shift_q;
    eng_claim_prev_q <= u_dut.eng_claim_q;
    eng_weight_prev_q <= u_dut.part_weight;
    eng_floor_prev_q <= u_dut.eng_floor_q;
    eng_claim_shift_prev_q <= u_dut.eng_claim_shift_q;
    member_prev_q <= u_dut.member_q;
    budget_prev_q <= u_dut.budget_q;
    floor_prev_q <= u_dut.floor_q;
    guar_prev_q <= u_dut.core_guar;
    surplus_prev_q <= u_dut.core_surplus;
    dom_cap_prev_q <= u_dut.dom_cap_q[0];
    dom_sust_prev_q <= u_dut.dom_sust_q[0];
    core_quiet_q      <= rst_ni && (!core_run_q || u_dut.core_done) && !u_dut.start &&
        !u_dut.core_start_q;
    if (!rst_ni || u_dut.start || u_dut.eng_done) begin
      search_run_q <= 1'b0;
    end else if (u_dut.eng_start_q) begin
      search_run_q <= 1'b1;
    end
    if (!rst_ni || u_dut.start || u_dut.core_done) begin
      core_run_q <= 1'b0;
    end else if (u_dut.core_start_q) begin
      core_run_q <= 1'b1;
    end
    if (!rst_ni || u_dut.start || u_dut.dom_done) begin
      dom_run_q <= 1'b0;
    end else if (u_dut.core_done) begin
      dom_run_q <= 1'b1;
    end
  end

  // Record the streamed search grants and the budget they leave
  pwr_t [NumPart-1:0] eng_grant_q;
  logic [NumPart-1:0] eng_granted_q;
  pwr_t               eng_left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_dut.eng_start_q) begin
      eng_grant_q   <= '0;
      eng_granted_q <= '0;
      eng_left_q    <= u_dut.eng_budget_q;
    end else if (u_dut.eng_grant_valid) begin
      eng_grant_q[PartW'(u_dut.eng_grant_idx)]   <= u_dut.eng_grant;
      eng_granted_q[PartW'(u_dut.eng_grant_idx)] <= 1'b1;
      eng_left_q                                 <= eng_left_q - u_dut.eng_grant;
    end
  end

  // Search contract
  logic [SumW-1:0] eng_claim_sum;
  logic [SumW-1:0] eng_grant_sum;

  always_comb begin
    eng_claim_sum = '0;
    eng_grant_sum = SumW'(eng_left_q);
    for (int unsigned p = 0; p < NumPart; p++) begin
      eng_claim_sum = eng_claim_sum + SumW'(u_dut.eng_claim_q[p]);
      eng_grant_sum = eng_grant_sum + SumW'(eng_grant_q[p]);
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      if (u_dut.eng_start_q) begin
        `KPC_FV_HEAD_CHECK(s_start_idle, !search_run_q && !u_dut.start);
      end
      if (search_run_q) begin
        `KPC_FV_HEAD_CHECK(s_operands_held,
                           u_dut.eng_budget_q == eng_budget_prev_q && u_dut.eng_shift_q == eng_shift_prev_q &&
                u_dut.eng_claim_q == eng_claim_prev_q && u_dut.part_weight == eng_weight_prev_q &&
                u_dut.eng_floor_q == eng_floor_prev_q &&
                u_dut.eng_claim_shift_q == eng_claim_shift_prev_q);
      end
      if (u_dut.eng_start_q || search_run_q) begin
        `KPC_FV_HEAD_CHECK(s_shift_range, u_dut.eng_shift_q <= shift_t'(24));
      end
    end
    if (rst_ni && u_dut.eng_grant_valid) begin
      assume (search_run_q);
      assume (32'(u_dut.eng_grant_idx) < NumPart);
      assume (!eng_granted_q[PartW'(u_dut.eng_grant_idx)]);
      assume (u_dut.eng_grant <= eng_left_q);
    end
    if (rst_ni && u_dut.eng_done) begin
      assume (search_run_q);
      assume (eng_granted_q == '1);
      assume (u_dut.eng_remain == eng_left_q);
      assume (u_dut.eng_fit == (eng_claim_sum <= SumW'(u_dut.eng_budget_q)));
      if (eng_claim_sum <= SumW'(u_dut.eng_budget_q)) begin
        assume (eng_grant_q == u_dut.eng_claim_q);
      end
    end
  end

  // Core stage contract
  logic [NumPart-1:0][SumW-1:0] core_total;
  logic                         core_stray;

  always_comb begin
    core_total = '0;
    core_stray = 1'b0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (u_dut.member_q[c]) begin
        core_total[PartW'(core_map_i[c])] = core_total[PartW'(core_map_i[c])] +
            SumW'(u_dut.core_guar[c]) + SumW'(u_dut.core_surplus[c]);
      end else if (u_dut.core_guar[c] != '0 || u_dut.core_surplus[c] != '0) begin
        core_stray = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      if (u_dut.core_start_q) begin
        `KPC_FV_HEAD_CHECK(k_start_idle, !core_run_q && !u_dut.start);
      end
      if (core_run_q) begin
        `KPC_FV_HEAD_CHECK(k_operands_held,
                           core_map_i == core_map_q && u_dut.member_q == member_prev_q &&
                u_dut.budget_q == budget_prev_q && u_dut.floor_q == floor_prev_q);
      end
    end
    if (rst_ni && u_dut.core_done) begin
      assume (core_run_q);
      assume (!core_stray);
      for (int unsigned p = 0; p < NumPart; p++) begin
        assume (core_total[p] <= SumW'(u_dut.budget_q[p]));
      end
    end
    if (rst_ni && core_quiet_q) begin
      assume (u_dut.core_guar == guar_prev_q && u_dut.core_surplus == surplus_prev_q);
    end
  end

  // Domain stage contract
  logic [SumW-1:0] dom_out_sum;
  logic [SumW-1:0] dom_guar_sum;
  logic [SumW-1:0] dom_rail;
  logic [SumW-1:0] dom_limit;

  always_comb begin
    dom_out_sum  = '0;
    dom_guar_sum = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_out_sum  = dom_out_sum + SumW'(u_dut.dom_budget[c]);
      dom_guar_sum = dom_guar_sum + SumW'(u_dut.core_guar[c]);
    end
    dom_rail = (u_dut.dom_cap_q[0] > u_dut.dom_sust_q[0]) ? SumW'(u_dut.dom_cap_q[0]) :
        SumW'(u_dut.dom_sust_q[0]);
    dom_limit = (dom_guar_sum < dom_rail) ? dom_guar_sum : dom_rail;
    if (SumW'(u_dut.dom_cap_q[0]) > dom_limit) begin
      dom_limit = SumW'(u_dut.dom_cap_q[0]);
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      if (u_dut.core_done) begin
        `KPC_FV_HEAD_CHECK(d_start_idle, !dom_run_q && !u_dut.start);
      end
      if (dom_run_q) begin
        `KPC_FV_HEAD_CHECK(d_operands_held,
                           u_dut.core_guar == guar_prev_q && u_dut.core_surplus == surplus_prev_q &&
                u_dut.dom_cap_q[0] == dom_cap_prev_q && u_dut.dom_sust_q[0] == dom_sust_prev_q);
      end
    end
    if (rst_ni && u_dut.dom_done) begin
      assume (dom_run_q);
      assume (dom_out_sum <= dom_limit);
      for (int unsigned c = 0; c < NumCore; c++) begin
        assume (17'(u_dut.dom_budget[c]) <= 17'(u_dut.core_guar[c]) + 17'(u_dut.core_surplus[c]));
      end
    end
  end

  // Name the allocator phases
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StSetupLimit = 4'd1;
  localparam logic [3:0] StSetupClaim = 4'd2;
  localparam logic [3:0] StSetupWeight = 4'd3;
  localparam logic [3:0] StFloor = 4'd4;
  localparam logic [3:0] StReserveWait = 4'd5;
  localparam logic [3:0] StReserve = 4'd6;
  localparam logic [3:0] StSurplusSetup = 4'd7;
  localparam logic [3:0] StSurplus = 4'd8;
  localparam logic [3:0] StStrict = 4'd9;
  localparam logic [3:0] StCore = 4'd10;
  localparam logic [3:0] StDomain = 4'd11;

  logic [        3:0] phase;
  logic               published;
  logic               serial_phase;
  logic               serial_phase_end;
  logic [NumCore-1:0] member_ok;
  logic [NumPart-1:0] reserved;
  logic [   SumW-1:0] floor_sum;
  logic [   SumW-1:0] handed_sum;
  logic [   SumW-1:0] reserve_sum;

  assign phase = 4'(u_dut.state_q);
  assign published = (phase == StIdle) && (done || cut_done);
  assign serial_phase = (phase == StReserve) || (phase == StStrict);
  assign serial_phase_end = (phase == StSurplusSetup) || (phase == StStrict) ||
      (phase == StSurplus && u_dut.eng_start_q);

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      member_ok[c] = u_dut.member_q[c] ==
          (32'(core_map_i[c]) < NumPart && 4'(core_map_i[c]) < parts_in_use_i);
    end
  end

  // Count a partition as reserved once its grant has been written, and sum
  // what the phases after the floor have handed out
  always_comb begin
    floor_sum   = SumW'(u_dut.floor_remain_q);
    handed_sum  = SumW'(u_dut.unmapped_res_q);
    reserve_sum = SumW'(u_dut.unmapped_res_q) + SumW'(u_dut.serial_remain_q);
    for (int unsigned p = 0; p < NumPart; p++) begin
      reserved[p] = (32'(u_dut.serial_step_q) > p) &&
          !(u_dut.serial_valid_q && 32'(u_dut.serial_part_q) == p);
      floor_sum = floor_sum + SumW'(u_dut.floor_q[p]);
      handed_sum = handed_sum + SumW'(u_dut.budget_q[p]) - SumW'(u_dut.floor_q[p]);
      if (reserved[p]) begin
        reserve_sum = reserve_sum + SumW'(u_dut.budget_q[p]) - SumW'(u_dut.floor_q[p]);
      end
    end
  end

  // Relate the phase results to the recorded limit. These invariants are
  // proved like the assertions above and make the whole set inductive.
  always_comb begin
    if (rst_ni && !first_q) begin
      `KPC_FV_HEAD_CHECK(i_busy, busy == (phase != StIdle));
      `KPC_FV_HEAD_CHECK(i_phase_range, phase <= StDomain);
      `KPC_FV_HEAD_CHECK(i_shift, u_dut.eng_shift_q <= shift_t'(24));
      if (done || cut_done) begin
        `KPC_FV_HEAD_CHECK(i_done_idle, phase == StIdle && ran_q);
      end
      `KPC_FV_HEAD_CHECK(i_cut_run, u_dut.cut_run_q == cut_q);
      `KPC_FV_HEAD_CHECK(i_cut_ready, u_dut.cut_ready_q == (ready_q || done));
      if (ready_q || cut_q) begin
        `KPC_FV_HEAD_CHECK(i_cut_ran, ran_q);
      end
      if (u_dut.cut_ready_q || (phase == StSetupLimit && cut_q)) begin
        `KPC_FV_HEAD_CHECK(i_cut_member, &member_ok);
      end
      if (search_run_q) begin
        `KPC_FV_HEAD_CHECK(i_search_phase, phase == StFloor || phase == StSurplus);
      end
      if (u_dut.eng_start_q) begin
        `KPC_FV_HEAD_CHECK(i_search_start, phase == StFloor || phase == StSurplus);
      end
      if (phase == StFloor || phase == StSurplus) begin
        `KPC_FV_HEAD_CHECK(i_search_running, search_run_q || u_dut.eng_start_q);
      end
      if (search_run_q) begin
        `KPC_FV_HEAD_CHECK(i_search_left, eng_grant_sum == SumW'(u_dut.eng_budget_q));
      end
      if (core_run_q) begin
        `KPC_FV_HEAD_CHECK(i_core_phase, phase == StCore);
      end
      if (u_dut.core_start_q) begin
        `KPC_FV_HEAD_CHECK(i_core_start, phase == StCore);
      end
      if (phase == StCore) begin
        `KPC_FV_HEAD_CHECK(i_core_running, core_run_q || u_dut.core_start_q);
      end
      if (dom_run_q) begin
        `KPC_FV_HEAD_CHECK(i_dom_phase, phase == StDomain);
      end
      if (phase == StDomain) begin
        `KPC_FV_HEAD_CHECK(i_dom_running, dom_run_q);
      end
      if (phase != StIdle && phase != StSetupLimit) begin
        `KPC_FV_HEAD_CHECK(i_ran, ran_q);
        `KPC_FV_HEAD_CHECK(i_member, &member_ok);
      end
      `KPC_FV_HEAD_CHECK(i_start, start_q == (phase == StSetupLimit));
      `KPC_FV_HEAD_CHECK(i_plat, plat_q == u_dut.ext_limit_q);
      if (ran_q) begin
        `KPC_FV_HEAD_CHECK(i_limit,
                           limit_q == u_dut.limit_q && cap_q == u_dut.dom_cap_q[0] &&
                sust_q == u_dut.dom_sust_q[0]);
      end
      if (phase == StSurplus) begin
        `KPC_FV_HEAD_CHECK(i_surplus_policy, policy_i != PolicyStrict);
      end
      if (phase == StStrict) begin
        `KPC_FV_HEAD_CHECK(i_strict_policy, policy_i == PolicyStrict);
      end
    end
  end

  // Carry the claims from the setup steps to the floor search
  for (genvar p = 0; p < NumPart; p++) begin : g_claim
    always_comb begin
      if (rst_ni && !first_q) begin
        if (phase >= StSetupClaim || published || u_dut.cut_ready_q ||
            (phase == StSetupLimit && cut_q)) begin
          `KPC_FV_HEAD_CHECK(i_demand, u_dut.demand_q[p] == demand[p]);
        end
        if (phase == StSetupWeight || phase == StFloor || phase == StReserveWait) begin
          `KPC_FV_HEAD_CHECK(i_floor_claim, u_dut.eng_claim_q[p] == claim[p]);
        end
        if (phase >= StReserveWait || published) begin
          if (claims_fit) begin
            `KPC_FV_HEAD_CHECK(i_floor_fit, u_dut.floor_q[p] == claim[p]);
          end
        end
        if (phase == StFloor && search_run_q && eng_granted_q[p]) begin
          `KPC_FV_HEAD_CHECK(i_floor_granted, u_dut.floor_q[p] == eng_grant_q[p]);
        end
        if (!eng_granted_q[p]) begin
          `KPC_FV_HEAD_CHECK(i_eng_ungranted, eng_grant_q[p] == '0);
        end
        if (phase == StReserve && reserved[p]) begin
          `KPC_FV_HEAD_CHECK(i_reserved_floor, u_dut.budget_q[p] >= u_dut.floor_q[p]);
        end
        if (serial_phase_end) begin
          `KPC_FV_MID_CHECK(i_serial_floor, u_dut.budget_q[p] >= u_dut.floor_q[p]);
        end
        if (phase == StSurplus && !u_dut.eng_start_q) begin
          `KPC_FV_TAIL_CHECK(i_above_floor, u_dut.budget_q[p] >= u_dut.floor_q[p]);
        end
        if (phase >= StCore || published) begin
          `KPC_FV_LAST_CHECK(i_budget_floor, u_dut.budget_q[p] >= u_dut.floor_q[p]);
        end
      end
    end
  end

  // Carry the sums through the partition phases
  always_comb begin
    if (rst_ni && !first_q) begin
      if (phase == StFloor) begin
        `KPC_FV_HEAD_CHECK(i_floor_operands,
                           u_dut.eng_budget_q == u_dut.limit_q && u_dut.eng_floor_q);
      end
      if (!serial_phase) begin
        `KPC_FV_HEAD_CHECK(i_serial_quiet, !u_dut.serial_valid_q);
      end
      if (serial_phase) begin
        `KPC_FV_HEAD_CHECK(i_serial_step, 32'(u_dut.serial_step_q) <= NumPart);
      end
      if (phase == StReserve && u_dut.serial_valid_q) begin
        `KPC_FV_HEAD_CHECK(i_reserve_order, u_dut.serial_step_q == 2'(u_dut.serial_part_q) + 2'd1);
      end
      if (phase >= StReserveWait || published) begin
        `KPC_FV_HEAD_CHECK(i_floor_sum, floor_sum == SumW'(u_dut.limit_q));
      end
      if (phase == StReserve) begin
        `KPC_FV_HEAD_CHECK(i_reserve_sum, reserve_sum == SumW'(u_dut.floor_remain_q));
      end
      if (serial_phase_end) begin
        `KPC_FV_MID_CHECK(i_serial_sum,
                          handed_sum + SumW'(u_dut.serial_remain_q) == SumW'(u_dut.floor_remain_q));
      end
      if (phase == StSurplus) begin
        `KPC_FV_TAIL_CHECK(i_surplus_budget, u_dut.eng_budget_q == u_dut.serial_remain_q);
      end
      if (phase == StSurplus && !u_dut.eng_start_q) begin
        `KPC_FV_TAIL_CHECK(i_surplus_sum,
                           handed_sum + SumW'(eng_left_q) == SumW'(u_dut.floor_remain_q));
      end
      if (phase >= StCore || published) begin
        `KPC_FV_LAST_CHECK(i_budget_sum, handed_sum <= SumW'(u_dut.floor_remain_q));
      end
      if (phase == StDomain || published) begin
        `KPC_FV_HEAD_CHECK(i_core_ok, !core_stray);
      end
      if (published) begin
        `KPC_FV_HEAD_CHECK(i_published, part_budget == u_dut.budget_q);
      end
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_core_ok
    always_comb begin
      if (rst_ni && !first_q && (phase == StDomain || published)) begin
        `KPC_FV_HEAD_CHECK(i_core_total, core_total[p] <= SumW'(u_dut.budget_q[p]));
      end
    end
  end

endmodule
