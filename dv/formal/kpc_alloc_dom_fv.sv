// Domain cap stage proof harness

module kpc_alloc_dom_fv
  import kpc_pkg::*;
#(
    parameter int unsigned NumCore = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input logic                    start_i,
    input pwr_core_t [NumCore-1:0] guar_i,
    input pwr_core_t [NumCore-1:0] surplus_i,
    input pwr_t                    cap_i
);

  localparam kpc_cfg_t Cfg = '{
      NumCores: NumCore,
      NumDomains: 1,
      CoresPerDomain: NumCore,
      NumParts: 2,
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

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    guar_q    <= guar_i;
    surplus_q <= surplus_i;
    cap_q     <= cap_i;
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
      assume (guar_i == guar_q && surplus_i == surplus_q && cap_i == cap_q);
    end
    if (start_i) begin
      assume (!clear_i);
    end
  end

  // Sum the budgets at done
  logic [PwrW+1:0] dom_sum;

  always_comb begin
    dom_sum = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      dom_sum = dom_sum + (PwrW + 2)'(budget[c]);
    end
  end

  always_comb begin
    if (rst_ni && done) begin
      a_done_running : assert (running_q);
      a_dom_cap : assert (dom_sum <= (PwrW + 2)'(cap_i));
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

endmodule
