// Bilinear leakage interpolator

module kpc_pwr_est_leak
  import kpc_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  vcode_t      vcode_i,
    input  temp_t       temp_i,
    input  leak_table_t leak_i,
    output pwr_core_t   leak_o
);

  localparam int unsigned VIdxW = $clog2(LeakVPoints);
  localparam int unsigned TIdxW = $clog2(LeakTPoints);
  localparam int unsigned VFracW = VcodeW - VIdxW;
  localparam int unsigned TFracW = TempW - TIdxW;
  localparam int unsigned DiffW = PwrCoreW + 1;
  localparam int unsigned VProdW = DiffW + VFracW + 1;
  localparam int unsigned TProdW = DiffW + TFracW + 1;
  localparam int unsigned Stages = 6;

  typedef logic [VIdxW-1:0] v_idx_t;
  typedef logic [TIdxW-1:0] t_idx_t;
  typedef logic [VFracW-1:0] v_frac_t;
  typedef logic [TFracW-1:0] t_frac_t;
  typedef logic signed [DiffW-1:0] diff_t;

  localparam v_idx_t VIdxTop = v_idx_t'(LeakVPoints - 1);
  localparam t_idx_t TIdxTop = t_idx_t'(LeakTPoints - 1);

  logic        [Stages-1:0] stage_q;

  // Corner lookup
  v_idx_t                   v_lo;
  v_idx_t                   v_hi;
  t_idx_t                   t_lo;
  t_idx_t                   t_hi;

  pwr_core_t                p00_q;
  pwr_core_t                p10_q;
  pwr_core_t                p01_q;
  pwr_core_t                p11_q;
  v_frac_t                  v_frac_q;
  t_frac_t                  t_frac_q;

  // Voltage differences
  diff_t                    dv0_q;
  diff_t                    dv1_q;
  pwr_core_t                p00_d1_q;
  pwr_core_t                p01_d1_q;
  v_frac_t                  v_frac_d1_q;
  t_frac_t                  t_frac_d1_q;

  // Voltage products
  logic signed [VProdW-1:0] mv0_q;
  logic signed [VProdW-1:0] mv1_q;
  pwr_core_t                p00_d2_q;
  pwr_core_t                p01_d2_q;
  t_frac_t                  t_frac_d2_q;

  // Voltage interpolation
  logic signed [VProdW-1:0] a_full;
  logic signed [VProdW-1:0] b_full;
  pwr_core_t                a_q;
  pwr_core_t                b_q;
  t_frac_t                  t_frac_d3_q;

  // Temperature difference
  diff_t                    dt_q;
  pwr_core_t                a_d4_q;
  t_frac_t                  t_frac_d4_q;

  // Temperature product
  logic signed [TProdW-1:0] mt_q;
  pwr_core_t                a_d5_q;

  // Temperature interpolation
  logic signed [TProdW-1:0] leak_full;
  pwr_core_t                leak_q;

  // Track the operand through the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], valid_i};
    end
  end

  // Pick the four corners, clamping the top segment to its last point
  assign v_lo = vcode_i[VcodeW-1-:VIdxW];
  assign t_lo = temp_i[TempW-1-:TIdxW];
  assign v_hi = (v_lo == VIdxTop) ? VIdxTop : v_lo + 1'b1;
  assign t_hi = (t_lo == TIdxTop) ? TIdxTop : t_lo + 1'b1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      p00_q    <= leak_i[v_lo][t_lo];
      p10_q    <= leak_i[v_hi][t_lo];
      p01_q    <= leak_i[v_lo][t_hi];
      p11_q    <= leak_i[v_hi][t_hi];
      v_frac_q <= vcode_i[VFracW-1:0];
      t_frac_q <= temp_i[TFracW-1:0];
    end
  end

  // Subtract along the voltage axis
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      dv0_q       <= diff_t'({1'b0, p10_q}) - diff_t'({1'b0, p00_q});
      dv1_q       <= diff_t'({1'b0, p11_q}) - diff_t'({1'b0, p01_q});
      p00_d1_q    <= p00_q;
      p01_d1_q    <= p01_q;
      v_frac_d1_q <= v_frac_q;
      t_frac_d1_q <= t_frac_q;
    end
  end

  // Multiply by the voltage fraction
  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      mv0_q       <= VProdW'(dv0_q) * VProdW'($signed({1'b0, v_frac_d1_q}));
      mv1_q       <= VProdW'(dv1_q) * VProdW'($signed({1'b0, v_frac_d1_q}));
      p00_d2_q    <= p00_d1_q;
      p01_d2_q    <= p01_d1_q;
      t_frac_d2_q <= t_frac_d1_q;
    end
  end

  // Add back the lower point, the shift rounds toward minus infinity
  assign a_full = $signed({{(VProdW - PwrCoreW) {1'b0}}, p00_d2_q}) + (mv0_q >>> VFracW);
  assign b_full = $signed({{(VProdW - PwrCoreW) {1'b0}}, p01_d2_q}) + (mv1_q >>> VFracW);

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      a_q         <= a_full[PwrCoreW-1:0];
      b_q         <= b_full[PwrCoreW-1:0];
      t_frac_d3_q <= t_frac_d2_q;
    end
  end

  // Subtract along the temperature axis
  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      dt_q        <= diff_t'({1'b0, b_q}) - diff_t'({1'b0, a_q});
      a_d4_q      <= a_q;
      t_frac_d4_q <= t_frac_d3_q;
    end
  end

  // Multiply by the temperature fraction
  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      mt_q   <= TProdW'(dt_q) * TProdW'($signed({1'b0, t_frac_d4_q}));
      a_d5_q <= a_d4_q;
    end
  end

  // Add back the voltage-interpolated lower point
  assign leak_full = $signed({{(TProdW - PwrCoreW) {1'b0}}, a_d5_q}) + (mt_q >>> TFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q <= '0;
    end else if (stage_q[5]) begin
      leak_q <= leak_full[PwrCoreW-1:0];
    end
  end

  assign leak_o = leak_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  a_a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[2] |-> a_full >= 0 && a_full < (1 <<< PwrCoreW));
  a_b_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[2] |-> b_full >= 0 && b_full < (1 <<< PwrCoreW));
  a_leak_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[5] |-> leak_full >= 0 && leak_full < (1 <<< PwrCoreW));
`endif

endmodule
