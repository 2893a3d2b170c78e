// Exchange split proof harness

module kpc_d2d_split_fv #(
    parameter int unsigned Width = 5,
    parameter int unsigned WeightWidth = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start_i,
    input logic                   abort_i,
    input logic [      Width-1:0] socket_i,
    input logic [      Width-1:0] guar_own_i,
    input logic [      Width-1:0] demand_own_i,
    input logic [      Width-1:0] guar_peer_i,
    input logic [      Width-1:0] demand_peer_i,
    input logic [WeightWidth-1:0] weight_own_i,
    input logic [WeightWidth-1:0] weight_peer_i,
    input logic [      Width-1:0] step_i
);

  // Products of a value and a sum of values or weights fit twice the width plus two
  localparam int unsigned WideW = 2 * Width + 2;
  localparam int unsigned CountW = 8;

  // A cycle per quotient bit and a few stages around the division
  localparam int unsigned Latency = Width + 16;

  typedef logic [Width-1:0] value_t;
  typedef logic [WideW-1:0] wide_t;

  logic   busy;
  logic   done;
  value_t share;
  value_t band_lo;
  value_t band_hi;
  logic   oversub;

  kpc_d2d_split #(
      .Width      (Width),
      .WeightWidth(WeightWidth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .abort_i      (abort_i),
      .socket_i     (socket_i),
      .guar_own_i   (guar_own_i),
      .demand_own_i (demand_own_i),
      .guar_peer_i  (guar_peer_i),
      .demand_peer_i(demand_peer_i),
      .weight_own_i (weight_own_i),
      .weight_peer_i(weight_peer_i),
      .step_i       (step_i),
      .busy_o       (busy),
      .done_o       (done),
      .share_o      (share),
      .band_lo_o    (band_lo),
      .band_hi_o    (band_hi),
      .oversub_o    (oversub)
  );

  // Start in reset, and never start and abort together
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (!(start_i && abort_i));
  end

  // Record the operands as they stand in the cycle after the latest start
  logic                     start_q;
  logic                     run_q;
  logic   [     CountW-1:0] count_q;
  value_t                   socket_q;
  value_t                   guar_own_q;
  value_t                   demand_own_q;
  value_t                   guar_peer_q;
  value_t                   demand_peer_q;
  logic   [WeightWidth-1:0] weight_own_q;
  logic   [WeightWidth-1:0] weight_peer_q;
  value_t                   step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      start_q <= 1'b0;
      run_q   <= 1'b0;
      count_q <= '0;
    end else begin
      start_q <= start_i;
      if (start_i) begin
        run_q   <= 1'b1;
        count_q <= CountW'(1);
      end else if (done) begin
        run_q <= 1'b0;
      end else if (run_q && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
    end
    if (start_q) begin
      socket_q      <= socket_i;
      guar_own_q    <= guar_own_i;
      demand_own_q  <= demand_own_i;
      guar_peer_q   <= guar_peer_i;
      demand_peer_q <= demand_peer_i;
      weight_own_q  <= weight_own_i;
      weight_peer_q <= weight_peer_i;
      step_q        <= step_i;
    end
  end

  // Split the proof into the oversubscribed case and the fitting case with demands unmet or met
  logic [Width:0] guar_sum_in;
  logic [Width:0] top_sum_in;

  always_comb begin
    guar_sum_in = (Width + 1)'(guar_own_i) + (Width + 1)'(guar_peer_i);
    top_sum_in = (Width + 1)'((demand_own_i > guar_own_i) ? demand_own_i : guar_own_i) +
        (Width + 1)'((demand_peer_i > guar_peer_i) ? demand_peer_i : guar_peer_i);
    if (start_q) begin
`ifdef KPC_FV_CUT
      assume (guar_sum_in > (Width + 1)'(socket_i));
`endif
`ifdef KPC_FV_UNMET
      assume (guar_sum_in <= (Width + 1)'(socket_i) && top_sum_in > (Width + 1)'(socket_i));
`endif
`ifdef KPC_FV_MET
      assume (top_sum_in <= (Width + 1)'(socket_i));
`endif
    end
  end

  // Form the claims, the shares and the weights of the recorded split
  wide_t socket;
  wide_t guar_own;
  wide_t guar_peer;
  wide_t guar_sum;
  wide_t top_own;
  wide_t top_peer;
  wide_t unmet_own;
  wide_t unmet_peer;
  wide_t share_peer;
  wide_t share_own;
  wide_t weight_own;
  wide_t weight_peer;
  wide_t weight_sum;
  wide_t left;
  wide_t rest;
  wide_t claim_own;
  wide_t claim_peer;
  wide_t step_lower;
  wide_t step_upper;
  wide_t band_lower;
  wide_t band_upper;
  logic  fit;
  logic  both_met;

  always_comb begin
    socket      = wide_t'(socket_q);
    guar_own    = wide_t'(guar_own_q);
    guar_peer   = wide_t'(guar_peer_q);
    guar_sum    = guar_own + guar_peer;
    top_own     = wide_t'((demand_own_q > guar_own_q) ? demand_own_q : guar_own_q);
    top_peer    = wide_t'((demand_peer_q > guar_peer_q) ? demand_peer_q : guar_peer_q);
    unmet_own   = top_own - guar_own;
    unmet_peer  = top_peer - guar_peer;
    share_peer  = wide_t'(share);
    share_own   = socket - share_peer;
    fit         = guar_sum <= socket;
    both_met    = top_own + top_peer <= socket;
    left        = socket - guar_sum;
    rest        = socket - top_own - top_peer;

    // Split evenly when both weights are 0
    weight_own  = wide_t'(weight_own_q);
    weight_peer = wide_t'(weight_peer_q);
    if (weight_own == '0 && weight_peer == '0) begin
      weight_own  = wide_t'(1);
      weight_peer = wide_t'(1);
    end
    weight_sum = weight_own + weight_peer;

    // Band in which no grant is needed
    claim_peer = fit ? guar_peer : share_peer;
    claim_own  = fit ? guar_own : share_own;
    step_lower = (share_peer > wide_t'(step_q)) ? share_peer - wide_t'(step_q) : '0;
    step_upper = share_peer + wide_t'(step_q);
    band_lower = (step_lower > claim_peer) ? step_lower : claim_peer;
    band_upper = (step_upper < socket - claim_own) ? step_upper : socket - claim_own;
  end

  // Check that the split is running exactly while busy and ends in bounded time
  always_comb begin
    if (rst_ni && !first_q) begin
      a_split_busy : assert (busy == (run_q && !done));
      a_split_bounded : assert (!run_q || count_q <= CountW'(Latency));
      if (done) begin
        a_split_done_after_start : assert (run_q);
      end
    end
  end

  // Check every finished split
  always_comb begin
    if (rst_ni && !first_q && done && run_q) begin
      a_split_within_socket : assert (share_peer <= socket);
      a_split_oversub : assert (oversub == !fit);
      a_split_band : assert (wide_t'(band_lo) == band_lower && wide_t'(band_hi) == band_upper);

      // Guaranteed claims, or both cut by one fraction
      if (fit) begin
        a_split_guarantee : assert (share_peer >= guar_peer && share_own >= guar_own);
      end else begin
        a_split_cut : assert (share_peer <= guar_peer && share_own <= guar_own);
        a_split_cut_fraction :
        assert (share_peer * guar_sum < socket * guar_peer + guar_sum &&
                socket * guar_peer < share_peer * guar_sum + guar_sum);
      end

      // Weighted max-min over unmet demand
      if (fit && !both_met) begin
        a_split_max_min : assert (share_peer <= top_peer && share_own <= top_own);
        if (share_peer < top_peer && share_own < top_own) begin
          a_split_unmet_weights :
          assert ((share_peer - guar_peer) * weight_sum < left * weight_peer + weight_sum &&
                  left * weight_peer < (share_peer - guar_peer) * weight_sum + weight_sum);
        end
        if (share_peer == top_peer) begin
          a_split_peer_met : assert (unmet_peer * weight_sum < left * weight_peer + weight_sum);
        end
        if (share_own == top_own) begin
          a_split_own_met : assert (unmet_own * weight_sum < left * weight_own + weight_sum);
        end
      end

      // The rest by the same weights when both demands are met
      if (both_met) begin
        a_split_demand_met : assert (share_peer >= top_peer && share_own >= top_own);
        a_split_rest_weights :
        assert ((share_peer - top_peer) * weight_sum < rest * weight_peer + weight_sum &&
                rest * weight_peer < (share_peer - top_peer) * weight_sum + weight_sum);
      end
    end
  end

  // Reach each case of the split
  always_comb begin
    if (rst_ni && !first_q && done && run_q) begin
      c_split_cut : cover (!fit && guar_peer != '0 && guar_own != '0);
      c_split_both_unmet :
      cover (fit && !both_met && share_peer < top_peer && share_own < top_own &&
          share_peer > guar_peer && share_own > guar_own);
      c_split_peer_met : cover (fit && !both_met && share_peer == top_peer && unmet_peer != '0);
      c_split_own_met : cover (fit && !both_met && share_own == top_own && unmet_own != '0);
      c_split_both_met : cover (both_met && share_peer > top_peer && share_own > top_own);
      c_split_band : cover (band_lo < share && share < band_hi);
    end
    if (rst_ni && !first_q) begin
      c_split_restart : cover (busy && start_i && socket_i != socket_q);
      c_split_abort : cover (busy && abort_i);
    end
  end

endmodule
