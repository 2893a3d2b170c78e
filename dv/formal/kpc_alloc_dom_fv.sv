// Domain cap stage proof harness

module kpc_alloc_dom_fv
  import kpc_pkg::*;
  import kpc_bench_pkg::*;
#(
    parameter int unsigned NumCore = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input logic                    start_i,
    input pwr_core_t [NumCore-1:0] guar_i,
    input pwr_core_t [NumCore-1:0] surplus_i,
    input pwr_t                    cap_i,
    input pwr_t                    sust_i
);

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore, 2);

  logic                    done;
  pwr_core_t [NumCore-1:0] budget;
  logic      [        0:0] oversub;

  kpc_alloc_dom #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .start_i  (start_i),
      .guar_i   (guar_i),
      .surplus_i(surplus_i),
      .cap_i    (cap_i),
      .sust_i   (sust_i),
      .done_o   (done),
      .budget_o (budget),
      .oversub_o(oversub)
  );

  // Track a running stage, from start to done or clear
  logic                    first_q = 1'b1;
  logic                    running_q;
  pwr_core_t [NumCore-1:0] guar_q;
  pwr_core_t [NumCore-1:0] surplus_q;
  pwr_t                    cap_q;
  pwr_t                    sust_q;

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    guar_q    <= guar_i;
    surplus_q <= surplus_i;
    cap_q     <= cap_i;
    sust_q    <= sust_i;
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
      assume (guar_i == guar_q && surplus_i == surplus_q && cap_i == cap_q && sust_i == sust_q);
    end
    if (start_i) begin
      assume (!clear_i);
    end
  end

  // Sum the budgets at done
  logic [PwrW+1:0] dom_sum;

  logic [PwrW+1:0] guar_sum;
  logic [PwrW+1:0] rail;
  logic [PwrW+1:0] dom_bound;

  always_comb begin
    dom_sum  = '0;
    guar_sum = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_sum  = dom_sum + (PwrW + 2)'(budget[c]);
      guar_sum = guar_sum + (PwrW + 2)'(guar_i[c]);
    end
    rail = (cap_i > sust_i) ? (PwrW + 2)'(cap_i) : (PwrW + 2)'(sust_i);
    dom_bound = (guar_sum < rail) ? guar_sum : rail;
    if ((PwrW + 2)'(cap_i) > dom_bound) dom_bound = (PwrW + 2)'(cap_i);
  end

  always_comb begin
    if (rst_ni && done) begin
      a_done_running : assert (running_q);
      a_dom_cap : assert (dom_sum <= dom_bound);
    end
  end

  for (genvar c = 0; c < NumCore; c++) begin : g_core
    always_comb begin
      if (rst_ni && done) begin
        a_core_total : assert (17'(budget[c]) <= 17'(guar_i[c]) + 17'(surplus_i[c]));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_done_clipped : cover (done && oversub[0]);
      c_done_surplus : cover (done && !oversub[0] && dom_sum == (PwrW + 2)'(cap_i) && cap_i != '0);
    end
  end

  // Name the pipelines, written for one domain of two cores
  localparam logic [1:0] StIdle = 2'd0;
  localparam logic [1:0] StLevel = 2'd1;
  localparam logic [1:0] StGrant = 2'd2;
  localparam logic [1:0] StDone = 2'd3;

  logic [     1:0] state;
  logic [     1:0] core_count;
  logic [     1:0] in_flight;
  logic [     1:0] granted_count;
  logic            loaded;
  logic [    12:0] level_steps;
  logic [     1:0] written_q;
  logic [PwrW+1:0] surplus_sum;
  logic [PwrW+1:0] written_sum;

  assign state = 2'(u_dut.state_q);
  assign core_count = 2'(u_dut.core_q);
  assign in_flight = 2'(u_dut.b1_valid_q) + 2'(u_dut.b2_valid_q) + 2'(u_dut.b3_valid_q);
  assign granted_count = core_count - in_flight;
  assign level_steps = {u_dut.valid_q, u_dut.level_end_q};
  assign loaded = (u_dut.valid_q[11:3] != '0) || u_dut.level_end_q;

  // Mark each core written since the remaining cap was loaded
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || start_i || u_dut.valid_q[2]) begin
      written_q <= '0;
    end else if (u_dut.b3_valid_q) begin
      written_q[1'(u_dut.b3_core_q)] <= 1'b1;
    end
  end

  always_comb begin
    surplus_sum = '0;
    written_sum = (PwrW + 2)'(u_dut.remain_q[0]);
    for (int unsigned c = 0; c < NumCore; c++) begin
      surplus_sum = surplus_sum + (PwrW + 2)'(surplus_i[c]);
      if (written_q[c]) begin
        written_sum = written_sum + (PwrW + 2)'(budget[c]);
      end
    end
  end

  // Relate the level pipeline to the operands and the grant pipeline to the
  // remaining cap. These invariants are proved like the contract and make it
  // inductive at a small depth.
  always_comb begin
    if (rst_ni && !first_q) begin
      i_running : assert ((state != StIdle) == running_q);
      if (state != StLevel) begin
        i_level_empty : assert (u_dut.valid_q == '0 && !u_dut.level_end_q);
      end
      if (state != StGrant) begin
        i_grant_empty :
        assert (!u_dut.b1_valid_q && !u_dut.b2_valid_q && !u_dut.b3_valid_q && !u_dut.grant_end_q);
      end
      if (state == StLevel) begin
        i_level_one :
        assert ((level_steps & (level_steps - 13'd1)) == '0 &&
                (u_dut.dom_q == '0) == (level_steps == '0) &&
                u_dut.dom_q <= 2'd1 && written_q == '0 && (u_dut.valid_q & u_dut.dom_idx_q) == '0);
      end
      if (u_dut.valid_q[0]) begin
        i_d1 :
        assert (u_dut.d1_guar_q == {32'd0, guar_i} && u_dut.d1_surplus_q == {32'd0, surplus_i} &&
                u_dut.d1_cap_q == cap_i && u_dut.d1_sust_q == sust_i &&
                u_dut.d1_guar_pair_q[0] == 17'(guar_i[0]) + 17'(guar_i[1]) &&
                u_dut.d1_guar_pair_q[1] == '0 &&
                u_dut.d1_surplus_pair_q[0] == 17'(surplus_i[0]) + 17'(surplus_i[1]) &&
                u_dut.d1_surplus_pair_q[1] == '0 && u_dut.dom_idx_q[0] == '0);
      end
      if (u_dut.valid_q[1]) begin
        i_d2 :
        assert (u_dut.d2_guar_q == {32'd0, guar_i} && u_dut.d2_surplus_q == {32'd0, surplus_i} &&
                u_dut.d2_cap_q == cap_i && u_dut.d2_sust_q == sust_i &&
                (PwrW + 2)'(u_dut.d2_guar_sum_q) == guar_sum &&
                (PwrW + 2)'(u_dut.d2_surplus_sum_q) == surplus_sum && u_dut.dom_idx_q[1] == '0);
      end
      if (u_dut.valid_q[2]) begin
        i_d3 : assert ((PwrW + 2)'(u_dut.dom_limit) == dom_bound && u_dut.dom_idx_q[2] == '0);
      end
      if (loaded) begin
        i_loaded : assert ((PwrW + 2)'(u_dut.remain_q[0]) == dom_bound);
      end
      if (state == StGrant || state == StDone) begin
        i_core_count : assert (core_count <= 2'(NumCore) && in_flight <= core_count);
        i_contiguous : assert (!(u_dut.b1_valid_q && u_dut.b3_valid_q) || u_dut.b2_valid_q);
        i_written :
        assert (written_q == ((granted_count == 2'd2) ? 2'b11 :
                                          (granted_count == 2'd1) ? 2'b01 : 2'b00));
        i_written_sum : assert (written_sum == dom_bound);
      end
      if (state == StDone || u_dut.grant_end_q) begin
        i_all_written : assert (written_q == 2'b11 && in_flight == '0);
      end
      if (u_dut.b1_valid_q) begin
        i_b1 :
        assert (2'(u_dut.b1_core_q) == core_count - 2'd1 && u_dut.b1_dom_q == '0 &&
                u_dut.b1_guar_q == guar_i[u_dut.b1_core_q] &&
                u_dut.b1_surplus_q == surplus_i[u_dut.b1_core_q]);
      end
      if (u_dut.b2_valid_q) begin
        i_b2 :
        assert (2'(u_dut.b2_core_q) == core_count - 2'd1 - 2'(u_dut.b1_valid_q) &&
                u_dut.b2_dom_q == '0 && u_dut.b2_guar_q <= guar_i[u_dut.b2_core_q] &&
                u_dut.b2_surplus_q <= surplus_i[u_dut.b2_core_q]);
      end
      if (u_dut.b3_valid_q) begin
        i_b3 :
        assert (2'(u_dut.b3_core_q) ==
                core_count - 2'd1 - 2'(u_dut.b1_valid_q) - 2'(u_dut.b2_valid_q) &&
                u_dut.b3_dom_q == '0 && u_dut.b3_last_q == (u_dut.b3_core_q == 1'b1) &&
                17'(u_dut.b3_total_q) <= 17'(guar_i[u_dut.b3_core_q]) + 17'(surplus_i[u_dut.b3_core_q]));
      end
    end
  end

  for (genvar c = 0; c < NumCore; c++) begin : g_written
    always_comb begin
      if (rst_ni && !first_q && running_q && written_q[c]) begin
        i_written_total : assert (17'(budget[c]) <= 17'(guar_i[c]) + 17'(surplus_i[c]));
      end
    end
  end

endmodule
