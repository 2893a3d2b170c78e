// Estimation multiply-accumulate lane

module kpc_pwr_est_mac
  import kpc_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  est_lane_sel_t                     event_i,
    input  delta_t        [EstLaneEvents-1:0] delta_i,
    input  weight_t       [EstLaneEvents-1:0] weight_i,
    output est_lane_sum_t                     sum_o
);

  logic          sel_valid_q;
  logic          sel_first_q;
  delta_t        delta_q;
  weight_t       weight_q;
  logic          mul_valid_q;
  logic          mul_first_q;
  est_prod_t     prod_q;
  est_lane_sum_t acc_q;

  // Select one event per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      mul_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= valid_i;
      mul_valid_q <= sel_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      delta_q     <= delta_i[event_i];
      weight_q    <= weight_i[event_i];
      sel_first_q <= (event_i == '0);
    end
  end

  // Multiply
  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      prod_q      <= EstProdW'(delta_q) * EstProdW'(weight_q);
      mul_first_q <= sel_first_q;
    end
  end

  // Accumulate, restarting on the first event of a core
  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      acc_q <= (mul_first_q ? '0 : acc_q) + EstLaneSumW'(prod_q);
    end
  end

  assign sum_o = acc_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  a_event_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(event_i) < int'(EstLaneEvents));
`endif

endmodule
