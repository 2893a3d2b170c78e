// Partition search stage proof harness

module kpc_alloc_search_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumPart = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic                       start_i,
    input pwr_t                       budget_i,
    input shift_t                     shift_i,
    input pwr_t         [NumPart-1:0] claim_i,
    input part_weight_t [NumPart-1:0] weight_i,
    input logic                       floor_i,
    input shift_t                     claim_shift_i,
    input mul_prod_t                  mul_p_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(2, NumPart);
  localparam int unsigned SumW = PwrW + 2;

  logic        done;
  logic        fit;
  logic        grant_valid;
  part_idx_t   grant_idx;
  pwr_t        grant;
  pwr_t        remain;
  eng_weight_t mul_a;
  pwr_t        mul_b;

  kpc_alloc_search #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .budget_i     (budget_i),
      .shift_i      (shift_i),
      .claim_i      (claim_i),
      .weight_i     (weight_i),
      .floor_i      (floor_i),
      .claim_shift_i(claim_shift_i),
      .done_o       (done),
      .fit_o        (fit),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx),
      .grant_o      (grant),
      .remain_o     (remain),
      .mul_a_o      (mul_a),
      .mul_b_o      (mul_b),
      .mul_p_i      (mul_p_i)
  );

  // Track a running search, from start to done or clear
  logic                       first_q = 1'b1;
  logic                       running_q;
  pwr_t                       budget_q;
  shift_t                     shift_q;
  pwr_t         [NumPart-1:0] claim_q;
  part_weight_t [NumPart-1:0] weight_q;
  logic                       floor_q;
  shift_t                     claim_shift_q;

  always_ff @(posedge clk_i) begin
    first_q       <= 1'b0;
    budget_q      <= budget_i;
    shift_q       <= shift_i;
    claim_q       <= claim_i;
    weight_q      <= weight_i;
    floor_q       <= floor_i;
    claim_shift_q <= claim_shift_i;
    if (!rst_ni || clear_i || done) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
    end
  end

  // Start only when idle and hold the operands while running
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (running_q) begin
      assume (!start_i);
      assume (budget_i == budget_q && shift_i == shift_q);
      assume (claim_i == claim_q && weight_i == weight_q);
      assume (floor_i == floor_q && claim_shift_i == claim_shift_q);
    end
    if (start_i) begin
      assume (!clear_i);
    end
    if (start_i || running_q) begin
      assume (shift_i <= shift_t'(24));
    end
  end

  // Record the streamed grants and the budget they leave
  pwr_t [NumPart-1:0] grant_q;
  logic [NumPart-1:0] granted_q;
  pwr_t               left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      grant_q   <= '0;
      granted_q <= '0;
      left_q    <= budget_i;
    end else if (grant_valid) begin
      grant_q[grant_idx]   <= grant;
      granted_q[grant_idx] <= 1'b1;
      left_q               <= left_q - grant;
    end
  end

  // Sum the claims and the grants
  logic [SumW-1:0] claim_sum;
  logic [SumW-1:0] grant_sum;
  logic            claims_fit;

  always_comb begin
    claim_sum = '0;
    grant_sum = SumW'(remain);
    for (int unsigned p = 0; p < NumPart; p++) begin
      claim_sum = claim_sum + SumW'(claim_i[p]);
      grant_sum = grant_sum + SumW'(grant_q[p]);
    end
  end

  assign claims_fit = claim_sum <= SumW'(budget_i);

  // Check the stage contract on each grant and at done
  always_comb begin
    if (rst_ni && grant_valid) begin
      a_grant_running : assert (running_q);
      a_grant_index : assert (32'(grant_idx) < NumPart);
      a_grant_once : assert (!granted_q[grant_idx]);
      a_grant_left : assert (grant <= left_q);
    end
    if (rst_ni && done) begin
      a_done_running : assert (running_q);
      a_done_all : assert (granted_q == '1);
      a_remain : assert (remain == left_q);
      a_grant_sum : assert (grant_sum == SumW'(budget_i));
      a_fit_flag : assert (fit == claims_fit);
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    always_comb begin
      if (rst_ni && done && claims_fit) begin
        a_fit_grant : assert (grant_q[p] == claim_i[p]);
      end
      if (rst_ni && !first_q && !granted_q[p]) begin
        i_ungranted : assert (grant_q[p] == '0);
      end
    end
  end

  // Name the pipeline, written for two partitions
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StCheck = 3'd1;
  localparam logic [2:0] StSearch = 3'd2;
  localparam logic [2:0] StGrant = 3'd3;
  localparam logic [2:0] StDone = 3'd4;

  logic       issuing;
  logic       issue_idx;
  logic [4:1] stage_valid;
  logic [4:1] stage_idx;
  logic [4:1] stage_last;
  logic       granted_first;
  logic       granted_second;
  logic [2:0] state;

  assign state = 3'(u_dut.state_q);
  assign issuing = u_dut.issuing_q;
  assign issue_idx = 1'(u_dut.issue_idx_q);
  assign stage_valid = {u_dut.s4_valid_q, u_dut.s3_valid_q, u_dut.s2_valid_q, u_dut.s1_valid_q};
  assign stage_idx = {
    1'(u_dut.s4_idx_q), 1'(u_dut.s3_idx_q), 1'(u_dut.s2_idx_q), 1'(u_dut.s1_idx_q)
  };
  assign stage_last = {u_dut.s4_last_q, u_dut.s3_last_q, u_dut.s2_last_q, u_dut.s1_last_q};

  // Count a partition as granted once it has left the pipeline
  assign granted_first = !issuing && ((stage_valid & ~stage_idx) == '0);
  assign granted_second = !issuing && (stage_valid == '0);

  // Relate the pipeline to the operands. These invariants are proved like
  // the contract and make it inductive over the long bisection.
  always_comb begin
    if (rst_ni && !first_q) begin
      i_running : assert ((state != StIdle) == running_q);
      i_stage_last : assert ((stage_valid & (stage_last ^ stage_idx)) == '0);
      if (state == StIdle || state == StDone) begin
        i_empty : assert (!issuing && stage_valid == '0 && !u_dut.acc_last_q);
      end
      if (u_dut.acc_last_q) begin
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
      if (running_q) begin
        i_left : assert (u_dut.remain_q == left_q);
      end
      if (state == StCheck || state == StSearch) begin
        i_remain : assert (u_dut.remain_q == budget_i);
        i_none_granted : assert (granted_q == '0 && grant_q == '0);
      end
      if (state == StGrant || state == StDone) begin
        i_granted : assert (granted_q == {granted_second, granted_first});
        i_grant_kept : assert (grant_sum == SumW'(budget_i));
      end
    end
  end

  // Carry the claim check through the pipeline
  always_comb begin
    if (rst_ni && !first_q) begin
      if (u_dut.s1_valid_q) begin
        i_s1_claim : assert (u_dut.s1_claim_q == claim_i[stage_idx[1]]);
      end
      if (u_dut.s2_valid_q) begin
        i_s2_claim : assert (u_dut.s2_claim_q == claim_i[stage_idx[2]]);
      end
      if (u_dut.s3_valid_q) begin
        i_s3_claim : assert (u_dut.s3_claim_q == claim_i[stage_idx[3]]);
      end
      if (u_dut.s4_valid_q && u_dut.unbounded_q) begin
        i_s4_claim : assert (u_dut.s4_value_q == claim_i[stage_idx[4]]);
      end
      if (state == StCheck) begin
        i_check_unbounded : assert (u_dut.unbounded_q);
      end
      if (state == StSearch) begin
        i_search_bounded : assert (!u_dut.unbounded_q && !fit);
      end
      if (state == StCheck && u_dut.s4_valid_q && stage_idx[4]) begin
        i_acc_first : assert (SumW'(u_dut.acc_q) == SumW'(claim_i[0]));
      end
      if (state == StCheck && u_dut.acc_last_q) begin
        i_acc_full : assert (SumW'(u_dut.acc_q) == claim_sum);
      end
      if (state == StSearch || state == StGrant || state == StDone) begin
        i_fit : assert (fit == claims_fit);
      end
      if (state == StGrant || state == StDone) begin
        i_fit_unbounded : assert (u_dut.unbounded_q == fit);
      end
      if ((state == StGrant || state == StDone) && fit && granted_first) begin
        i_fit_first : assert (grant_q[0] == claim_i[0]);
      end
      if ((state == StGrant || state == StDone) && fit && granted_second) begin
        i_fit_second : assert (grant_q[1] == claim_i[1]);
      end
    end
  end

  // Reach a fitting grant and a bisection step. A full bisection takes
  // 26 sweeps, beyond the cover depth.
  always_comb begin
    if (rst_ni) begin
      c_done_fit : cover (done && fit && claim_sum != '0);
      c_bisect : cover (state == StSearch && u_dut.acc_last_q && !u_dut.unbounded_q);
    end
  end

endmodule
