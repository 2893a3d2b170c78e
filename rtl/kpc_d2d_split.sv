// Split of the socket limit between two dies

module kpc_d2d_split
  import kpc_pkg::*;
#(
    parameter int unsigned Width = PwrW,
    parameter int unsigned WeightWidth = DieWeightW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   abort_i,
    input  logic [      Width-1:0] socket_i,
    input  logic [      Width-1:0] guar_own_i,
    input  logic [      Width-1:0] demand_own_i,
    input  logic [      Width-1:0] guar_peer_i,
    input  logic [      Width-1:0] demand_peer_i,
    input  logic [WeightWidth-1:0] weight_own_i,
    input  logic [WeightWidth-1:0] weight_peer_i,
    input  logic [      Width-1:0] step_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic [      Width-1:0] share_o,
    output logic [      Width-1:0] band_lo_o,
    output logic [      Width-1:0] band_hi_o,
    output logic                   oversub_o
);

  localparam int unsigned SumW = Width + 1;
  localparam int unsigned ProductW = 2 * Width;
  localparam int unsigned WeightSumW = WeightWidth + 1;
  localparam int unsigned StepCountW = unsigned'($clog2(Width + 1));
  localparam int unsigned TrialW = SumW + 2;

  typedef logic [Width-1:0] value_t;
  typedef logic [WeightWidth-1:0] split_weight_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [WeightSumW-1:0] weight_sum_t;
  typedef logic [StepCountW-1:0] step_count_t;
  typedef logic [TrialW-1:0] trial_t;

  typedef enum logic [3:0] {
    StIdle,
    StCapture,
    StSums,
    StFit,
    StMet,
    StProduct,
    StDivide,
    StResolve,
    StPick,
    StShare,
    StBand,
    StBound
  } state_e;

  state_e        state_q;
  logic          done_q;

  // Operands of this split
  value_t        socket_q;
  value_t        guar_own_q;
  value_t        demand_own_q;
  value_t        guar_peer_q;
  value_t        demand_peer_q;
  value_t        step_q;
  split_weight_t weight_peer_q;
  weight_sum_t   weight_sum_q;

  // Guaranteed claims and unmet demands
  sum_t          guar_sum_q;
  value_t        unmet_own_q;
  value_t        unmet_peer_q;
  logic          fit_q;
  value_t        left_q;
  sum_t          unmet_sum_q;
  logic          met_q;
  value_t        rest_q;

  // Serial divider
  product_t      product_q;
  sum_t          divisor_q;
  sum_t          partial_q;
  value_t        quot_q;
  step_count_t   step_count_q;
  trial_t        shifted;
  trial_t        trial;

  // Shares
  value_t        peer_met_share_q;
  value_t        own_fair_q;
  logic          peer_met_q;
  value_t        own_met_share_q;
  value_t        extra_q;
  value_t        share_q;
  value_t        lower_q;
  sum_t          upper_q;
  value_t        guar_hi_q;
  value_t        band_lo_q;
  value_t        band_hi_q;

  value_t        mult_a;
  value_t        mult_b;
  sum_t          mult_divisor;
  sum_t          step_lower;
  value_t        guar_lo;
  value_t        guar_hi;

  // Sequence the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        state_q <= StIdle;
      end else if (start_i) begin
        state_q <= StCapture;
      end else begin
        unique case (state_q)
          StIdle:    state_q <= StIdle;
          StCapture: state_q <= StSums;
          StSums:    state_q <= StFit;
          StFit:     state_q <= StMet;
          StMet:     state_q <= StProduct;
          StProduct: state_q <= StDivide;
          StDivide: begin
            if (step_count_q == step_count_t'(1)) begin
              state_q <= StResolve;
            end
          end
          StResolve: state_q <= StPick;
          StPick:    state_q <= StShare;
          StShare:   state_q <= StBand;
          StBand:    state_q <= StBound;
          StBound: begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end
          default:   state_q <= StIdle;
        endcase
      end
    end
  end

  // Capture the claims, and split evenly when both weights are 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      socket_q      <= '0;
      guar_own_q    <= '0;
      demand_own_q  <= '0;
      guar_peer_q   <= '0;
      demand_peer_q <= '0;
      step_q        <= '0;
      weight_peer_q <= '0;
      weight_sum_q  <= '0;
    end else if (state_q == StCapture) begin
      socket_q      <= socket_i;
      guar_own_q    <= guar_own_i;
      demand_own_q  <= demand_own_i;
      guar_peer_q   <= guar_peer_i;
      demand_peer_q <= demand_peer_i;
      step_q        <= step_i;
      if ((weight_own_i == '0) && (weight_peer_i == '0)) begin
        weight_peer_q <= split_weight_t'(1);
        weight_sum_q  <= weight_sum_t'(2);
      end else begin
        weight_peer_q <= weight_peer_i;
        weight_sum_q  <= weight_sum_t'(weight_own_i) + weight_sum_t'(weight_peer_i);
      end
    end
  end

  // Guaranteed claims and unmet demands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guar_sum_q   <= '0;
      unmet_own_q  <= '0;
      unmet_peer_q <= '0;
    end else if (state_q == StSums) begin
      guar_sum_q   <= sum_t'(guar_own_q) + sum_t'(guar_peer_q);
      unmet_own_q  <= (demand_own_q > guar_own_q) ? demand_own_q - guar_own_q : '0;
      unmet_peer_q <= (demand_peer_q > guar_peer_q) ? demand_peer_q - guar_peer_q : '0;
    end
  end

  // Check the guaranteed claims against S
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q       <= 1'b0;
      left_q      <= '0;
      unmet_sum_q <= '0;
    end else if (state_q == StFit) begin
      fit_q       <= guar_sum_q <= sum_t'(socket_q);
      left_q      <= socket_q - guar_sum_q[Width-1:0];
      unmet_sum_q <= sum_t'(unmet_own_q) + sum_t'(unmet_peer_q);
    end
  end

  // Check the unmet demands against what is left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      met_q  <= 1'b0;
      rest_q <= '0;
    end else if (state_q == StMet) begin
      met_q  <= unmet_sum_q <= sum_t'(left_q);
      rest_q <= left_q - unmet_sum_q[Width-1:0];
    end
  end

  // Pick the one division of this split
  always_comb begin
    if (!fit_q) begin
      mult_a       = socket_q;
      mult_b       = guar_peer_q;
      mult_divisor = guar_sum_q;
    end else begin
      mult_a       = met_q ? rest_q : left_q;
      mult_b       = value_t'(weight_peer_q);
      mult_divisor = sum_t'(weight_sum_q);
    end
  end

  // Restoring division, whose quotient fits Width bits because mult_b <= mult_divisor
  assign shifted = {1'b0, partial_q, quot_q[Width-1]};
  assign trial   = shifted - trial_t'(divisor_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q    <= '0;
      divisor_q    <= '0;
      partial_q    <= '0;
      quot_q       <= '0;
      step_count_q <= '0;
    end else if (state_q == StProduct) begin
      product_q <= product_t'(mult_a) * product_t'(mult_b);
      divisor_q <= mult_divisor;
    end else if (state_q == StDivide) begin
      if (step_count_q == '0) begin
        partial_q    <= sum_t'(product_q[ProductW-1:Width]);
        quot_q       <= product_q[Width-1:0];
        step_count_q <= step_count_t'(Width);
      end else begin
        if (trial[TrialW-1]) begin
          partial_q <= shifted[SumW-1:0];
          quot_q    <= {quot_q[Width-2:0], 1'b0};
        end else begin
          partial_q <= trial[SumW-1:0];
          quot_q    <= {quot_q[Width-2:0], 1'b1};
        end
        step_count_q <= step_count_q - 1'b1;
      end
    end else begin
      step_count_q <= '0;
    end
  end

  // Resolve the weighted max-min
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_met_share_q <= '0;
      own_fair_q       <= '0;
      peer_met_q       <= 1'b0;
      own_met_share_q  <= '0;
    end else if (state_q == StResolve) begin
      peer_met_share_q <= unmet_peer_q + quot_q;
      own_fair_q       <= left_q - quot_q;
      peer_met_q       <= unmet_peer_q <= quot_q;
      own_met_share_q  <= left_q - unmet_own_q;
    end
  end

  // Pick the peer's share of what is left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extra_q <= '0;
    end else if (state_q == StPick) begin
      if (met_q) begin
        extra_q <= peer_met_share_q;
      end else if (peer_met_q) begin
        extra_q <= unmet_peer_q;
      end else if (unmet_own_q <= own_fair_q) begin
        extra_q <= own_met_share_q;
      end else begin
        extra_q <= quot_q;
      end
    end
  end

  // Add the peer's guaranteed claim, or take the cut claim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
    end else if (state_q == StShare) begin
      share_q <= fit_q ? guar_peer_q + extra_q : quot_q;
    end
  end

  // Grant step band and the guaranteed claims around the share
  assign step_lower = sum_t'(share_q) - sum_t'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_q   <= '0;
      upper_q   <= '0;
      guar_hi_q <= '0;
    end else if (state_q == StBand) begin
      lower_q   <= step_lower[SumW-1] ? '0 : step_lower[Width-1:0];
      upper_q   <= sum_t'(share_q) + sum_t'(step_q);
      guar_hi_q <= socket_q - guar_own_q;
    end
  end

  assign guar_lo = fit_q ? guar_peer_q : share_q;
  assign guar_hi = fit_q ? guar_hi_q : share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_lo_q <= '0;
      band_hi_q <= '0;
    end else if (state_q == StBound) begin
      band_lo_q <= (lower_q > guar_lo) ? lower_q : guar_lo;
      band_hi_q <= (upper_q < sum_t'(guar_hi)) ? upper_q[Width-1:0] : guar_hi;
    end
  end

  assign busy_o    = (state_q != StIdle);
  assign done_o    = done_q;
  assign share_o   = share_q;
  assign band_lo_o = band_lo_q;
  assign band_hi_o = band_hi_q;
  assign oversub_o = !fit_q;

  // Assertions
  if (WeightWidth > Width) begin : g_weight_too_wide
    $error("kpc_d2d_split: WeightWidth must not exceed Width");
  end

`ifndef SYNTHESIS
  a_start_not_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && abort_i));

  // The dividend over 2^Width is below the divisor, so the quotient fits
  a_quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDivide && step_count_q == '0 |->
      sum_t'(product_q[ProductW-1:Width]) < divisor_q);

  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StDivide |-> divisor_q != '0);

  a_remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDivide && step_count_q != '0 |-> partial_q < divisor_q);

  // G and S - G sum to S, so G may not exceed S
  a_share_within_socket :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> share_q <= socket_q);

  a_share_guarantees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && fit_q |-> share_q >= guar_peer_q &&
      sum_t'(socket_q - share_q) >= sum_t'(guar_own_q));

  // Neither die gets more than its demand while the other's is unmet
  a_share_max_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && fit_q && !met_q |->
      sum_t'(share_q) <= sum_t'(guar_peer_q) + sum_t'(unmet_peer_q) &&
      sum_t'(socket_q - share_q) <= sum_t'(guar_own_q) + sum_t'(unmet_own_q));

  a_share_in_band :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q |-> band_lo_q <= share_q && share_q <= band_hi_q);
`endif

endmodule
