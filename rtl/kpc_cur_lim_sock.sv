// Socket current check

module kpc_cur_lim_sock
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter int unsigned DomSumW = 23
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       window_i,
    input  vcode_t   [Cfg.NumDomains-1:0]              vcode_i,
    input  logic     [Cfg.NumDomains-1:0][DomSumW-1:0] dom_p25_i,
    input  cur_t                                       plat_cur_limit_i,
    input  cur_t                                       peak_hyst_i,
    output logic                                       thr_o,
    output cur_t     [Cfg.NumDomains-1:0]              dom_cur_o,
    output logic                                       cur_valid_o,
    output dom_idx_t                                   cur_dom_o,
    output cur_t                                       cur_o,
    output logic                                       done_o
);

  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned SumW = CurW + unsigned'($clog2(ND + 1));
  // The rail pipeline publishes a record's domain power three cycles later
  localparam int unsigned SnapDelay = 3;

  typedef logic [DomSumW-1:0] dom_sum_t;
  typedef logic [SumW-1:0] sum_t;

  logic                     busy_q;
  logic     [SnapDelay-1:0] snap_dly_q;
  vcode_t   [       ND-1:0] snap_vcode_q;
  dom_sum_t [       ND-1:0] snap_p25_q;
  logic                     start_pend_q;
  dom_idx_t                 div_dom_q;
  cur_t     [       ND-1:0] dom_cur_q;
  sum_t                     sum_q;
  logic                     cmp_q;
  logic                     thr_q;

  logic                     accept;
  logic                     last_dom;
  logic                     div_start;
  dom_idx_t                 next_dom;
  logic                     div_busy;
  logic                     div_done;
  dom_sum_t                 div_quot;
  cur_t                     dom_cur;
  sum_t                     release_lim;

  // Accept a strobe only when idle
  assign accept   = window_i && !busy_q;
  assign last_dom = (div_dom_q == dom_idx_t'(ND - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      snap_dly_q   <= '0;
      snap_vcode_q <= '0;
      snap_p25_q   <= '0;
    end else begin
      snap_dly_q <= {snap_dly_q[SnapDelay-2:0], accept};
      if (accept) begin
        busy_q       <= 1'b1;
        snap_vcode_q <= vcode_i;
      end else if (cmp_q) begin
        busy_q <= 1'b0;
      end
      if (snap_dly_q[SnapDelay-1]) begin
        snap_p25_q <= dom_p25_i;
      end
    end
  end

  // Divide the domains in index order, back to back
  assign div_start = start_pend_q || (div_done && !last_dom);
  assign next_dom  = start_pend_q ? '0 : div_dom_q + 1'b1;

  kpc_div #(
      .DividendW(DomSumW),
      .DivisorW (VcodeW)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(snap_p25_q[next_dom]),
      .divisor_i (snap_vcode_q[next_dom]),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quot)
  );

  // Halve and saturate, no voltage reads as no current
  always_comb begin
    if (snap_vcode_q[div_dom_q] == '0) begin
      dom_cur = '0;
    end else if ((div_quot >> 1) > dom_sum_t'({CurW{1'b1}})) begin
      dom_cur = '1;
    end else begin
      dom_cur = cur_t'(div_quot >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pend_q <= 1'b0;
      div_dom_q    <= '0;
      dom_cur_q    <= '0;
      sum_q        <= '0;
      cmp_q        <= 1'b0;
    end else begin
      start_pend_q <= snap_dly_q[SnapDelay-1];
      cmp_q        <= div_done && last_dom;
      if (snap_dly_q[SnapDelay-1]) begin
        sum_q <= '0;
      end else if (div_done) begin
        sum_q <= sum_q + sum_t'(dom_cur);
      end
      if (div_done) begin
        dom_cur_q[div_dom_q] <= dom_cur;
      end
      if (div_start) begin
        div_dom_q <= next_dom;
      end
    end
  end

  // Compare the socket sum with the platform limit
  assign release_lim = (plat_cur_limit_i > peak_hyst_i) ?
      sum_t'(plat_cur_limit_i) - sum_t'(peak_hyst_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= 1'b0;
    end else if (cmp_q) begin
      if (sum_q > sum_t'(plat_cur_limit_i)) begin
        thr_q <= 1'b1;
      end else if (sum_q <= release_lim) begin
        thr_q <= 1'b0;
      end
    end
  end

  assign thr_o       = thr_q;
  assign dom_cur_o   = dom_cur_q;
  assign cur_valid_o = div_done;
  assign cur_dom_o   = div_dom_q;
  assign cur_o       = dom_cur;
  assign done_o      = cmp_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (SnapDelay >= 2)
    else $error("kpc_cur_lim_sock: snapshot delay");
  end

  a_no_strobe_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_i |-> !busy_q);

  a_div_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  a_done_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_done |-> busy_q);

  a_one_check_per_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_q |-> busy_q && !div_busy);
`endif

endmodule
