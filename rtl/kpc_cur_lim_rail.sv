// Rail peak-current check

module kpc_cur_lim_rail
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type vr_req_t = kpc_pkg::vr_req_t,
    parameter type vr_rsp_t = kpc_pkg::vr_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  est_rec_t                      est_i,
    input  cur_t     [Cfg.NumDomains-1:0] peak_limit_i,
    input  vcode_t   [Cfg.NumDomains-1:0] vcode_i,
    input  vcode_t   [Cfg.NumDomains-1:0] boot_vcode_i,
    input  vr_req_t  [Cfg.NumDomains-1:0] vr_req_i,
    input  vr_rsp_t  [Cfg.NumDomains-1:0] vr_rsp_i,
    input  cur_t                          plat_cur_limit_i,
    input  cur_t                          peak_hyst_i,
    output logic     [Cfg.NumDomains-1:0] thr_o,
    output vcode_t   [Cfg.NumDomains-1:0] check_vcode_o,
    output dom_idx_t                      next_dom_o,
    output logic                          eval_valid_o,
    output dom_idx_t                      eval_dom_o,
    output cur_t                          eval_cur_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned DomShift = unsigned'($clog2(CPD));
  // Power side of the compares, 25 P against 2 I v
  localparam int unsigned PwrScale = 25;
  localparam int unsigned CurScale = 2;
  localparam int unsigned ScaledW = PwrCoreW + unsigned'($clog2(PwrScale));
  localparam int unsigned DomSumW = ScaledW + DomShift;
  localparam int unsigned ProdW = CurW + VcodeW;
  localparam int unsigned CmpW = ProdW + 1;
  localparam int unsigned NumCodes = 1 << VcodeW;
  // 25 P / (2 v) is floor(25 P * ceil(2^32 / (2 v)) / 2^32) for every 23-bit 25 P
  // and every code, so one multiply gives the exact quotient
  localparam int unsigned CurRecipShift = 32;
  localparam int unsigned CurRecipW = CurRecipShift;
  localparam int unsigned QuotProdW = DomSumW + CurRecipW;
  localparam int unsigned QuotW = QuotProdW - CurRecipShift;

  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic [DomSumW-1:0] dom_sum_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic [CurRecipW-1:0] cur_recip_t;
  typedef logic [QuotProdW-1:0] quot_prod_t;
  typedef logic [QuotW-1:0] quot_t;
  typedef cur_recip_t [NumCodes-1:0] recip_table_t;

  // Reciprocal table, ceil(2^31 / v), 0 for code 0
  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    longint unsigned one;
    one = longint'(1) << (CurRecipShift - 1);
    table_value[0] = '0;
    for (int unsigned code = 1; code < NumCodes; code++) begin
      table_value[code] = cur_recip_t'((one + longint'(code) - 1) / longint'(code));
    end
    return table_value;
  endfunction

  localparam recip_table_t CurPerPwr = recip_table();

  // Voltage the checks use
  logic        [ND-1:0] known_q;
  vcode_t      [ND-1:0] base_code;
  vcode_t      [ND-1:0] check_code;
  logic        [ND-1:0] vr_open;
  logic        [ND-1:0] vr_take;

  // Latest core totals, pre-scaled by 25
  scaled_t     [NC-1:0] core_p25_q;
  logic        [ND-1:0] thr_q;

  // Stage 1: record registered
  logic                 s1_valid_q;
  dom_idx_t             s1_dom_q;
  cur_t                 s1_limit_q;
  cur_t                 s1_hyst_q;
  vcode_t               s1_vcode_q;

  // Stage 2: domain power, limit products and reciprocal
  logic                 s2_valid_q;
  dom_idx_t             s2_dom_q;
  dom_sum_t             s2_p25_q;
  prod_t                s2_limit_q;
  prod_t                s2_hyst_q;
  vcode_t               s2_vcode_q;
  cur_recip_t           s2_recip_q;

  // Stage 3: compare operands and the domain current
  logic                 s3_valid_q;
  dom_idx_t             s3_dom_q;
  dom_sum_t             s3_p25_q;
  prod_t                s3_limit_q;
  prod_t                s3_release_q;
  logic                 s3_vzero_q;
  cur_t                 s3_cur_q;

  dom_idx_t             rec_dom;
  scaled_t              rec_p25;
  cur_t                 rec_limit;
  dom_sum_t             p25_sum;
  prod_t                release_prod;
  quot_prod_t           quot_prod;
  quot_t                quot;
  cur_t                 dom_cur;
  logic                 over;
  logic                 under;
  logic                 unused_dyn;
  logic                 unused_quot_frac;
  int unsigned          dom_base;

  // Take the lower of the rail and the requested code while a request is
  // open. The sequencer loads the state code from the request on the edge
  // that takes the acknowledge, which is the edge that sets known_q.
  for (genvar d = 0; d < ND; d++) begin : g_check_code
    assign vr_open[d] = vr_req_i[d].req;
    assign vr_take[d] = vr_req_i[d].req && vr_rsp_i[d].ack;
    assign base_code[d] = known_q[d] ? vcode_i[d] : boot_vcode_i[d];
    assign check_code[d] = (vr_open[d] && (vr_req_i[d].code < base_code[d])) ?
        vr_req_i[d].code : base_code[d];
  end

  // Mark the rail known at its first acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      known_q <= known_q | vr_take;
    end
  end

  assign check_vcode_o = check_code;

  // Decode the record, the dynamic part is not used
  assign unused_dyn = ^est_i.dyn;
  assign rec_dom = dom_idx_t'(est_i.core >> DomShift);
  assign rec_p25 = scaled_t'(est_i.total) * scaled_t'(PwrScale);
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
        s1_vcode_q             <= check_code[rec_dom];
      end
    end
  end

  // Sum the cores of the domain
  always_comb begin
    dom_base = CPD * unsigned'(int'(s1_dom_q));
    p25_sum  = '0;
    for (int unsigned j = 0; j < CPD; j++) begin
      p25_sum = p25_sum + dom_sum_t'(core_p25_q[dom_base+j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_dom_q   <= '0;
      s2_p25_q   <= '0;
      s2_limit_q <= '0;
      s2_hyst_q  <= '0;
      s2_vcode_q <= '0;
      s2_recip_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_dom_q   <= s1_dom_q;
        s2_p25_q   <= p25_sum;
        s2_limit_q <= prod_t'(s1_limit_q) * prod_t'(s1_vcode_q);
        s2_hyst_q  <= prod_t'(s1_hyst_q) * prod_t'(s1_vcode_q);
        s2_vcode_q <= s1_vcode_q;
        s2_recip_q <= CurPerPwr[s1_vcode_q];
      end
    end
  end

  // Release product saturates at zero
  assign release_prod = (s2_limit_q > s2_hyst_q) ? s2_limit_q - s2_hyst_q : '0;

  // Divide by the code through its reciprocal, then saturate
  assign quot_prod = quot_prod_t'(s2_p25_q) * quot_prod_t'(s2_recip_q);
  assign quot = quot_prod[QuotProdW-1:CurRecipShift];
  assign unused_quot_frac = ^quot_prod[CurRecipShift-1:0];
  assign dom_cur = (quot > quot_t'({CurW{1'b1}})) ? '1 : cur_t'(quot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_dom_q     <= '0;
      s3_p25_q     <= '0;
      s3_limit_q   <= '0;
      s3_release_q <= '0;
      s3_vzero_q   <= 1'b0;
      s3_cur_q     <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_dom_q     <= s2_dom_q;
        s3_p25_q     <= s2_p25_q;
        s3_limit_q   <= s2_limit_q;
        s3_release_q <= release_prod;
        s3_vzero_q   <= (s2_vcode_q == '0);
        s3_cur_q     <= dom_cur;
      end
    end
  end

  // Compare 25 P against 2 I v
  assign over  = CmpW'(s3_p25_q) > CmpW'(s3_limit_q) * CmpW'(CurScale);
  assign under = CmpW'(s3_p25_q) <= CmpW'(s3_release_q) * CmpW'(CurScale);

  // A domain without a voltage carries no current, so code 0 clears
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= '0;
    end else if (s3_valid_q) begin
      if (s3_vzero_q) begin
        thr_q[s3_dom_q] <= 1'b0;
      end else if (over) begin
        thr_q[s3_dom_q] <= 1'b1;
      end else if (under) begin
        thr_q[s3_dom_q] <= 1'b0;
      end
    end
  end

  assign thr_o        = thr_q;
  assign next_dom_o   = s2_dom_q;
  assign eval_valid_o = s3_valid_q;
  assign eval_dom_o   = s3_dom_q;
  assign eval_cur_o   = s3_cur_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (CPD == (1 << DomShift))
    else $error("kpc_cur_lim_rail: cores per domain must be a power of two");
    assert (DomSumW <= CmpW)
    else $error("kpc_cur_lim_rail: domain power wider than the compare");
    assert (DomSumW + VcodeW + 1 <= CurRecipShift)
    else $error("kpc_cur_lim_rail: reciprocal too short for an exact quotient");
  end

  for (genvar d = 0; d < ND; d++) begin : g_check_code_rules
    a_check_not_above_base :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_code[d] <= base_code[d]);

    a_check_base_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !vr_open[d] |-> check_code[d] == base_code[d]);

    a_check_not_above_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vr_open[d] |-> check_code[d] <= vr_req_i[d].code);

    a_check_boot_until_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !known_q[d] && !vr_open[d] |-> check_code[d] == boot_vcode_i[d]);

    a_known_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) known_q[d] |=> known_q[d]);

    a_known_only_at_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !known_q[d] && !vr_take[d] |=> !known_q[d]);

    // The sequencer loads the requested code on the edge that takes the acknowledge
    a_take_loads_code :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vr_take[d] |=> known_q[d] && vcode_i[d] == $past(
        vr_req_i[d].code
    ));
  end

  a_core_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      est_i.valid |-> unsigned'(int'(est_i.core)) < NC);

  a_release_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> s3_release_q <= s3_limit_q);

  a_set_clear_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> !(over && under));

  // The current is the floor of 25 P / (2 v) below saturation, 0 without a voltage
  a_current_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_vcode_q != '0 && dom_cur != '1 |->
      longint'(dom_cur) * CurScale * longint'(s2_vcode_q) <= longint'(s2_p25_q) &&
      longint'(s2_p25_q) < (longint'(dom_cur) + 1) * CurScale * longint'(s2_vcode_q));

  a_current_saturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_vcode_q != '0 && dom_cur == '1 |->
      longint'(s2_p25_q) >= longint'(dom_cur) * CurScale * longint'(s2_vcode_q));

  a_no_voltage_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && s3_vzero_q |=> !thr_q[$past(
      s3_dom_q
  )]);

  a_current_no_voltage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_vcode_q == '0 |-> dom_cur == '0);
`endif

endmodule
