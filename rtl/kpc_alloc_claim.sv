// Core claims from the period averages

module kpc_alloc_claim
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          avg_valid_i,
    input  pwr_core_t  [Cfg.NumCores-1:0] core_avg_i,
    input  headroom_t                     headroom_i,
    input  logic       [Cfg.NumCores-1:0] member_i,
    output pwr_core_t  [Cfg.NumCores-1:0] claim_o,
    output pwr_cores_t                    unmapped_o,
    output logic                          ready_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;

  typedef logic [CoreW-1:0] core_t;

  logic taken_q;
  logic run_q;
  core_t core_q;
  logic c1_valid_q;
  logic c1_last_q;
  core_t c1_core_q;
  pwr_core_t c1_avg_q;
  pwr_core_t c1_frac_q;
  // The fraction bits of the headroom product are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [PwrCoreW+HeadroomW-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  pwr_core_t [NC-1:0] claim_q;
  pwr_cores_t unmapped_q;
  logic ready_q;

  // Saturate to a core budget
  function automatic pwr_core_t sat_core(input logic [PwrCoreW:0] value);
    return value[PwrCoreW] ? '1 : value[PwrCoreW-1:0];
  endfunction

  // Take the first pulse in or after the start cycle. taken_q resets to 1 so that pulses
  // before the first allocation are ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b1;
      run_q   <= 1'b0;
      core_q  <= '0;
    end else if (clear_i) begin
      taken_q <= avg_valid_i;
      run_q   <= avg_valid_i;
      core_q  <= '0;
    end else begin
      if (avg_valid_i && !taken_q) begin
        taken_q <= 1'b1;
        run_q   <= 1'b1;
        core_q  <= '0;
      end else if (run_q) begin
        core_q <= core_q + core_t'(1);
        if (core_q == core_t'(NC - 1)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  assign product = core_avg_i[core_q] * headroom_i;

  // Add the headroom fraction to each average, one core per cycle, and sum the averages of
  // the cores outside every partition in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
      c1_core_q  <= '0;
      c1_avg_q   <= '0;
      c1_frac_q  <= '0;
      claim_q    <= '0;
      unmapped_q <= '0;
      ready_q    <= 1'b0;
    end else begin
      c1_valid_q <= run_q && !clear_i;
      c1_last_q  <= core_q == core_t'(NC - 1);
      c1_core_q  <= core_q;
      c1_avg_q   <= core_avg_i[core_q];
      c1_frac_q  <= product[PwrCoreW+HeadroomW-1:HeadroomW];
      if (c1_valid_q) begin
        claim_q[c1_core_q] <= sat_core({1'b0, c1_avg_q} + {1'b0, c1_frac_q});
        unmapped_q <= ((c1_core_q == '0) ? '0 : unmapped_q) +
            (member_i[c1_core_q] ? '0 : pwr_cores_t'(c1_avg_q));
      end
      if (clear_i) begin
        ready_q <= 1'b0;
      end else if (c1_valid_q && c1_last_q) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign claim_o = claim_q;
  assign unmapped_o = unmapped_q;
  assign ready_o = ready_q;

  // Assertions
`ifndef SYNTHESIS
  a_one_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_q && !clear_i) |-> taken_q);
`endif

endmodule
