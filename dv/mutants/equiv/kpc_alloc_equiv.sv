// Allocator equivalence environment

module kpc_alloc_equiv
  import kpc_pkg::*;
#(
    parameter int unsigned NumPart = 4,
    parameter int unsigned NumCore = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tick_t                    tick_i,
    input  glob_regs_t               glob_i,
    input  part_regs_t [NumPart-1:0] part_i,
    input  part_idx_t  [NumCore-1:0] core_map_i,
    input  pwr_t                     plat_pwr_limit_i,
    input  logic                     avg_valid_i,
    input  pwr_core_t  [NumCore-1:0] core_avg_i,
    input  pwr_t                     dom_cap_i,
    input  pwr_t                     dom_sust_pwr_i,
    input  pwr_core_t  [NumCore-1:0] core_leak_i,
    output logic                     busy_o,
    output logic                     done_o,
    output pwr_t       [NumPart-1:0] part_budget_o,
    output pwr_core_t  [NumCore-1:0] core_budget_o,
    output logic                     socket_oversub_o,
    output logic       [        0:0] dom_oversub_o,
    output logic                     map_error_o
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

  // States of the allocator and of its core stage
  localparam logic [3:0] AllocIdle = 4'd0;
  localparam logic [3:0] AllocCore = 4'd10;
  localparam logic [2:0] CoreIdle = 3'd0;
  localparam logic [2:0] CoreSearch = 3'd2;
  localparam logic [2:0] CoreShare = 3'd3;
  localparam logic [2:0] CoreGrant = 3'd4;

  kpc_alloc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tick_i          (tick_i),
      .glob_i          (glob_i),
      .part_i          (part_i),
      .core_map_i      (core_map_i),
      .plat_pwr_limit_i(plat_pwr_limit_i),
      .avg_valid_i     (avg_valid_i),
      .core_avg_i      (core_avg_i),
      .dom_cap_i       (dom_cap_i),
      .dom_sust_pwr_i  (dom_sust_pwr_i),
      .core_leak_i     (core_leak_i),
      .die_limit_i     ('1),
      .cut_i           (1'b0),
      .busy_o          (busy_o),
      .done_o          (done_o),
      .cut_done_o      (),
      .part_budget_o   (part_budget_o),
      .core_budget_o   (core_budget_o),
      .socket_oversub_o(socket_oversub_o),
      .dom_oversub_o   (dom_oversub_o),
      .map_error_o     (map_error_o),
      .claim_guar_o    (),
      .claim_total_o   ()
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Reset first, then no period strobe while busy, every other input free
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (busy_o) begin
      assume (!tick_i.period);
    end
  end

  // Tie the core stage to the allocator phase
  always_comb begin
    if (rst_ni) begin
      i_busy : assert (u_dut.state_q == AllocIdle || busy_o);
      i_core_phase : assert (u_dut.u_core.state_q == CoreIdle || u_dut.state_q == AllocCore);
      i_core_start :
      assert (!u_dut.core_start_q ||
          (u_dut.state_q == AllocCore && u_dut.u_core.state_q == CoreIdle));
      i_issue_search : assert (!u_dut.u_core.issuing_q || u_dut.u_core.state_q == CoreSearch);
      i_issue_beat : assert (!u_dut.u_core.issuing_q || u_dut.u_core.beat_q == '0);
      i_read_search :
      assert (!u_dut.u_core.k1_valid_q || u_dut.u_core.state_q inside {CoreSearch, CoreShare});
      i_clip_search :
      assert (!u_dut.u_core.k2_valid_q ||
          u_dut.u_core.state_q inside {CoreSearch, CoreShare, CoreGrant});
    end
  end

endmodule
