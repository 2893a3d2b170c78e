// PROCHOT synchronizer and glitch filter

module kpc_therm_prochot #(
    parameter int unsigned FilterLen = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic prochot_ni,
    output logic prochot_o
);

  localparam int unsigned CntW = unsigned'($clog2(FilterLen));

  logic            prochot_n_sync;
  logic            request;
  logic            prochot_q;
  logic [CntW-1:0] count_q;

  // Synchronize, idle level is high
  kpc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (prochot_ni),
      .q_o   (prochot_n_sync)
  );

  assign request = !prochot_n_sync;

  // Flip after FilterLen consecutive samples that differ from the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prochot_q <= 1'b0;
      count_q   <= '0;
    end else if (request == prochot_q) begin
      count_q <= '0;
    end else if (count_q == CntW'(FilterLen - 1)) begin
      prochot_q <= request;
      count_q   <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign prochot_o = prochot_q;

  // Assertions
`ifndef SYNTHESIS
  logic [FilterLen-1:0] history_q;

  initial begin
    assert (FilterLen >= 2)
    else $error("kpc_therm_prochot: filter length below 2");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[FilterLen-2:0], request};
    end
  end

  a_filtered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      prochot_q
  ) |-> history_q == {FilterLen{prochot_q}});
`endif

endmodule
