// Core budget stage proof harness

module kpc_alloc_core_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumPart = 2,
    parameter int unsigned NumCore = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input logic                    start_i,
    input pwr_core_t [NumCore-1:0] claim_i,
    input logic                    claims_ready_i,
    input part_idx_t [NumCore-1:0] core_map_i,
    input logic      [NumCore-1:0] member_i,
    input pwr_t      [NumPart-1:0] budget_i,
    input pwr_t      [NumPart-1:0] floor_i,
    input mul_prod_t               mul_p_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore, NumPart);
  localparam int unsigned SumW = PwrW + 2;
  localparam int unsigned PartW = (NumPart > 1) ? $clog2(NumPart) : 1;

  logic                      done;
  pwr_core_t   [NumCore-1:0] guar;
  pwr_core_t   [NumCore-1:0] surplus;
  eng_weight_t               mul_a;
  pwr_t                      mul_b;

  kpc_alloc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .claim_i       (claim_i),
      .claims_ready_i(claims_ready_i),
      .start_i       (start_i),
      .core_map_i    (core_map_i),
      .member_i      (member_i),
      .budget_i      (budget_i),
      .floor_i       (floor_i),
      .done_o        (done),
      .guar_o        (guar),
      .surplus_o     (surplus),
      .mul_a_o       (mul_a),
      .mul_b_o       (mul_b),
      .mul_p_i       (mul_p_i)
  );

  // Track a running stage, from start to done or clear
  logic                    first_q = 1'b1;
  logic                    running_q;
  logic                    quiet_q;
  part_idx_t [NumCore-1:0] core_map_q;
  logic      [NumCore-1:0] member_q;
  pwr_t      [NumPart-1:0] budget_q;
  pwr_t      [NumPart-1:0] floor_q;
  pwr_core_t [NumCore-1:0] guar_q;
  pwr_core_t [NumCore-1:0] surplus_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    core_map_q <= core_map_i;
    member_q   <= member_i;
    budget_q   <= budget_i;
    floor_q    <= floor_i;
    guar_q     <= guar;
    surplus_q  <= surplus;
    quiet_q    <= rst_ni && (!running_q || done) && !clear_i && !start_i;
    if (!rst_ni || clear_i || done) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
    end
  end

  // Start only when idle and hold the partition operands while running
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (running_q) begin
      assume (!start_i);
      assume (core_map_i == core_map_q && member_i == member_q);
      assume (budget_i == budget_q && floor_i == floor_q);
    end
    if (start_i) begin
      assume (!clear_i);
    end
  end

  // Sum the totals of each partition's member cores, as the stage indexes them
  logic [NumPart-1:0][SumW-1:0] part_sum;
  logic                         stray;

  always_comb begin
    part_sum = '0;
    stray    = 1'b0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (member_i[c]) begin
        part_sum[PartW'(core_map_i[c])] = part_sum[PartW'(core_map_i[c])] +
            SumW'(guar[c]) + SumW'(surplus[c]);
      end else if (guar[c] != '0 || surplus[c] != '0) begin
        stray = 1'b1;
      end
    end
  end

  // Check the stage contract at done, and quiet outputs between runs
  always_comb begin
    if (rst_ni && done) begin
      a_done_running : assert (running_q);
      a_unmapped_zero : assert (!stray);
    end
    if (rst_ni && quiet_q) begin
      a_quiet : assert (guar == guar_q && surplus == surplus_q);
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_part
    always_comb begin
      if (rst_ni && done) begin
        a_part_sum : assert (part_sum[p] <= SumW'(budget_i[p]));
      end
    end
  end

  // Name the grant pipeline, written for two cores
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StShare = 3'd3;
  localparam logic [2:0] StGrant = 3'd4;
  localparam logic [2:0] StDone = 3'd5;

  logic [2:0] state;
  logic [6:1] stage_valid;
  logic [6:1] stage_core;
  logic [5:1] stage_part;
  logic [6:3] stage_tot_valid;
  pwr_core_t [6:3] stage_tot;
  pwr_core_t [6:3] stage_guar;
  logic [NumCore-1:0] written_q;
  logic [NumCore-1:0][2:0] place_count;
  logic [NumCore-1:0][2:0] place;
  logic [NumCore-1:0] committed;
  logic [NumCore-1:0][PwrCoreW:0] committed_tot;
  logic [NumPart-1:0][SumW-1:0] tot_sum;

  assign state = 3'(u_dut.state_q);
  assign stage_valid = {
    u_dut.a6_valid_q,
    u_dut.a5_valid_q,
    u_dut.a4_valid_q,
    u_dut.a3_valid_q,
    u_dut.a2_valid_q,
    u_dut.a1_valid_q
  };
  assign stage_core = {
    1'(u_dut.a6_core_q),
    1'(u_dut.a5_core_q),
    1'(u_dut.a4_core_q),
    1'(u_dut.a3_core_q),
    1'(u_dut.a2_core_q),
    1'(u_dut.a1_core_q)
  };
  assign stage_part = {
    1'(u_dut.a5_part_q),
    1'(u_dut.a4_part_q),
    1'(u_dut.a3_part_q),
    1'(u_dut.a2_part_q),
    1'(u_dut.a1_part_q)
  };
  assign stage_tot = {u_dut.a6_tot_q, u_dut.a5_tot_q, u_dut.a4_tot_q, u_dut.a3_tot_q};
  assign stage_guar = {u_dut.a6_guar_q, u_dut.a5_guar_q, u_dut.a4_guar_q, u_dut.a3_guar_q};

  // Mark each core written since the remaining budgets were loaded
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || (state == StShare && u_dut.share_end_q)) begin
      written_q <= '0;
    end else if (u_dut.a6_valid_q) begin
      written_q[1'(u_dut.a6_core_q)] <= 1'b1;
    end
  end

  // Locate each core and the total it has taken from its partition
  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      place[c] = written_q[c] ? 3'd7 : 3'd0;
      for (int unsigned k = 1; k <= 6; k++) begin
        if (stage_valid[k] && stage_core[k] == 1'(c)) begin
          place[c] = 3'(k);
        end
      end
    end
    for (int unsigned c = 0; c < NumCore; c++) begin
      place_count[c] = 3'(written_q[c]);
      committed[c] = written_q[c];
      committed_tot[c] = written_q[c] ? ((PwrCoreW + 1)'(guar[c]) + (PwrCoreW + 1)'(surplus[c])) : '0;
      for (int unsigned k = 1; k <= 6; k++) begin
        if (stage_valid[k] && stage_core[k] == 1'(c)) begin
          place_count[c] = place_count[c] + 3'd1;
        end
      end
      for (int unsigned k = 4; k <= 6; k++) begin
        if (stage_valid[k] && stage_core[k] == 1'(c)) begin
          committed[c] = 1'b1;
          committed_tot[c] = (PwrCoreW + 1)'(stage_tot[k]);
        end
      end
    end
    tot_sum = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (committed[c]) begin
        tot_sum[PartW'(core_map_i[c])] = tot_sum[PartW'(core_map_i[c])] + SumW'(committed_tot[c]);
      end
    end
  end

  // Relate the grant pipeline to the remaining budgets. These invariants are
  // proved like the contract and make it inductive over the level search.
  always_comb begin
    if (rst_ni && !first_q) begin
      i_running : assert ((state != StIdle) == running_q);
      if (state != StGrant) begin
        i_pipe_empty : assert (stage_valid == '0 && !u_dut.grant_end_q);
      end
      if (state == StDone) begin
        i_all_written : assert (written_q == '1);
      end
      if (state == StGrant) begin
        i_core_count : assert (u_dut.core_q <= 2'(NumCore));
      end
      if (state == StGrant || state == StDone) begin
        i_order :
        assert (place[0] > place[1] || (place[0] == place[1] && (place[0] == 3'd0 || place[0] == 3'd7)));
      end
      if (u_dut.a6_valid_q) begin
        i_last : assert (u_dut.a6_last_q == (1'(u_dut.a6_core_q) == 1'b1));
      end
      if (u_dut.grant_end_q) begin
        i_end_empty : assert (stage_valid == '0 && written_q == '1);
      end
    end
  end

  for (genvar c = 0; c < NumCore; c++) begin : g_core
    always_comb begin
      if (rst_ni && !first_q && (state == StGrant || state == StDone)) begin
        i_place : assert (place_count[c] == ((2'(c) < u_dut.core_q) ? 3'd1 : 3'd0));
        if (!member_i[c]) begin
          i_stray_written : assert (!written_q[c] || (guar[c] == '0 && surplus[c] == '0));
        end
        if (written_q[c]) begin
          i_written_sum : assert (17'(guar[c]) + 17'(surplus[c]) <= 17'(16'hFFFF));
        end
      end
    end
  end

  for (genvar k = 1; k <= 6; k++) begin : g_stage
    always_comb begin
      if (rst_ni && !first_q && stage_valid[k]) begin
        if (k <= 5) begin
          i_stage_part : assert (stage_part[k] == 1'(core_map_i[stage_core[k]]));
        end
        if (k >= 3) begin
          i_stage_guar : assert (k < 5 || stage_guar[k] <= stage_tot[k]);
          if (!member_i[stage_core[k]]) begin
            i_stage_stray : assert (stage_tot[k] == '0 && stage_guar[k] == '0);
          end
        end
        if (k == 2) begin
          i_stage_member : assert (u_dut.a2_member_q == member_i[stage_core[k]]);
        end
        if (k == 1) begin
          i_stage_member_1 : assert (u_dut.a1_member_q == member_i[stage_core[k]]);
        end
      end
    end
  end

  for (genvar p = 0; p < NumPart; p++) begin : g_remain
    always_comb begin
      if (rst_ni && !first_q && (state == StGrant || state == StDone)) begin
        i_tot_kept : assert (tot_sum[p] + SumW'(u_dut.tot_remain_q[p]) == SumW'(budget_i[p]));
      end
    end
  end

  // Reach a publication with both cores granted
  always_comb begin
    if (rst_ni) begin
      c_done : cover (done && member_i == '1 && guar[0] != '0 && surplus[1] != '0);
    end
  end

endmodule
