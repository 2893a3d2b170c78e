// Restoring divider

module kpc_div #(
    parameter int unsigned DividendW = 32,
    parameter int unsigned DivisorW = 16,
    // A start while busy begins a new division
    parameter bit          Restart  = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [DivisorW-1:0]  divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [DividendW-1:0] quotient_o
);

  localparam int unsigned StepW = unsigned'($clog2(DividendW + 1));
  localparam int unsigned TrialW = DivisorW + 1;

  logic [StepW-1:0]     step_q;
  logic                 busy_q;
  logic                 done_q;
  logic [DividendW-1:0] quot_q;
  logic [DivisorW-1:0]  rem_q;
  logic [DivisorW-1:0]  divisor_q;
  logic [TrialW-1:0]    shifted;
  logic [TrialW-1:0]    trial;

  // Shift in one dividend bit and try a subtract, the remainder always fits the divisor width
  assign shifted = {rem_q, quot_q[DividendW-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= '0;
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      quot_q    <= '0;
      rem_q     <= '0;
      divisor_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && (Restart || !busy_q)) begin
        busy_q    <= 1'b1;
        step_q    <= StepW'(DividendW);
        quot_q    <= dividend_i;
        rem_q     <= '0;
        divisor_q <= divisor_i;
      end else if (busy_q) begin
        if (trial[TrialW-1]) begin
          rem_q  <= shifted[DivisorW-1:0];
          quot_q <= {quot_q[DividendW-2:0], 1'b0};
        end else begin
          rem_q  <= trial[DivisorW-1:0];
          quot_q <= {quot_q[DividendW-2:0], 1'b1};
        end
        step_q <= step_q - 1'b1;
        if (step_q == StepW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o     = busy_q;
  assign done_o     = done_q;
  assign quotient_o = quot_q;

  // Assertions
`ifndef SYNTHESIS
  if (!Restart) begin : g_start_idle
    a_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  end
`endif

endmodule
