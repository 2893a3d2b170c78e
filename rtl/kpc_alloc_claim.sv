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
    input  logic       [             7:0] headroom_i,
    input  logic       [Cfg.NumCores-1:0] member_i,
    output pwr_core_t  [Cfg.NumCores-1:0] claim_o,
    output pwr_cores_t                    unmapped_o,
    output logic                          ready_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned Lanes = (NC >= 4) ? 4 : NC;
  localparam int unsigned Beats = NC / Lanes;
  localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats) : 1;

  typedef logic [BeatW-1:0] beat_t;

  logic taken_q;
  logic run_q;
  beat_t beat_q;
  logic c1_valid_q;
  logic c1_last_q;
  beat_t c1_beat_q;
  pwr_core_t [Lanes-1:0] c1_avg_q;
  logic [Lanes-1:0][PwrCoreW+7:0] c1_prod_q;
  pwr_core_t [NC-1:0] claim_q;
  pwr_cores_t unmapped_q;
  pwr_cores_t beat_unmapped;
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
      beat_q  <= '0;
    end else if (clear_i) begin
      taken_q <= avg_valid_i;
      run_q   <= avg_valid_i;
      beat_q  <= '0;
    end else begin
      if (avg_valid_i && !taken_q) begin
        taken_q <= 1'b1;
        run_q   <= 1'b1;
        beat_q  <= '0;
      end else if (run_q) begin
        beat_q <= beat_q + beat_t'(1);
        if (beat_q == beat_t'(Beats - 1)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // Sum the averages of the cores outside every partition in use
  always_comb begin
    beat_unmapped = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (!member_i[int'(c1_beat_q)*Lanes+k]) begin
        beat_unmapped = beat_unmapped + pwr_cores_t'(c1_avg_q[k]);
      end
    end
  end

  // Add the headroom fraction to each average, four cores per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
      c1_beat_q  <= '0;
      c1_avg_q   <= '0;
      c1_prod_q  <= '0;
      claim_q    <= '0;
      unmapped_q <= '0;
      ready_q    <= 1'b0;
    end else begin
      c1_valid_q <= run_q && !clear_i;
      c1_last_q  <= beat_q == beat_t'(Beats - 1);
      c1_beat_q  <= beat_q;
      for (int k = 0; k < Lanes; k++) begin
        c1_avg_q[k]  <= core_avg_i[int'(beat_q)*Lanes+k];
        c1_prod_q[k] <= core_avg_i[int'(beat_q)*Lanes+k] * headroom_i;
      end
      if (c1_valid_q) begin
        for (int k = 0; k < Lanes; k++) begin
          claim_q[int'(c1_beat_q)*Lanes+k] <=
              sat_core({1'b0, c1_avg_q[k]} + {1'b0, c1_prod_q[k][PwrCoreW+7:8]});
        end
        unmapped_q <= ((c1_beat_q == '0) ? '0 : unmapped_q) + beat_unmapped;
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

  a_lanes_divide :
  assert property (@(posedge clk_i) Beats * Lanes == NC);
`endif

endmodule
