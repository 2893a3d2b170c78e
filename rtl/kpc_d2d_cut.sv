// Exchange cut start conditions

module kpc_d2d_cut
  import kpc_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  period_i,
    input  logic  cap_en_i,
    input  time_t window_cycles_i,
    input  time_t period_windows_i,
    input  logic  alloc_busy_i,
    input  logic  alloc_done_i,
    output logic  ok_o
);

  localparam int unsigned LengthW = 2 * TimeW;

  typedef logic [LengthW-1:0] length_t;

  logic          ready_q;
  logic          cut_ready;
  length_t       length_q;
  length_t       deadline_q;
  logic          deadline_ok_q;
  length_t       elapsed_q;
  logic          synced_q;
  logic    [1:0] fresh_q;
  logic          room_q;

  // Mirror the allocator, which takes a cut only after a boundary run published this period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (period_i) begin
      ready_q <= 1'b0;
    end else if (alloc_done_i) begin
      ready_q <= 1'b1;
    end
  end

  assign cut_ready = ready_q || alloc_done_i;

  // Period length, one stage for the product and one for the deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q      <= '0;
      deadline_q    <= '0;
      deadline_ok_q <= 1'b0;
    end else begin
      length_q      <= length_t'(window_cycles_i) * length_t'(period_windows_i);
      deadline_q    <= length_q - length_t'(CutGuardCycles);
      deadline_ok_q <= length_q >= length_t'(CutGuardCycles);
    end
  end

  // Count cycles since the strobe. The active timebase copies change after a strobe, so the
  // deadline is trusted only from the third cycle after it, and only once a strobe has been seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      synced_q  <= 1'b0;
      fresh_q   <= '0;
      room_q    <= 1'b0;
    end else begin
      if (period_i) begin
        elapsed_q <= length_t'(1);
        synced_q  <= 1'b1;
        fresh_q   <= '0;
      end else begin
        if (elapsed_q != '1) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
        fresh_q <= {fresh_q[0], 1'b1};
      end
      room_q <= !period_i && synced_q && fresh_q[1] && deadline_ok_q && (elapsed_q < deadline_q);
    end
  end

  // Allow a cut only where the allocator takes it
  assign ok_o = cap_en_i && cut_ready && room_q && !alloc_busy_i && !period_i;

  // Assertions
`ifndef SYNTHESIS
  a_cut_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ok_o |-> {1'b0, elapsed_q} + (LengthW + 1)'(CutGuardCycles) <= {1'b0, length_q});
`endif

endmodule
