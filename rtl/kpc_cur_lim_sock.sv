// Socket current check

module kpc_cur_lim_sock
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          window_i,
    input  dom_idx_t                      next_dom_i,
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
  localparam int unsigned DomProjW = ExcessSumW + 2;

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
  localparam dom_count_t DomCountMin = dom_count_t'(DomMinRecords);
  // Records not yet seen at the first record of a window, for the socket projection
  localparam int unsigned FirstUnseen = NC - ((ProjMinRecords > 1) ? ProjMinRecords : 1);

  // Limits of the previous cycle
  cur_t                       limit_q;
  cur_t                       hyst_q;

  // Latest domain currents, the window and the flag
  cur_t        [      ND-1:0] cur_q;
  sum_t                       sum_q;
  logic                       thr_q;
  logic        [WinDelay-1:0] win_dly_q;
  cur_t        [      ND-1:0] snap_q;
  rec_count_t                 count_q;
  logic                       thr_seen_q;
  logic                       thr_last_q;
  dom_count_t  [      ND-1:0] dom_count_q;
  excess_t     [      ND-1:0] excess_q;
  excess_sum_t                excess_sum_q;

  // Operands of the evaluation in this cycle, formed in the cycle before
  sum_t                       rest_q;
  excess_sum_t                rest_excess_q;
  sum_t                       base_q;
  rec_count_t                 rec_count_q;
  proj_t                      unseen_base_q;
  dom_count_t                 dom_rec_q;
  excess_t     [         1:0] base_weighted_q;

  sum_t                       release_lim;
  logic                       win_close;
  logic                       win_close_next;
  logic                       thr_seen;
  logic                       thr_last;
  sum_t                       sum_next;
  rec_count_t                 count_prev;
  rec_count_t                 proj_count;
  proj_t                      rise;
  proj_t                      set_room;
  dom_count_t                 proj_rec;
  excess_t     [       CPD:0] cur_excess_by_rec;
  excess_t     [       CPD:0] cur_proj_by_rec;
  excess_t                    cur_excess;
  excess_t                    cur_proj;
  excess_t                    cur_scaled;
  excess_t                    base_weighted;
  excess_t                    dom_excess;
  logic                       dom_low;
  excess_t                    excess_new;
  excess_sum_t                excess_sum_next;
  dom_proj_t                  others_room;
  dom_proj_t                  dom_room;
  logic                       over_sum;
  logic                       over_dom;
  logic                       over_sock;
  logic                       over;
  logic                       release_close;

  logic                       same_dom;
  sum_t                       sum_after;
  cur_t                       cur_after;
  excess_sum_t                excess_others;
  excess_sum_t                rest_excess_next;
  rec_count_t                 count_after;
  rec_count_t                 rec_count_next;
  rec_count_t                 proj_count_next;
  rec_count_t                 unseen_count_next;
  sum_t                       base_next;
  proj_t                      unseen_base_next;
  dom_count_t                 dom_count_after;
  dom_count_t                 dom_rec_next;
  dom_count_t                 dom_floor_next;
  cur_t                       dom_base_next;
  excess_t     [       CPD:0] base_excess_by_rec;

  // Take the limits of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      hyst_q  <= '0;
    end else begin
      limit_q <= plat_cur_limit_i;
      hyst_q  <= peak_hyst_i;
    end
  end

  assign release_lim = (limit_q > hyst_q) ? sum_t'(limit_q) - sum_t'(hyst_q) : '0;

  // Window close in this cycle and in the next
  assign win_close = win_dly_q[WinDelay-1];
  assign win_close_next = win_dly_q[WinDelay-2];

  // Note whether the socket flag was high in the last window
  assign thr_seen = win_close ? thr_q : (thr_seen_q | thr_q);
  assign thr_last = win_close ? (thr_seen_q | thr_q) : thr_last_q;

  // Replace the domain's current in the socket sum
  assign sum_next = rest_q + sum_t'(eval_cur_i);
  assign over_sum = sum_next > sum_t'(limit_q);

  // Project the window's sum from its first n records, without a divide.
  // With m = max(n, ProjMinRecords), the projection B + (S - B) NC / m is
  // above L when NC c > m L - NC R + (NC - m) B, R the other domains' sum.
  assign count_prev = win_close ? '0 : count_q;
  assign proj_count = (rec_count_q < CountMin) ? CountMin : rec_count_q;
  assign rise = proj_t'(NC) * proj_t'(eval_cur_i);
  assign set_room = proj_t'(proj_count) * proj_t'(limit_q) + unseen_base_q -
      proj_t'(NC) * proj_t'(rest_q);
  assign over_sock = thr_last && (rise > set_room);

  // Weigh the domain's current by DomScale CPD / max(m, floor), and by that less DomScale
  for (genvar m = 0; m <= CPD; m++) begin : g_cur_weight
    assign cur_excess_by_rec[m] = excess_t'(eval_cur_i) * excess_t'(ExcessWeightThr[m]);
    assign cur_proj_by_rec[m]   = excess_t'(eval_cur_i) *
        (excess_t'(ExcessWeightThr[m]) + excess_t'(DomScale));
  end
  assign proj_rec = (!thr_last && dom_rec_q < DomCountMin) ? DomCountMin : dom_rec_q;
  assign cur_excess = cur_excess_by_rec[proj_rec];
  assign cur_proj = cur_proj_by_rec[proj_rec];
  assign cur_scaled = excess_t'(DomScale) * excess_t'(eval_cur_i);
  assign base_weighted = base_weighted_q[thr_last];

  // Extend the domain's change to all its cores. The excess over the plain
  // sum is kept, so that the window close only clears it. Its floor keeps
  // the projected domain current at or above 0.
  assign dom_excess = cur_excess - base_weighted;
  assign dom_low = cur_proj < base_weighted;
  assign excess_new = dom_low ? -cur_scaled : dom_excess;
  assign excess_sum_next = rest_excess_q + excess_sum_t'(excess_new);

  // Compare DomScale D with DomScale L, D the sum of the domain projections,
  // as the domain's projection against the room the other domains leave
  assign others_room = dom_proj_t'(DomScale) * dom_proj_t'(limit_q) -
      dom_proj_t'(DomScale) * dom_proj_t'(rest_q) - dom_proj_t'(rest_excess_q);
  assign dom_room = others_room + dom_proj_t'(base_weighted);
  assign over_dom = (others_room < 0) || (dom_proj_t'(cur_proj) > dom_room);

  // Set on the sum or a projection at an evaluation. The socket projection
  // counts only after a window with the flag high.
  assign over = over_sum || over_dom || over_sock;

  // Release only at a window close, once the window's sum is at the release limit
  assign release_close = win_close && (sum_q <= release_lim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= 1'b0;
    end else if (eval_valid_i && over) begin
      thr_q <= 1'b1;
    end else if (release_close) begin
      thr_q <= 1'b0;
    end
  end

  // Keep the latest currents and the window's record counts and excesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= '0;
      sum_q        <= '0;
      count_q      <= '0;
      dom_count_q  <= '0;
      excess_q     <= '0;
      excess_sum_q <= '0;
      thr_seen_q   <= 1'b0;
      thr_last_q   <= 1'b0;
    end else begin
      count_q    <= eval_valid_i ? rec_count_q : count_prev;
      thr_seen_q <= thr_seen;
      thr_last_q <= thr_last;
      if (win_close) begin
        dom_count_q  <= '0;
        excess_q     <= '0;
        excess_sum_q <= '0;
      end
      if (eval_valid_i) begin
        cur_q[eval_dom_i]       <= eval_cur_i;
        sum_q                   <= sum_next;
        dom_count_q[eval_dom_i] <= dom_rec_q;
        excess_q[eval_dom_i]    <= excess_new;
        excess_sum_q            <= excess_sum_next;
      end
    end
  end

  // Form the operands of the next evaluation, whose domain the rail pipeline
  // gives one cycle ahead. This cycle's evaluation is forwarded into them.
  assign same_dom = eval_valid_i && (eval_dom_i == next_dom_i);
  assign sum_after = eval_valid_i ? sum_next : sum_q;
  assign cur_after = same_dom ? eval_cur_i : cur_q[next_dom_i];

  // Sum the other domains' excesses
  assign excess_others = rest_excess_q - (win_close ? '0 : excess_sum_t'(excess_q[next_dom_i]));
  always_comb begin
    if (win_close_next) begin
      rest_excess_next = '0;
    end else if (same_dom) begin
      rest_excess_next = rest_excess_q;
    end else if (eval_valid_i) begin
      rest_excess_next = excess_others + excess_sum_t'(excess_new);
    end else if (win_close) begin
      rest_excess_next = '0;
    end else begin
      rest_excess_next = excess_sum_q - excess_sum_t'(excess_q[next_dom_i]);
    end
  end

  // Count the records of the next evaluation's window and domain
  assign count_after = eval_valid_i ? rec_count_q : count_prev;
  assign rec_count_next = win_close_next ? rec_count_t'(1) :
      (count_after == CountFull) ? CountFull : count_after + 1'b1;
  assign proj_count_next = (rec_count_next < CountMin) ? CountMin : rec_count_next;
  assign unseen_count_next = CountFull - proj_count_next;
  assign dom_count_after = same_dom ? dom_rec_q : (win_close ? '0 : dom_count_q[next_dom_i]);
  assign dom_rec_next = win_close_next ? dom_count_t'(1) :
      (dom_count_after == DomCountFull) ? DomCountFull : dom_count_after + 1'b1;
  assign dom_floor_next = (dom_rec_next < DomCountMin) ? DomCountMin : dom_rec_next;

  // Scale the window base by the records not yet seen
  assign base_next = win_close_next ? sum_after : base_q;
  assign unseen_base_next = win_close_next ? proj_t'(FirstUnseen) * proj_t'(sum_after) :
      proj_t'(unseen_count_next) * proj_t'(base_q);

  // Weigh the next domain's window base for both record floors
  assign dom_base_next = win_close_next ? cur_after : (win_close ? cur_q[next_dom_i] :
      snap_q[next_dom_i]);
  for (genvar m = 0; m <= CPD; m++) begin : g_base_weight
    assign base_excess_by_rec[m] = excess_t'(dom_base_next) * excess_t'(ExcessWeightThr[m]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_q          <= '0;
      rest_excess_q   <= '0;
      base_q          <= '0;
      rec_count_q     <= '0;
      unseen_base_q   <= '0;
      dom_rec_q       <= '0;
      base_weighted_q <= '0;
    end else begin
      rest_q             <= sum_after - sum_t'(cur_after);
      rest_excess_q      <= rest_excess_next;
      base_q             <= base_next;
      rec_count_q        <= rec_count_next;
      unseen_base_q      <= unseen_base_next;
      dom_rec_q          <= dom_rec_next;
      base_weighted_q[0] <= base_excess_by_rec[dom_floor_next];
      base_weighted_q[1] <= base_excess_by_rec[dom_rec_next];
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

  // Operands of this cycle's evaluation formed directly from the state
  sum_t        check_base;
  cur_t        check_dom_base;
  rec_count_t  check_count;
  dom_count_t  check_dom_count;
  excess_sum_t check_rest_excess;
  dom_proj_t   check_dom_proj;
  proj_t       check_rise;
  proj_t       check_room;
  rec_count_t  check_unseen;

  assign check_count = (count_prev == CountFull) ? CountFull : count_prev + 1'b1;
  assign check_dom_count = win_close ? dom_count_t'(1) :
      (dom_count_q[eval_dom_i] == DomCountFull) ? DomCountFull : dom_count_q[eval_dom_i] + 1'b1;
  assign check_dom_base = win_close ? cur_q[eval_dom_i] : snap_q[eval_dom_i];
  assign check_rest_excess = win_close ? '0 : excess_sum_q - excess_sum_t'(excess_q[eval_dom_i]);
  assign check_dom_proj = dom_proj_t'(DomScale) * dom_proj_t'(sum_next) +
      dom_proj_t'(excess_sum_next);
  assign check_unseen = CountFull - proj_count;
  assign check_rise = proj_t'(NC) * (proj_t'(sum_next) - proj_t'(base_q));
  assign check_room = proj_t'(proj_count) * (proj_t'(limit_q) - proj_t'(base_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_base <= '0;
    end else if (win_close) begin
      check_base <= sum_q;
    end
  end

  a_sum_of_currents :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_q == shadow_sum);

  a_sum_of_excess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) excess_sum_q == shadow_excess);

  a_domain_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> unsigned'(int'(eval_dom_i)) < ND);

  // The rail pipeline names the domain of each evaluation one cycle ahead
  a_next_domain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_valid_i |-> eval_dom_i == $past(
      next_dom_i
  ));

  // The operands formed a cycle ahead equal those formed from the state
  a_rest_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> rest_q == sum_q - sum_t'(cur_q[eval_dom_i]));

  a_rest_excess_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> rest_excess_q == check_rest_excess);

  a_base_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_q == (win_close ? sum_q : check_base));

  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> rec_count_q == check_count);

  a_dom_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> dom_rec_q == check_dom_count);

  a_unseen_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> unseen_base_q == proj_t'(check_unseen) * proj_t'(base_q));

  a_base_weighted_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |->
      base_weighted_q[0] == excess_t'(ExcessWeight[dom_rec_q]) * excess_t'(check_dom_base) &&
      base_weighted_q[1] == excess_t'(ExcessWeightThr[dom_rec_q]) * excess_t'(check_dom_base));

  // The compares against the room left by the rest equal the specified ones
  a_domain_compare_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> over_dom == (check_dom_proj > dom_proj_t'(DomScale) * dom_proj_t'(limit_q)));

  a_socket_compare_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> (rise > set_room) == (check_rise > check_room));

  a_flag_over_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && sum_next > sum_t'(limit_q) |=> thr_q);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountFull);

  for (genvar d = 0; d < ND; d++) begin : g_dom_asserts
    a_dom_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dom_count_q[d] <= DomCountFull);
  end

  // A full window projects to its own sum, and so does a domain with all its records
  a_full_window_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && rec_count_q == CountFull |->
      (rise > set_room) == (sum_next > sum_t'(limit_q)));

  a_full_domain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && dom_rec_q == DomCountFull |-> excess_new == '0);

  // A projected domain current is never below 0
  a_domain_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> excess_new >= -cur_scaled);

  a_flag_domain_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && check_dom_proj > dom_proj_t'(DomScale) * dom_proj_t'(limit_q) |=> thr_q);

  a_flag_socket_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && thr_last && check_rise > check_room |=> thr_q);

  // The flag rises only at a set and falls only at a close at or below the release limit
  a_no_rise_unset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !thr_q && !(eval_valid_i && over) |=> !thr_q);

  a_no_release_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      thr_q && !(win_close && sum_q <= release_lim) |=> thr_q);

  a_release_at_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_close && sum_q <= release_lim && !(eval_valid_i && over) |=> !thr_q);
`endif

endmodule
