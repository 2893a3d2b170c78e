// Rail peak-current check

module kpc_cur_lim_rail
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    localparam int unsigned ScaledW = PwrCoreW + 5,
    localparam int unsigned DomSumW = ScaledW + unsigned'($clog2(Cfg.CoresPerDomain))
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  est_rec_t                                   est_i,
    input  cur_t     [Cfg.NumDomains-1:0]              peak_limit_i,
    input  vcode_t   [Cfg.NumDomains-1:0]              vcode_i,
    input  cur_t                                       plat_cur_limit_i,
    input  cur_t                                       peak_hyst_i,
    output logic     [Cfg.NumDomains-1:0]              thr_o,
    output logic     [Cfg.NumDomains-1:0][DomSumW-1:0] dom_p25_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned DomShift = unsigned'($clog2(CPD));
  localparam int unsigned HalfCores = CPD / 2;
  localparam int unsigned HalfW = ScaledW + unsigned'($clog2(CPD - HalfCores + 1));
  localparam int unsigned ProdW = CurW + VcodeW;
  localparam int unsigned CmpW = ProdW + 1;

  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic [DomSumW-1:0] dom_sum_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [ProdW-1:0] prod_t;

  // Latest core totals, pre-scaled by 25
  scaled_t     [NC-1:0] core_p25_q;
  dom_sum_t    [ND-1:0] dom_p25_q;
  logic        [ND-1:0] thr_q;

  // Stage 1: record registered
  logic                 s1_valid_q;
  dom_idx_t             s1_dom_q;
  cur_t                 s1_limit_q;
  cur_t                 s1_hyst_q;
  vcode_t               s1_vcode_q;

  // Stage 2: half sums and limit products
  logic                 s2_valid_q;
  dom_idx_t             s2_dom_q;
  half_t                s2_lo_q;
  half_t                s2_hi_q;
  prod_t                s2_limit_q;
  prod_t                s2_hyst_q;
  logic                 s2_vzero_q;

  // Stage 3: domain power and release product
  logic                 s3_valid_q;
  dom_idx_t             s3_dom_q;
  dom_sum_t             s3_p25_q;
  prod_t                s3_limit_q;
  prod_t                s3_release_q;
  logic                 s3_vzero_q;

  dom_idx_t             rec_dom;
  scaled_t              rec_p25;
  cur_t                 rec_limit;
  half_t                lo_sum;
  half_t                hi_sum;
  dom_sum_t             p25_sum;
  prod_t                release_prod;
  logic                 over;
  logic                 under;
  logic                 unused_dyn;
  int unsigned          dom_base;

  // Decode the record, the dynamic part is not used
  assign unused_dyn = ^est_i.dyn;
  assign rec_dom = dom_idx_t'(est_i.core >> DomShift);
  assign rec_p25 = (scaled_t'(est_i.total) << 4) + (scaled_t'(est_i.total) << 3)
      + scaled_t'(est_i.total);
  assign rec_limit = (peak_limit_i[rec_dom] < plat_cur_limit_i) ? peak_limit_i[rec_dom]
      : plat_cur_limit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_p25_q <= '0;
      s1_valid_q <= 1'b0;
      s1_dom_q   <= '0;
      s1_limit_q <= '0;
      s1_hyst_q  <= '0;
      s1_vcode_q <= '0;
    end else begin
      s1_valid_q <= est_i.valid;
      if (est_i.valid) begin
        core_p25_q[est_i.core] <= rec_p25;
        s1_dom_q               <= rec_dom;
        s1_limit_q             <= rec_limit;
        s1_hyst_q              <= peak_hyst_i;
        s1_vcode_q             <= vcode_i[rec_dom];
      end
    end
  end

  // Sum the two halves of the domain
  always_comb begin
    dom_base = CPD * unsigned'(int'(s1_dom_q));
    lo_sum   = '0;
    hi_sum   = '0;
    for (int unsigned j = 0; j < CPD; j++) begin
      if (j < HalfCores) begin
        lo_sum = lo_sum + half_t'(core_p25_q[dom_base+j]);
      end else begin
        hi_sum = hi_sum + half_t'(core_p25_q[dom_base+j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_dom_q   <= '0;
      s2_lo_q    <= '0;
      s2_hi_q    <= '0;
      s2_limit_q <= '0;
      s2_hyst_q  <= '0;
      s2_vzero_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_dom_q   <= s1_dom_q;
        s2_lo_q    <= lo_sum;
        s2_hi_q    <= hi_sum;
        s2_limit_q <= prod_t'(s1_limit_q) * prod_t'(s1_vcode_q);
        s2_hyst_q  <= prod_t'(s1_hyst_q) * prod_t'(s1_vcode_q);
        s2_vzero_q <= (s1_vcode_q == '0);
      end
    end
  end

  // Add the halves, release product saturates at zero
  assign p25_sum = dom_sum_t'(s2_lo_q) + dom_sum_t'(s2_hi_q);
  assign release_prod = (s2_limit_q > s2_hyst_q) ? s2_limit_q - s2_hyst_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_p25_q    <= '0;
      s3_valid_q   <= 1'b0;
      s3_dom_q     <= '0;
      s3_p25_q     <= '0;
      s3_limit_q   <= '0;
      s3_release_q <= '0;
      s3_vzero_q   <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        dom_p25_q[s2_dom_q] <= p25_sum;
        s3_dom_q            <= s2_dom_q;
        s3_p25_q            <= p25_sum;
        s3_limit_q          <= s2_limit_q;
        s3_release_q        <= release_prod;
        s3_vzero_q          <= s2_vzero_q;
      end
    end
  end

  // Compare 25 P against 2 I v
  assign over  = CmpW'(s3_p25_q) > {s3_limit_q, 1'b0};
  assign under = CmpW'(s3_p25_q) <= {s3_release_q, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= '0;
    end else if (s3_valid_q && !s3_vzero_q) begin
      if (over) begin
        thr_q[s3_dom_q] <= 1'b1;
      end else if (under) begin
        thr_q[s3_dom_q] <= 1'b0;
      end
    end
  end

  assign thr_o     = thr_q;
  assign dom_p25_o = dom_p25_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (CPD == (1 << DomShift))
    else $error("kpc_cur_lim_rail: cores per domain must be a power of two");
    assert (DomSumW <= CmpW)
    else $error("kpc_cur_lim_rail: domain power wider than the compare");
  end

  a_core_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      est_i.valid |-> unsigned'(int'(est_i.core)) < NC);

  a_release_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> s3_release_q <= s3_limit_q);

  a_set_clear_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> !(over && under));
`endif

endmodule
