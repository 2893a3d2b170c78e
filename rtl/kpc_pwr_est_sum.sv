// Window sums and period averages

module kpc_pwr_est_sum
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           window_i,
    input  logic                           period_i,
    input  recip_t                         period_recip_i,
    input  part_idx_t [  Cfg.NumCores-1:0] core_map_i,
    input  pwr_core_t [  Cfg.NumCores-1:0] core_est_i,
    output logic                           win_valid_o,
    output pwr_t      [  Cfg.NumParts-1:0] part_pwr_o,
    output pwr_t      [Cfg.NumDomains-1:0] dom_pwr_o,
    output pwr_t                           socket_pwr_o,
    output logic                           avg_valid_o,
    output pwr_core_t [  Cfg.NumCores-1:0] core_avg_o,
    output pwr_t      [  Cfg.NumParts-1:0] part_avg_o
);

  localparam int NC = Cfg.NumCores;
  localparam int ND = Cfg.NumDomains;
  localparam int NP = Cfg.NumParts;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned DomW = (ND > 1) ? $clog2(ND) : 1;
  localparam int unsigned SumW = PeriodSumW;
  localparam int unsigned HalfW = SumW / 2;
  localparam int unsigned HalfProdW = HalfW + RecipW;
  localparam int unsigned ScaledW = HalfProdW - RecipShift + HalfW + 1;

  typedef logic [CoreW-1:0] core_t;
  typedef logic [DomW-1:0] dom_t;
  typedef period_sum_t sum_t;
  typedef logic [HalfProdW-1:0] half_prod_t;
  typedef logic [ScaledW-1:0] scaled_t;

  localparam core_t LastCore = core_t'(NC - 1);

  // Domain of each core
  dom_t       [NC-1:0] core_dom;

  // Snapshot taken at the window strobe
  pwr_core_t  [NC-1:0] snap_q;
  part_idx_t  [NC-1:0] map_snap_q;
  logic                period_q;
  recip_t              recip_q;

  // Sweep over the cores
  logic                sweep_q;
  core_t               sweep_core_q;

  // Read stage
  logic                rd_valid_q;
  logic                rd_last_q;
  core_t               rd_core_q;
  dom_t                rd_dom_q;
  pwr_core_t           rd_power_q;
  part_idx_t           rd_part_q;
  sum_t                rd_psum_q;

  // Window accumulators and period sums
  pwr_t       [NP-1:0] part_acc_q;
  pwr_t       [ND-1:0] dom_acc_q;
  pwr_t                socket_acc_q;
  sum_t       [NC-1:0] psum_q;
  sum_t                psum_next;
  logic                psum_wr;
  core_t               psum_idx;
  sum_t                psum_wdata;
  logic                win_pub_q;

  // Average pipeline
  logic                tot_valid_q;
  logic                tot_last_q;
  core_t               tot_core_q;
  sum_t                tot_q;
  logic                mul_valid_q;
  logic                mul_last_q;
  core_t               mul_core_q;
  half_prod_t          prod_lo_q;
  half_prod_t          prod_hi_q;
  scaled_t             scaled;
  logic                avg_valid_q;
  logic                avg_last_q;
  core_t               avg_core_q;
  pwr_core_t           avg_q;
  part_idx_t           avg_part;
  pwr_t       [NP-1:0] part_avg_acc_q;
  logic                avg_pub_q;

  // Published values
  logic                win_valid_q;
  pwr_t       [NP-1:0] part_pwr_q;
  pwr_t       [ND-1:0] dom_pwr_q;
  pwr_t                socket_pwr_q;
  logic                avg_out_valid_q;
  pwr_core_t  [NC-1:0] core_avg_q;
  pwr_t       [NP-1:0] part_avg_q;

  for (genvar c = 0; c < NC; c++) begin : g_core_dom
    assign core_dom[c] = dom_t'(c / Cfg.CoresPerDomain);
  end

  // Take the snapshot and start the sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q     <= 1'b0;
      recip_q      <= '0;
      sweep_q      <= 1'b0;
      sweep_core_q <= '0;
    end else if (window_i) begin
      period_q     <= period_i;
      sweep_q      <= 1'b1;
      sweep_core_q <= '0;
      if (period_i) begin
        recip_q <= period_recip_i;
      end
    end else if (sweep_q) begin
      sweep_core_q <= sweep_core_q + 1'b1;
      if (sweep_core_q == LastCore) begin
        sweep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_i) begin
      snap_q     <= core_est_i;
      map_snap_q <= core_map_i;
    end
  end

  // Read one core per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
    end else begin
      rd_valid_q <= sweep_q;
      rd_last_q  <= sweep_q && (sweep_core_q == LastCore);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_q) begin
      rd_core_q  <= sweep_core_q;
      rd_dom_q   <= core_dom[sweep_core_q];
      rd_power_q <= snap_q[sweep_core_q];
      rd_part_q  <= map_snap_q[sweep_core_q];
      rd_psum_q  <= psum_q[sweep_core_q];
    end
  end

  // Accumulate the window sums
  assign psum_next = rd_psum_q + SumW'(rd_power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_acc_q   <= '0;
      dom_acc_q    <= '0;
      socket_acc_q <= '0;
      win_pub_q    <= 1'b0;
    end else begin
      win_pub_q <= rd_valid_q && rd_last_q;
      if (window_i) begin
        part_acc_q   <= '0;
        dom_acc_q    <= '0;
        socket_acc_q <= '0;
      end else if (rd_valid_q) begin
        if (int'(rd_part_q) < NP) begin
          part_acc_q[rd_part_q] <= part_acc_q[rd_part_q] + PwrW'(rd_power_q);
        end
        dom_acc_q[rd_dom_q] <= dom_acc_q[rd_dom_q] + PwrW'(rd_power_q);
        socket_acc_q        <= socket_acc_q + PwrW'(rd_power_q);
      end
    end
  end

  // Hand the period total to the average pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_valid_q <= 1'b0;
      tot_last_q  <= 1'b0;
    end else begin
      tot_valid_q <= rd_valid_q && period_q;
      tot_last_q  <= rd_valid_q && period_q && rd_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q && period_q) begin
      tot_core_q <= rd_core_q;
      tot_q      <= psum_next;
    end
  end

  // Multiply by the reciprocal in two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_last_q  <= 1'b0;
    end else begin
      mul_valid_q <= tot_valid_q;
      mul_last_q  <= tot_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tot_valid_q) begin
      mul_core_q <= tot_core_q;
      prod_lo_q  <= HalfProdW'(tot_q[HalfW-1:0]) * HalfProdW'(recip_q);
      prod_hi_q  <= HalfProdW'(tot_q[SumW-1:HalfW]) * HalfProdW'(recip_q);
    end
  end

  // Combine the halves, floor((hi * 2^16 + lo) / 2^24)
  assign scaled = scaled_t'(((HalfProdW + 1)'(prod_hi_q) + (HalfProdW + 1)'(prod_lo_q >> HalfW))
      >> (RecipShift - HalfW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_valid_q <= 1'b0;
      avg_last_q  <= 1'b0;
    end else begin
      avg_valid_q <= mul_valid_q;
      avg_last_q  <= mul_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      avg_core_q <= mul_core_q;
      avg_q <= (|scaled[ScaledW-1:PwrCoreW]) ? '1 : scaled[PwrCoreW-1:0];
    end
  end

  // Sum partition averages with the map active after the boundary
  assign avg_part = core_map_i[avg_core_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_avg_acc_q <= '0;
      avg_pub_q      <= 1'b0;
    end else begin
      avg_pub_q <= avg_valid_q && avg_last_q;
      if (period_i) begin
        part_avg_acc_q <= '0;
      end else if (avg_valid_q && int'(avg_part) < NP) begin
        part_avg_acc_q[avg_part] <= part_avg_acc_q[avg_part] + PwrW'(avg_q);
      end
    end
  end

  // Update the period sums. During a period sweep each sum holds its core's
  // average until publication, which saves a second 32-entry staging array.
  // The sweep writes only outside period sweeps, so one write port serves both.
  assign psum_wr    = period_q ? avg_valid_q : rd_valid_q;
  assign psum_idx   = period_q ? avg_core_q : rd_core_q;
  assign psum_wdata = period_q ? sum_t'(avg_q) : psum_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psum_q <= '0;
    end else if (avg_pub_q) begin
      psum_q <= '0;
    end else if (psum_wr) begin
      psum_q[psum_idx] <= psum_wdata;
    end
  end

  // Publish
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q     <= 1'b0;
      part_pwr_q      <= '0;
      dom_pwr_q       <= '0;
      socket_pwr_q    <= '0;
      avg_out_valid_q <= 1'b0;
      core_avg_q      <= '0;
      part_avg_q      <= '0;
    end else begin
      win_valid_q     <= win_pub_q;
      avg_out_valid_q <= avg_pub_q;
      if (win_pub_q) begin
        part_pwr_q   <= part_acc_q;
        dom_pwr_q    <= dom_acc_q;
        socket_pwr_q <= socket_acc_q;
      end
      if (avg_pub_q) begin
        for (int c = 0; c < NC; c++) begin
          core_avg_q[c] <= psum_q[c][PwrCoreW-1:0];
        end
        part_avg_q <= part_avg_acc_q;
      end
    end
  end

  assign win_valid_o  = win_valid_q;
  assign part_pwr_o   = part_pwr_q;
  assign dom_pwr_o    = dom_pwr_q;
  assign socket_pwr_o = socket_pwr_q;
  assign avg_valid_o  = avg_out_valid_q;
  assign core_avg_o   = core_avg_q;
  assign part_avg_o   = part_avg_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  logic busy;
  pwr_t dom_total;

  assign busy = sweep_q || rd_valid_q || tot_valid_q || mul_valid_q || avg_valid_q
      || win_pub_q || avg_pub_q;

  always_comb begin
    dom_total = '0;
    for (int d = 0; d < ND; d++) begin
      dom_total += dom_acc_q[d];
    end
  end

  a_period_on_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_i |-> window_i);
  a_sweep_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_i |-> !busy);
  a_avg_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avg_valid_q |-> period_q);
  a_avg_after_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avg_pub_q |-> period_q);
  a_socket_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_pub_q |-> socket_acc_q == dom_total);
`endif

endmodule
