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
  localparam int unsigned Stages = 7;

  typedef logic [VIdxW-1:0] v_idx_t;
  typedef logic [TIdxW-1:0] t_idx_t;
  typedef logic [VFracW-1:0] v_frac_t;
  typedef logic [TFracW-1:0] t_frac_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [VProdW-1:0] v_prod_t;
  typedef logic signed [TProdW-1:0] t_prod_t;
  typedef pwr_core_t [LeakVPoints-1:0] leak_row_t;

  localparam v_idx_t VIdxTop = v_idx_t'(LeakVPoints - 1);
  localparam t_idx_t TIdxTop = t_idx_t'(LeakTPoints - 1);

  // Stage n is cycle n+1 after valid_i
  localparam int StageRowHi = 0;
  localparam int StageDiffHi = 1;
  localparam int StageMulLo = 1;
  localparam int StageMulHi = 2;
  localparam int StageAddLo = 2;
  localparam int StageAddHi = 3;
  localparam int StageTempDiff = 4;
  localparam int StageTempMul = 5;
  localparam int StageLeak = 6;

  logic      [Stages-1:0] stage_q;

  // Row read, lower temperature row first
  v_idx_t                 v_lo;
  v_idx_t                 v_hi;
  t_idx_t                 t_lo;
  t_idx_t                 t_hi;
  logic                   row_read;
  t_idx_t                 row_idx;
  leak_row_t              row;
  pwr_core_t              point_lo_q;
  pwr_core_t              point_hi_q;
  v_frac_t                v_frac_q;
  t_frac_t                t_frac_q;

  // Voltage interpolation, one row per cycle
  logic                   diff_en;
  logic                   mul_en;
  diff_t                  dv_q;
  pwr_core_t              base_q;
  v_prod_t                mv_q;
  pwr_core_t              base_d_q;
  v_prod_t                row_full;
  pwr_core_t              a_q;
  pwr_core_t              b_q;
  t_frac_t                t_frac_d_q;

  // Temperature interpolation
  diff_t                  dt_q;
  pwr_core_t              a_d_q;
  t_prod_t                mt_q;
  pwr_core_t              a_d2_q;
  t_prod_t                leak_full;
  pwr_core_t              leak_q;

  // Track the operand through the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], valid_i};
    end
  end

  // Clamp the top segment of each axis to its last point
  assign v_lo = vcode_i[VcodeW-1-:VIdxW];
  assign t_lo = temp_i[TempW-1-:TIdxW];
  assign v_hi = (v_lo == VIdxTop) ? VIdxTop : v_lo + 1'b1;
  assign t_hi = (t_lo == TIdxTop) ? TIdxTop : t_lo + 1'b1;

  // Read one temperature row, then its two voltage points
  assign row_read = valid_i || stage_q[StageRowHi];
  assign row_idx = stage_q[StageRowHi] ? t_hi : t_lo;

  for (genvar v = 0; v < LeakVPoints; v++) begin : g_row
    assign row[v] = leak_i[v][row_idx];
  end

  always_ff @(posedge clk_i) begin
    if (row_read) begin
      point_lo_q <= row[v_lo];
      point_hi_q <= row[v_hi];
    end
    if (valid_i) begin
      v_frac_q <= vcode_i[VFracW-1:0];
      t_frac_q <= temp_i[TFracW-1:0];
    end
  end

  // Subtract along the voltage axis
  assign diff_en = stage_q[StageRowHi] || stage_q[StageDiffHi];

  always_ff @(posedge clk_i) begin
    if (diff_en) begin
      dv_q   <= diff_t'({1'b0, point_hi_q}) - diff_t'({1'b0, point_lo_q});
      base_q <= point_lo_q;
    end
  end

  // Multiply by the voltage fraction
  assign mul_en = stage_q[StageMulLo] || stage_q[StageMulHi];

  always_ff @(posedge clk_i) begin
    if (mul_en) begin
      mv_q     <= VProdW'(dv_q) * VProdW'($signed({1'b0, v_frac_q}));
      base_d_q <= base_q;
    end
  end

  // Add back the lower point, the shift rounds toward minus infinity
  assign row_full = $signed({{(VProdW - PwrCoreW) {1'b0}}, base_d_q}) + (mv_q >>> VFracW);

  always_ff @(posedge clk_i) begin
    if (stage_q[StageAddLo]) begin
      a_q <= row_full[PwrCoreW-1:0];
    end
    if (stage_q[StageAddHi]) begin
      b_q        <= row_full[PwrCoreW-1:0];
      t_frac_d_q <= t_frac_q;
    end
  end

  // Subtract along the temperature axis
  always_ff @(posedge clk_i) begin
    if (stage_q[StageTempDiff]) begin
      dt_q  <= diff_t'({1'b0, b_q}) - diff_t'({1'b0, a_q});
      a_d_q <= a_q;
    end
  end

  // Multiply by the temperature fraction
  always_ff @(posedge clk_i) begin
    if (stage_q[StageTempMul]) begin
      mt_q   <= TProdW'(dt_q) * TProdW'($signed({1'b0, t_frac_d_q}));
      a_d2_q <= a_d_q;
    end
  end

  // Add back the voltage-interpolated lower point
  assign leak_full = $signed({{(TProdW - PwrCoreW) {1'b0}}, a_d2_q}) + (mt_q >>> TFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q <= '0;
    end else if (stage_q[StageLeak]) begin
      leak_q <= leak_full[PwrCoreW-1:0];
    end
  end

  assign leak_o = leak_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_q[StageAddLo] || stage_q[StageAddHi]) |->
      row_full >= 0 && row_full < (1 <<< PwrCoreW));
  a_leak_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[StageLeak] |-> leak_full >= 0 && leak_full < (1 <<< PwrCoreW));
  a_operand_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |=> !valid_i ##1 !valid_i ##1 !valid_i);
`endif

endmodule
