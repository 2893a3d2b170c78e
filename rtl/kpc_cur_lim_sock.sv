// Socket current check

module kpc_cur_lim_sock
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          window_i,
    input  logic                          eval_valid_i,
    input  dom_idx_t                      eval_dom_i,
    input  cur_t                          eval_cur_i,
    input  cur_t                          plat_cur_limit_i,
    input  cur_t                          peak_hyst_i,
    output logic                          thr_o,
    output cur_t     [Cfg.NumDomains-1:0] dom_cur_o,
    output logic                          win_valid_o,
    output cur_t     [Cfg.NumDomains-1:0] win_cur_o
);

  // Least common multiple of 1 to n
  function automatic int unsigned lcm_upto(int unsigned n);
    int unsigned l;
    int unsigned a;
    int unsigned b;
    int unsigned t;
    l = 1;
    for (int unsigned k = 2; k <= n; k++) begin
      a = l;
      b = k;
      while (b != 0) begin
        t = a % b;
        a = b;
        b = t;
      end
      l = l / a * k;
    end
    return l;
  endfunction

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned SumW = CurW + unsigned'($clog2(ND + 1));
  // The rail pipeline evaluates a record of the strobe cycle three cycles later
  localparam int unsigned WinDelay = 4;
  // Socket projection compares NC (S - B) with n (L - B), signed, n at most NC
  localparam int unsigned RecCountW = unsigned'($clog2(NC + 1));
  // Socket projection from no fewer than two domains' records
  localparam int unsigned ProjMinRecords = (2 * CPD < NC) ? 2 * CPD : NC;
  localparam int unsigned ProjW = SumW + RecCountW + 2;
  // Domain projections are kept times DomScale, so that every weight CPD / m is whole
  localparam int unsigned DomScale = lcm_upto(CPD);
  localparam int unsigned DomCountW = unsigned'($clog2(CPD + 1));
  // Outside a throttle episode a domain is projected from no fewer than two records
  localparam int unsigned DomMinRecords = (CPD < 2) ? CPD : 2;
  localparam int unsigned DomWeightW = unsigned'($clog2(DomScale * CPD + 1)) + 1;
  localparam int unsigned ExcessW = CurW + DomWeightW + 1;
  localparam int unsigned ExcessSumW = ExcessW + unsigned'($clog2(ND + 1));
  localparam int unsigned DomProjW = SumW + DomWeightW + unsigned'($clog2(ND + 1)) + 2;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [RecCountW-1:0] rec_count_t;
  typedef logic signed [ProjW-1:0] proj_t;
  typedef logic [DomCountW-1:0] dom_count_t;
  typedef logic signed [DomWeightW-1:0] dom_weight_t;
  typedef logic signed [ExcessW-1:0] excess_t;
  typedef logic signed [ExcessSumW-1:0] excess_sum_t;
  typedef logic signed [DomProjW-1:0] dom_proj_t;
  typedef dom_weight_t [CPD:0] dom_weight_table_t;

  // Excess weight DomScale (CPD / max(m, floor) - 1) for m records of a domain
  function automatic dom_weight_table_t excess_weights(int unsigned floor);
    dom_weight_table_t table_value;
    table_value[0] = '0;
    for (int unsigned m = 1; m <= CPD; m++) begin
      table_value[m] = dom_weight_t'(DomScale * CPD / ((m < floor) ? floor : m) - DomScale);
    end
    return table_value;
  endfunction

  localparam dom_weight_table_t ExcessWeight = excess_weights(DomMinRecords);
  localparam dom_weight_table_t ExcessWeightThr = excess_weights(1);
  localparam rec_count_t CountFull = rec_count_t'(NC);
  localparam rec_count_t CountMin = rec_count_t'(ProjMinRecords);
  localparam dom_count_t DomCountFull = dom_count_t'(CPD);

  cur_t        [      ND-1:0] cur_q;
  sum_t                       sum_q;
  logic                       thr_q;
  logic        [WinDelay-1:0] win_dly_q;
  cur_t        [      ND-1:0] snap_q;
  sum_t                       base_q;
  rec_count_t                 count_q;
  logic                       thr_seen_q;
  logic                       thr_last_q;
  dom_count_t  [      ND-1:0] dom_count_q;
  excess_t     [      ND-1:0] excess_q;
  excess_sum_t                excess_sum_q;

  sum_t                       sum_next;
  sum_t                       release_lim;
  logic                       win_close;
  sum_t                       base;
  rec_count_t                 count_prev;
  rec_count_t                 count;
  rec_count_t                 count_proj;
  proj_t                      base_s;
  proj_t                      rise;
  proj_t                      set_room;
  proj_t                      release_room;
  logic                       thr_seen;
  logic                       thr_last;
  cur_t                       dom_base;
  dom_count_t                 dom_count_prev;
  dom_count_t                 dom_count;
  dom_weight_t                dom_weight;
  excess_t                    dom_rise;
  excess_t                    dom_spread;
  excess_t                    dom_floor;
  excess_t                    excess_new;
  excess_t                    excess_prev;
  excess_sum_t                excess_sum_prev;
  excess_sum_t                excess_sum_next;
  dom_proj_t                  dom_proj;
  dom_proj_t                  dom_set_lim;
  dom_proj_t                  dom_release_lim;
  logic                       sock_over;
  logic                       sock_under;
  logic                       over;
  logic                       under;

  // Replace the domain's current in the socket sum
  assign sum_next = sum_q - sum_t'(cur_q[eval_dom_i]) + sum_t'(eval_cur_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      sum_q <= '0;
    end else if (eval_valid_i) begin
      cur_q[eval_dom_i] <= eval_cur_i;
      sum_q             <= sum_next;
    end
  end

  // Restart the window base and record count once the last window is complete
  assign win_close  = win_dly_q[WinDelay-1];
  assign base       = win_close ? sum_q : base_q;
  assign count_prev = win_close ? '0 : count_q;
  assign count      = (count_prev == CountFull) ? CountFull : count_prev + 1'b1;

  // Note whether the socket flag was high in the last window
  assign thr_seen   = win_close ? thr_q : (thr_seen_q | thr_q);
  assign thr_last   = win_close ? (thr_seen_q | thr_q) : thr_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q     <= '0;
      count_q    <= '0;
      thr_seen_q <= 1'b0;
      thr_last_q <= 1'b0;
    end else begin
      base_q     <= base;
      count_q    <= eval_valid_i ? count : count_prev;
      thr_seen_q <= thr_seen;
      thr_last_q <= thr_last;
    end
  end

  assign release_lim = (plat_cur_limit_i > peak_hyst_i) ?
      sum_t'(plat_cur_limit_i) - sum_t'(peak_hyst_i) : '0;

  // Project the window's sum from its first n records, without a divide.
  // With m = max(n, ProjMinRecords), the projection B + (S - B) NC / m is
  // above X when NC (S - B) > m (X - B).
  assign count_proj = (count < CountMin) ? CountMin : count;
  assign base_s = proj_t'(base);
  assign rise = proj_t'(NC) * (proj_t'(sum_next) - base_s);
  assign set_room = proj_t'(count_proj) * (proj_t'(plat_cur_limit_i) - base_s);
  assign release_room = proj_t'(count_proj) * (proj_t'(release_lim) - base_s);
  assign sock_over = rise > set_room;
  assign sock_under = rise <= release_room;

  // Count the domain's records of the window
  assign dom_base = win_close ? cur_q[eval_dom_i] : snap_q[eval_dom_i];
  assign dom_count_prev = win_close ? '0 : dom_count_q[eval_dom_i];
  assign dom_count = (dom_count_prev == DomCountFull) ? DomCountFull : dom_count_prev + 1'b1;
  assign dom_weight = thr_last ? ExcessWeightThr[dom_count] : ExcessWeight[dom_count];

  // Extend the domain's change to all its cores. The excess over the plain
  // sum is kept instead of the projection itself, so the window close only
  // clears it. Its floor keeps the projected domain current at or above 0.
  assign dom_rise = excess_t'(eval_cur_i) - excess_t'(dom_base);
  assign dom_spread = excess_t'(dom_weight) * dom_rise;
  assign dom_floor = -(excess_t'(DomScale) * excess_t'(eval_cur_i));
  assign excess_new = (dom_spread < dom_floor) ? dom_floor : dom_spread;
  assign excess_prev = win_close ? '0 : excess_q[eval_dom_i];
  assign excess_sum_prev = win_close ? '0 : excess_sum_q;
  assign excess_sum_next = excess_sum_prev - excess_sum_t'(excess_prev) + excess_sum_t'(excess_new);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_count_q  <= '0;
      excess_q     <= '0;
      excess_sum_q <= '0;
    end else begin
      if (win_close) begin
        dom_count_q  <= '0;
        excess_q     <= '0;
        excess_sum_q <= '0;
      end
      if (eval_valid_i) begin
        dom_count_q[eval_dom_i] <= dom_count;
        excess_q[eval_dom_i]    <= excess_new;
        excess_sum_q            <= excess_sum_next;
      end
    end
  end

  // Compare DomScale times the sum of the domain projections
  assign dom_proj = dom_proj_t'(DomScale) * dom_proj_t'(sum_next) + dom_proj_t'(excess_sum_next);
  assign dom_set_lim = dom_proj_t'(DomScale) * dom_proj_t'(plat_cur_limit_i);
  assign dom_release_lim = dom_proj_t'(DomScale) * dom_proj_t'(release_lim);

  // Set on the sum or a projection, release only when all are low. The
  // socket projection counts only after a window with the flag high.
  assign over = (sum_next > sum_t'(plat_cur_limit_i)) || (dom_proj > dom_set_lim) ||
      (thr_last && sock_over);
  assign under = (sum_next <= release_lim) && (dom_proj <= dom_release_lim) &&
      (!thr_last || sock_under);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= 1'b0;
    end else if (eval_valid_i) begin
      if (over) begin
        thr_q <= 1'b1;
      end else if (under) begin
        thr_q <= 1'b0;
      end
    end
  end

  // Take the window's currents once its last record has been evaluated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_dly_q <= '0;
      snap_q    <= '0;
    end else begin
      win_dly_q <= {win_dly_q[WinDelay-2:0], window_i};
      if (win_close) begin
        snap_q <= cur_q;
      end
    end
  end

  assign thr_o       = thr_q;
  assign dom_cur_o   = snap_q;
  assign win_valid_o = win_close;
  assign win_cur_o   = cur_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (WinDelay >= 2)
    else $error("kpc_cur_lim_sock: window delay");
    assert (ProjMinRecords >= 1 && ProjMinRecords <= NC)
    else $error("kpc_cur_lim_sock: projection record minimum");
    assert (DomMinRecords >= 1 && DomMinRecords <= CPD)
    else $error("kpc_cur_lim_sock: domain record minimum");
    for (int unsigned m = 1; m <= CPD; m++) begin
      assert ((DomScale * CPD) % m == 0)
      else $error("kpc_cur_lim_sock: domain weight for %0d records is not whole", m);
    end
  end

  // Shadow sums of the latest currents and of the domain excesses
  sum_t        shadow_sum;
  excess_sum_t shadow_excess;

  always_comb begin
    shadow_sum    = '0;
    shadow_excess = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      shadow_sum    = shadow_sum + sum_t'(cur_q[d]);
      shadow_excess = shadow_excess + excess_sum_t'(excess_q[d]);
    end
  end

  a_sum_of_currents :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_q == shadow_sum);

  a_sum_of_excess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) excess_sum_q == shadow_excess);

  a_domain_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> unsigned'(int'(eval_dom_i)) < ND);

  a_flag_over_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && sum_next > sum_t'(plat_cur_limit_i) |=> thr_q);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountFull);

  for (genvar d = 0; d < ND; d++) begin : g_dom_asserts
    a_dom_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dom_count_q[d] <= DomCountFull);
  end

  // A full window projects to its own sum, and so does a domain with all its records
  a_full_window_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && count == CountFull |->
      (rise > set_room) == (sum_next > sum_t'(plat_cur_limit_i)));

  a_full_domain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && dom_count == DomCountFull |-> excess_new == '0);

  // A projected domain current is never below 0
  a_domain_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_valid_i |-> excess_new >= dom_floor);

  a_flag_domain_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && dom_proj > dom_set_lim |=> thr_q);

  a_flag_socket_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && thr_last && rise > set_room |=> thr_q);

  a_no_release_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && thr_q && sum_next > release_lim |=> thr_q);
`endif

endmodule
