// Power estimation

module kpc_pwr_est
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  tick_t                                               tick_i,
    input  recip_t                                              period_recip_i,
    input  glob_regs_t                                          glob_i,
    input  part_idx_t   [  Cfg.NumCores-1:0]                    core_map_i,
    input  weight_t     [ Cfg.NumEvents-1:0]                    weight_i,
    input  leak_table_t                                         leak_i,
    input  dom_state_t  [Cfg.NumDomains-1:0]                    dom_state_i,
    input  temp_t       [Cfg.NumSensors-1:0]                    temp_i,
    input  logic        [  Cfg.NumCores-1:0]                    evt_valid_i,
    input  delta_t      [  Cfg.NumCores-1:0][Cfg.NumEvents-1:0] evt_delta_i,
    input  disp_t       [  Cfg.NumCores-1:0]                    dispatch_i,
    // Per-estimate record
    output est_rec_t                                            est_o,
    output pwr_core_t   [  Cfg.NumCores-1:0]                    core_est_o,
    output pwr_core_t   [  Cfg.NumCores-1:0]                    core_leak_o,
    output logic        [  Cfg.NumCores-1:0]                    idle_o,
    output logic        [  Cfg.NumCores-1:0]                    overrun_o,
    // Window sums
    output logic                                                win_valid_o,
    output pwr_t        [  Cfg.NumParts-1:0]                    part_pwr_o,
    output pwr_t        [Cfg.NumDomains-1:0]                    dom_pwr_o,
    output pwr_t                                                socket_pwr_o,
    // Period averages
    output logic                                                avg_valid_o,
    output pwr_core_t   [  Cfg.NumCores-1:0]                    core_avg_o,
    output pwr_t        [  Cfg.NumParts-1:0]                    part_avg_o
);

  localparam int NC = Cfg.NumCores;
  localparam int NE = Cfg.NumEvents;
  localparam int unsigned CoreW = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned SlotCycles = EstLaneEvents;
  localparam int unsigned GapW = $clog2(SlotCycles);
  localparam int unsigned PairW = EstLaneSumW + 1;
  localparam int unsigned DynSumW = PairW + 1;
  localparam int unsigned Beats = 10;

  typedef logic [CoreW-1:0] core_t;
  typedef logic [GapW-1:0] gap_t;
  typedef logic [Beats-1:0] beats_t;
  typedef logic [PairW-1:0] pair_sum_t;
  typedef logic [DynSumW-1:0] dyn_sum_t;
  typedef logic [PwrCoreW:0] total_sum_t;

  localparam core_t LastCore = core_t'(NC - 1);

  function automatic disp_t disp_min(disp_t a, disp_t b);
    return (a < b) ? a : b;
  endfunction

  // Beats of an estimate, beat n is cycle n+1 after its grant
  localparam int BeatSelFirst = 0;
  localparam int BeatSelLast = 3;
  localparam int BeatPair = 6;
  localparam int BeatSum = 7;
  localparam int BeatShift = 8;
  localparam int BeatPublish = 9;

  // Event capture
  delta_t        [            NC-1:0][NE-1:0] capture_q;
  logic          [            NC-1:0]         pending_q;
  logic          [            NC-1:0]         overrun_q;
  disp_t         [            NC-1:0]         lim_run_q;
  disp_t         [            NC-1:0]         lim_cap_q;

  // Round-robin scheduler
  core_t                                      last_q;
  gap_t                                       gap_q;
  logic          [            NC-1:0]         above_last;
  logic          [            NC-1:0]         pending_above;
  logic          [            NC-1:0]         candidates;
  logic          [            NC-1:0]         pick_oh;
  core_t                                      pick;
  logic                                       grant;
  vcode_t        [            NC-1:0]         core_vcode;
  delta_t        [NumEventsFixed-1:0]         grant_deltas;
  vcode_t                                     grant_vcode;
  temp_t                                      grant_temp;
  disp_t                                      grant_lim;

  // Granted core
  delta_t        [NumEventsFixed-1:0]         work_q;
  vcode_t                                     vcode_q;
  temp_t                                      temp_q;
  disp_t                                      lim_q;
  core_t                                      core_q;
  core_t                                      core_mid_q;
  disp_t                                      lim_mid_q;
  core_t                                      core_out_q;
  disp_t                                      lim_out_q;
  beats_t                                     beat_q;

  // Multiply-accumulate lanes
  weight_t       [NumEventsFixed-1:0]         weights;
  logic                                       mac_valid;
  est_lane_sel_t                              mac_event;
  est_lane_sum_t [      EstLanes-1:0]         lane_sum;
  pair_sum_t                                  pair_lo_q;
  pair_sum_t                                  pair_hi_q;
  dyn_sum_t                                   dyn_sum_q;
  dyn_sum_t                                   dyn_shifted;
  pwr_core_t                                  dyn_q;
  pwr_core_t                                  leak;
  total_sum_t                                 total_sum;
  pwr_core_t                                  total;
  idle_ref_t                                  idle_ref_q;
  idle_ref_t                                  dyn_scaled;

  // Published estimates
  est_rec_t                                   est_q;
  pwr_core_t     [            NC-1:0]         core_est_q;
  pwr_core_t     [            NC-1:0]         core_leak_q;
  logic          [            NC-1:0]         idle_q;

  logic                                       unused_tick;

  assign unused_tick = tick_i.bucket;

  // Capture the deltas and mark the core pending
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NC; c++) begin
      if (evt_valid_i[c]) begin
        capture_q[c] <= evt_delta_i[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      overrun_q <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        pending_q[c] <= evt_valid_i[c] || (pending_q[c] && !(grant && pick_oh[c]));
        overrun_q[c] <= evt_valid_i[c] && pending_q[c] && !(grant && pick_oh[c]);
      end
    end
  end

  // Track the lowest dispatch limit since each core's last strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_run_q <= '{default: DispFull};
      lim_cap_q <= '{default: DispFull};
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (evt_valid_i[c]) begin
          lim_cap_q[c] <= disp_min(lim_run_q[c], dispatch_i[c]);
          lim_run_q[c] <= dispatch_i[c];
        end else begin
          lim_run_q[c] <= disp_min(lim_run_q[c], dispatch_i[c]);
        end
      end
    end
  end

  // Pick the first pending core after the last grant
  for (genvar c = 0; c < NC; c++) begin : g_above
    assign above_last[c] = int'(last_q) < c;
  end

  assign pending_above = pending_q & above_last;
  assign candidates    = (|pending_above) ? pending_above : pending_q;
  assign pick_oh       = candidates & (~candidates + 1'b1);
  assign grant         = (gap_q == '0) && (|pending_q);

  always_comb begin
    pick = '0;
    for (int c = 0; c < NC; c++) begin
      if (pick_oh[c]) begin
        pick |= core_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= LastCore;
      gap_q  <= '0;
    end else if (grant) begin
      last_q <= pick;
      gap_q  <= gap_t'(SlotCycles - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Copy out the granted core with its voltage and temperature
  for (genvar c = 0; c < NC; c++) begin : g_core_vcode
    assign core_vcode[c] = dom_state_i[c/Cfg.CoresPerDomain].vcode;
  end

  // Select with the one-hot pick to keep the encoder off the 256-bit path
  always_comb begin
    grant_deltas = '0;
    grant_vcode  = '0;
    grant_temp   = '0;
    grant_lim    = '0;
    for (int c = 0; c < NC; c++) begin
      if (pick_oh[c]) begin
        grant_deltas[NE-1:0] |= capture_q[c];
        grant_vcode |= core_vcode[c];
        grant_temp |= temp_i[c];
        grant_lim |= lim_cap_q[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      work_q  <= grant_deltas;
      vcode_q <= grant_vcode;
      temp_q  <= grant_temp;
      lim_q   <= grant_lim;
      core_q  <= pick;
    end
  end

  // Step the beats and carry the core index along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[Beats-2:0], grant};
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_q[BeatSelLast]) begin
      core_mid_q <= core_q;
      lim_mid_q  <= lim_q;
    end
    if (beat_q[BeatSum]) begin
      core_out_q <= core_mid_q;
      lim_out_q  <= lim_mid_q;
    end
  end

  // Feed four events to each lane, one per beat
  always_comb begin
    weights         = '0;
    weights[NE-1:0] = weight_i;
  end

  assign mac_valid = |beat_q[BeatSelLast:BeatSelFirst];

  always_comb begin
    mac_event = '0;
    for (int b = BeatSelFirst; b <= BeatSelLast; b++) begin
      if (beat_q[b]) begin
        mac_event |= est_lane_sel_t'(unsigned'(b - BeatSelFirst));
      end
    end
  end

  for (genvar m = 0; m < EstLanes; m++) begin : g_mac
    kpc_pwr_est_mac u_mac (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (mac_valid),
        .event_i (mac_event),
        .delta_i (work_q[m*EstLaneEvents+:EstLaneEvents]),
        .weight_i(weights[m*EstLaneEvents+:EstLaneEvents]),
        .sum_o   (lane_sum[m])
    );
  end

  kpc_pwr_est_leak u_leak (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_q[BeatSelFirst]),
      .vcode_i(vcode_q),
      .temp_i (temp_q),
      .leak_i (leak_i),
      .leak_o (leak)
  );

  // Combine the lanes
  always_ff @(posedge clk_i) begin
    if (beat_q[BeatPair]) begin
      pair_lo_q <= PairW'(lane_sum[0]) + PairW'(lane_sum[1]);
      pair_hi_q <= PairW'(lane_sum[2]) + PairW'(lane_sum[3]);
    end
    if (beat_q[BeatSum]) begin
      dyn_sum_q <= DynSumW'(pair_lo_q) + DynSumW'(pair_hi_q);
    end
  end

  // Apply the weight shift and saturate
  assign dyn_shifted = dyn_sum_q >> glob_i.weight_shift;

  always_ff @(posedge clk_i) begin
    if (beat_q[BeatShift]) begin
      dyn_q <= (|dyn_shifted[DynSumW-1:PwrCoreW]) ? '1 : dyn_shifted[PwrCoreW-1:0];
    end
  end

  // Scale the idle threshold by the window's lowest limit
  always_ff @(posedge clk_i) begin
    if (beat_q[BeatShift]) begin
      idle_ref_q <= IdleRefW'(glob_i.idle_thr) * IdleRefW'(lim_out_q);
    end
  end

  assign dyn_scaled = IdleRefW'(dyn_q) * IdleRefW'(DispFull);

  // Add leakage and saturate
  assign total_sum  = {1'b0, dyn_q} + {1'b0, leak};
  assign total      = total_sum[PwrCoreW] ? '1 : total_sum[PwrCoreW-1:0];

  // Publish the estimate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q       <= '0;
      core_est_q  <= '0;
      core_leak_q <= '0;
      idle_q      <= '0;
    end else begin
      est_q.valid <= beat_q[BeatPublish];
      if (beat_q[BeatPublish]) begin
        est_q.core              <= core_idx_t'(core_out_q);
        est_q.dyn               <= dyn_q;
        est_q.total             <= total;
        core_est_q[core_out_q]  <= total;
        core_leak_q[core_out_q] <= total - dyn_q;
        idle_q[core_out_q]      <= dyn_scaled < idle_ref_q;
      end
    end
  end

  kpc_pwr_est_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_i      (tick_i.window),
      .period_i      (tick_i.period),
      .period_recip_i(period_recip_i),
      .core_map_i    (core_map_i),
      .core_est_i    (core_est_q),
      .win_valid_o   (win_valid_o),
      .part_pwr_o    (part_pwr_o),
      .dom_pwr_o     (dom_pwr_o),
      .socket_pwr_o  (socket_pwr_o),
      .avg_valid_o   (avg_valid_o),
      .core_avg_o    (core_avg_o),
      .part_avg_o    (part_avg_o)
  );

  assign est_o       = est_q;
  assign core_est_o  = core_est_q;

  assign core_leak_o = core_leak_q;
  assign idle_o      = idle_q;
  assign overrun_o   = overrun_q;

  // Assertions
`ifndef SYNTHESIS
  // Disable iff on the asynchronous reset is intended for these checks
  /* verilator lint_off SYNCASYNCNET */
  localparam int WaitBound = NC * int'(SlotCycles);

  logic [NC-1:0][$clog2(WaitBound+1):0] wait_q;

  // Count how long each core has been pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (!pending_q[c] || (grant && pick_oh[c])) begin
          wait_q[c] <= '0;
        end else begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_wait_check
    a_grant_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q[c]) < WaitBound);
  end

  a_grant_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |=> !grant ##1 !grant ##1 !grant);
  a_pick_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> $onehot(
      pick_oh
  ) && pending_q[pick]);
  a_select_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      beat_q[BeatSelLast:BeatSelFirst]
  ));
  a_est_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_q.valid |-> int'(est_q.core) < NC);
  a_idle_zero_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_q[BeatPublish] && (lim_out_q == '0) |-> !(dyn_scaled < idle_ref_q));
  a_overrun_was_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |overrun_q |-> $past(
      |(pending_q & evt_valid_i)
  ));

  initial begin
    assert (NE <= int'(NumEventsFixed) && NE > 0)
    else $error("kpc_pwr_est: %0d events do not fit the lanes", NE);
    assert (int'(Cfg.NumSensors) >= NC)
    else $error("kpc_pwr_est: one sensor per core");
  end
`endif

endmodule
