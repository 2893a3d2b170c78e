// Allocator conservation proof harness

module kpc_alloc_fv
  import kpc_pkg::*;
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
    input pwr_t                     dom_cap_i
);

  localparam kpc_cfg_t Cfg = '{
      NumCores: NumCore,
      NumDomains: 1,
      CoresPerDomain: NumCore,
      NumParts: NumPart,
      NumEvents: 16,
      NumTaps: 63,
      NumSensors: 1,
      BootRatio: 20,
      WindowCycles: 400,
      PeriodWindows: 100,
      BucketWindows: 1000,
      DispatchReset: 15,
      RingDepth: 64
  };

  tick_t                    tick;
  glob_regs_t               glob;
  logic                     busy;
  logic                     done;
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
      .busy_o          (busy),
      .done_o          (done),
      .part_budget_o   (part_budget),
      .core_budget_o   (core_budget),
      .socket_oversub_o(socket_oversub),
      .dom_oversub_o   (dom_oversub),
      .map_error_o     (map_error)
  );

  // Track the previous cycle
  logic                     first_q = 1'b1;
  logic                     start_q;
  logic                     period_q;
  policy_e                  policy_q;
  logic       [        3:0] parts_in_use_q;
  pwr_t                     socket_limit_q;
  logic       [        7:0] headroom_q;
  part_regs_t [NumPart-1:0] part_q;
  part_idx_t  [NumCore-1:0] core_map_q;
  pwr_core_t  [NumCore-1:0] core_avg_q;

  always_ff @(posedge clk_i) begin
    first_q        <= 1'b0;
    start_q        <= period_i && cap_en_i && rst_ni;
    period_q       <= period_i;
    policy_q       <= policy_i;
    parts_in_use_q <= parts_in_use_i;
    socket_limit_q <= socket_limit_i;
    headroom_q     <= headroom_i;
    part_q         <= part_i;
    core_map_q     <= core_map_i;
    core_avg_q     <= core_avg_i;
  end

  // Record the limit and the cap of the running allocation
  pwr_t plat_q;
  pwr_t limit_q;
  pwr_t cap_q;
  logic ran_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ran_q <= 1'b0;
    end else begin
      if (period_i && cap_en_i) begin
        plat_q <= plat_pwr_limit_i;
      end
      if (start_q) begin
        ran_q   <= 1'b1;
        limit_q <= (socket_limit_i < plat_q) ? socket_limit_i : plat_q;
        cap_q   <= dom_cap_i;
      end
    end
  end

  // Constrain reset, strobes and the active register copies
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (busy) begin
      assume (!period_i);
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
    // Map only to partitions that exist, as a 3-bit map always does at full size
    for (int unsigned c = 0; c < NumCore; c++) begin
      assume (int'(core_map_i[c]) < NumPart);
    end
    if (!first_q && !avg_valid_i) begin
      assume (core_avg_i == core_avg_q);
    end
  end

  // Sum the published budgets
  logic [   PwrW+1:0]           socket_sum;
  logic [NumPart-1:0][PwrW+1:0] part_sum;
  logic [   PwrW+1:0]           dom_sum;
  logic                         stray;

  always_comb begin
    socket_sum = '0;
    part_sum   = '0;
    dom_sum    = '0;
    stray      = 1'b0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      socket_sum = socket_sum + (PwrW + 2)'(part_budget[p]);
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_sum = dom_sum + (PwrW + 2)'(core_budget[c]);
      if (int'(core_map_i[c]) < NumPart && int'(core_map_i[c]) < int'(parts_in_use_i)) begin
        part_sum[core_map_i[c]] = part_sum[core_map_i[c]] + (PwrW + 2)'(core_budget[c]);
      end else if (core_budget[c] != '0) begin
        stray = 1'b1;
      end
    end
  end

  // Check conservation at every publication
  always_comb begin
    if (rst_ni && done) begin
      a_done_after_start : assert (ran_q);
      a_socket_sum : assert (socket_sum <= (PwrW + 2)'(limit_q));
      a_dom_sum : assert (dom_sum <= (PwrW + 2)'(cap_q));
      a_unmapped_zero : assert (!stray);
    end
    if (!rst_ni) begin
      a_reset_quiet : assert (!busy && !done);
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    always_comb begin
      if (rst_ni && done) begin
        a_part_sum : assert (part_sum[p] <= (PwrW + 2)'(part_budget[p]));
      end
    end
  end

  // Reach a publication with a capped domain
  always_comb begin
    if (rst_ni) begin
      c_done : cover (done && part_budget != '0);
      c_dom_capped : cover (done && dom_oversub[0]);
    end
  end

  // Relate the phase results to the recorded limit. These white-box
  // invariants are proved like every other assertion and carry the sums
  // across the long search phases, so that k-induction needs to cover only
  // the last steps of each phase.
  localparam logic [3:0] StSetupLimit = 4'd1;
  localparam logic [3:0] StFloor = 4'd5;
  localparam logic [3:0] StSurplusSetup = 4'd6;
  localparam logic [3:0] StSurplus = 4'd7;
  localparam logic [3:0] StStrict = 4'd8;
  localparam logic [3:0] StSum = 4'd9;
  localparam logic [3:0] StCore = 4'd10;
  localparam logic [3:0] StDomain = 4'd11;
  localparam logic [2:0] SearchCheck = 3'd1;
  localparam logic [2:0] SearchGrant = 3'd3;

  logic [3:0] phase;
  logic [2:0] search_phase;
  logic [NumCore-1:0] member_ok;
  logic [PwrW+1:0] floor_sum;
  logic [PwrW+1:0] surplus_sum;
  logic [PwrW+1:0] budget_sum;

  assign phase = 4'(u_dut.state_q);
  assign search_phase = 3'(u_dut.u_search.state_q);

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      member_ok[c] = u_dut.member_q[c] == (4'(core_map_i[c]) < parts_in_use_i);
    end
  end

  always_comb begin
    floor_sum   = '0;
    surplus_sum = '0;
    budget_sum  = '0;
    for (int unsigned p = 0; p < NumPart; p++) begin
      floor_sum   = floor_sum + (PwrW + 2)'(u_dut.floor_q[p]);
      surplus_sum = surplus_sum + (PwrW + 2)'(u_dut.surplus_q[p]);
      budget_sum  = budget_sum + (PwrW + 2)'(u_dut.budget_q[p]);
    end
  end

  // Name the search pipeline, written for two partitions
  localparam logic [2:0] SearchIdle = 3'd0;
  localparam logic [2:0] SearchDone = 3'd4;
  localparam logic [2:0] CoreGrant = 3'd4;
  localparam logic [1:0] DomGrant = 2'd2;

  logic            issuing;
  logic            issue_idx;
  logic [     4:1] stage_valid;
  logic [     4:1] stage_idx;
  logic [     4:1] stage_last;
  logic            granted_first;
  logic            granted_second;
  logic [PwrW+1:0] grant_sum;

  assign issuing = u_dut.u_search.issuing_q;
  assign issue_idx = 1'(u_dut.u_search.issue_idx_q);
  assign stage_valid = {
    u_dut.u_search.s4_valid_q,
    u_dut.u_search.s3_valid_q,
    u_dut.u_search.s2_valid_q,
    u_dut.u_search.s1_valid_q
  };
  assign stage_idx = {
    1'(u_dut.u_search.s4_idx_q),
    1'(u_dut.u_search.s3_idx_q),
    1'(u_dut.u_search.s2_idx_q),
    1'(u_dut.u_search.s1_idx_q)
  };
  assign stage_last = {
    u_dut.u_search.s4_last_q,
    u_dut.u_search.s3_last_q,
    u_dut.u_search.s2_last_q,
    u_dut.u_search.s1_last_q
  };

  // Count a partition as granted once it has left the pipeline
  assign granted_first = !issuing && ((stage_valid & ~stage_idx) == '0);
  assign granted_second = !issuing && (stage_valid == '0);

  always_comb begin
    grant_sum = (PwrW + 2)'(u_dut.u_search.remain_q);
    if (granted_first) grant_sum = grant_sum + (PwrW + 2)'(u_dut.u_search.grant_q[0]);
    if (granted_second) grant_sum = grant_sum + (PwrW + 2)'(u_dut.u_search.grant_q[1]);
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      i_stage_last : assert ((stage_valid & (stage_last ^ stage_idx)) == '0);
      if (search_phase == SearchIdle || search_phase == SearchDone) begin
        i_search_empty : assert (!issuing && stage_valid == '0 && !u_dut.u_search.acc_last_q);
      end
      if (u_dut.u_search.acc_last_q) begin
        i_sweep_end_empty : assert (!issuing && stage_valid == '0);
      end
      if (issuing) begin
        i_issue_order :
        assert (issue_idx ? (stage_valid == 4'b0001 && stage_idx[1] == 1'b0) : stage_valid == '0);
      end else begin
        if (stage_valid[1]) begin
          i_pair_1 : assert (stage_idx[1] && stage_valid[4:2] == 3'b001 && !stage_idx[2]);
        end
        if (stage_valid[2:1] == 2'b10) begin
          i_pair_2 : assert (stage_idx[2] && stage_valid[4:3] == 2'b01 && !stage_idx[3]);
        end
        if (stage_valid[3:1] == 3'b100) begin
          i_pair_3 : assert (stage_idx[3] && stage_valid[4] && !stage_idx[4]);
        end
        if (stage_valid == 4'b1000) begin
          i_pair_4 : assert (stage_idx[4]);
        end
      end
      if (search_phase == SearchGrant || search_phase == SearchDone) begin
        i_grant_kept : assert (grant_sum == (PwrW + 2)'(u_dut.eng_budget_q));
      end
      if (3'(u_dut.u_core.state_q) != CoreGrant) begin
        i_core_empty :
        assert (!u_dut.u_core.a1_valid_q && !u_dut.u_core.a2_valid_q && !u_dut.u_core.a3_valid_q &&
                !u_dut.u_core.a4_valid_q && !u_dut.u_core.a5_valid_q && !u_dut.u_core.a6_valid_q);
      end
      if (2'(u_dut.u_dom.state_q) != DomGrant) begin
        i_dom_empty :
        assert (!u_dut.u_dom.b1_valid_q && !u_dut.u_dom.b2_valid_q && !u_dut.u_dom.b3_valid_q);
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      i_busy : assert (busy == (phase != '0));
      if (3'(u_dut.u_core.state_q) != '0) begin
        i_core_phase : assert (phase == StCore);
      end
      if (2'(u_dut.u_dom.state_q) != '0) begin
        i_dom_phase : assert (phase == StDomain);
      end
      if (phase != '0 && phase != StSetupLimit) begin
        i_member : assert (&member_ok);
      end
      if (phase != '0 && phase != StSetupLimit) begin
        i_ran : assert (ran_q);
      end
      if (ran_q) begin
        i_limit : assert (limit_q == u_dut.limit_q && cap_q == u_dut.dom_cap_q[0]);
      end
      if (phase == StFloor) begin
        i_floor_budget : assert (u_dut.eng_budget_q == u_dut.limit_q);
      end
      if (phase == StSurplus) begin
        i_surplus_budget : assert (u_dut.eng_budget_q == u_dut.floor_remain_q);
      end
      if (search_phase >= SearchCheck && search_phase < SearchGrant) begin
        i_search_remain : assert (u_dut.u_search.remain_q == u_dut.eng_budget_q);
      end
      if (search_phase != '0) begin
        i_search_phase : assert (phase == StFloor || phase == StSurplus);
      end
      if (phase != StStrict) begin
        i_strict_quiet : assert (!u_dut.strict_issue_valid_q);
      end
      if (phase >= StSurplusSetup && phase <= StSum) begin
        i_floor_sum :
        assert (floor_sum + (PwrW + 2)'(u_dut.floor_remain_q) <= (PwrW + 2)'(u_dut.limit_q));
      end
      if (phase == StSum) begin
        i_sum : assert (floor_sum + surplus_sum <= (PwrW + 2)'(u_dut.limit_q));
      end
      if (phase == StCore || phase == StDomain) begin
        i_budget_sum : assert (budget_sum <= (PwrW + 2)'(u_dut.limit_q));
      end
    end
  end

endmodule
