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

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned SumW = CurW + unsigned'($clog2(ND + 1));
  // The rail pipeline evaluates a record of the strobe cycle three cycles later
  localparam int unsigned WinDelay = 4;
  // Projection compares NC (S - B) with m (L - B), signed, m at most NC
  localparam int unsigned RecCountW = unsigned'($clog2(NC + 1));
  // Project from no fewer than two domains' records, so one rail waking moves
  // the projection by at most NC / ProjMinRecords times its own rise
  localparam int unsigned ProjMinRecords = (2 * Cfg.CoresPerDomain < NC) ?
      2 * Cfg.CoresPerDomain : NC;
  localparam int unsigned ProjW = SumW + RecCountW + 2;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [RecCountW-1:0] rec_count_t;
  typedef logic signed [ProjW-1:0] proj_t;

  localparam rec_count_t CountFull = rec_count_t'(NC);
  localparam rec_count_t CountMin = rec_count_t'(ProjMinRecords);

  cur_t       [      ND-1:0] cur_q;
  sum_t                      sum_q;
  logic                      thr_q;
  logic       [WinDelay-1:0] win_dly_q;
  cur_t       [      ND-1:0] snap_q;
  sum_t                      base_q;
  rec_count_t                count_q;

  sum_t                      sum_next;
  sum_t                      release_lim;
  logic                      win_close;
  sum_t                      base;
  rec_count_t                count_prev;
  rec_count_t                count;
  rec_count_t                count_proj;
  proj_t                     base_s;
  proj_t                     rise;
  proj_t                     set_room;
  proj_t                     release_room;
  logic                      over;
  logic                      under;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      count_q <= '0;
    end else begin
      base_q  <= base;
      count_q <= eval_valid_i ? count : count_prev;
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

  // Set on the sum or its projection, release only when both are low
  assign over = (sum_next > sum_t'(plat_cur_limit_i)) || (rise > set_room);
  assign under = (sum_next <= release_lim) && (rise <= release_room);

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
  end

  // Shadow sum of the latest currents
  sum_t shadow_sum;

  always_comb begin
    shadow_sum = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      shadow_sum = shadow_sum + sum_t'(cur_q[d]);
    end
  end

  a_sum_of_currents :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_q == shadow_sum);

  a_domain_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i |-> unsigned'(int'(eval_dom_i)) < ND);

  a_flag_over_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && sum_next > sum_t'(plat_cur_limit_i) |=> thr_q);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountFull);

  // A full window projects to its own sum
  a_full_window_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && count == CountFull |->
      (rise > set_room) == (sum_next > sum_t'(plat_cur_limit_i)));

  a_flag_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_valid_i && rise > set_room |=> thr_q);

  a_no_release_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_valid_i && thr_q && sum_next > release_lim |=> thr_q);
`endif

endmodule
