// Thermal screening and trip

module kpc_therm
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tick_t                             tick_i,
    input  glob_regs_t                        glob_i,
    input  sensor_regs_t [Cfg.NumSensors-1:0] sensor_regs_i,
    input  temp_t        [Cfg.NumSensors-1:0] sensor_i,
    input  logic                              prochot_ni,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_est_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_leak_i,
    output temp_t        [Cfg.NumSensors-1:0] temp_o,
    output logic         [Cfg.NumSensors-1:0] warn_o,
    output logic         [Cfg.NumSensors-1:0] trip_o,
    output logic         [Cfg.NumSensors-1:0] fault_o,
    output logic                              prochot_o,
    output logic         [Cfg.NumDomains-1:0] dom_warn_o,
    output logic         [Cfg.NumDomains-1:0] dom_floor_o
);

  localparam int unsigned NS = Cfg.NumSensors;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned IdxW = (NS > 1) ? unsigned'($clog2(NS)) : 1;
  localparam temp_t FaultCode = '1;

  typedef logic [IdxW-1:0] sensor_idx_t;
  typedef bucket_count_t age_t;
  typedef logic [TempW:0] temp_sum_t;

  // Per-sensor state
  logic        [NS-1:0] warn_q;
  logic        [NS-1:0] trip_q;
  logic        [NS-1:0] fault_q;
  logic        [NS-1:0] stuck_q;
  logic        [NS-1:0] moved_q;
  logic        [NS-1:0] pend_q;
  temp_t       [NS-1:0] temp_q;
  temp_t       [NS-1:0] last_code_q;
  age_t        [NS-1:0] age_q;
  pwr_core_t   [NS-1:0] ref_pwr_q;

  // Screening pipeline
  sensor_idx_t          ptr_q;
  logic                 s1_valid_q;
  sensor_idx_t          s1_idx_q;
  temp_t                s1_code_q;
  temp_t                s1_warn_thr_q;
  temp_t                s1_trip_thr_q;
  logic                 s1_mask_q;
  logic                 s1_pend_q;
  pwr_core_t            s1_pwr_q;

  logic                 out_of_range;
  logic                 changed;
  logic                 moved;
  logic                 moved_next;
  age_t                 age_next;
  pwr_core_t            pwr_move;
  logic                 stuck_off;
  logic                 stuck_next;
  logic                 faulted;
  logic                 warn_next;
  logic                 trip_next;
  logic                 fault_next;
  temp_t                temp_next;
  logic                 prochot;
  logic                 unused_tick;

  // Only the bucket strobe is used
  assign unused_tick = tick_i.window ^ tick_i.period;

  // Step through the sensors, one per cycle. Take the dynamic part of the
  // estimate, because its leakage part follows this sensor's own screened code
  // and jumps to the fault code's leakage while the sensor is faulted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q         <= '0;
      s1_valid_q    <= 1'b0;
      s1_idx_q      <= '0;
      s1_code_q     <= '0;
      s1_warn_thr_q <= '0;
      s1_trip_thr_q <= '0;
      s1_mask_q     <= 1'b0;
      s1_pend_q     <= 1'b0;
      s1_pwr_q      <= '0;
    end else begin
      ptr_q         <= (ptr_q == sensor_idx_t'(NS - 1)) ? '0 : ptr_q + 1'b1;
      s1_valid_q    <= 1'b1;
      s1_idx_q      <= ptr_q;
      s1_code_q     <= sensor_i[ptr_q];
      s1_warn_thr_q <= sensor_regs_i[ptr_q].warn;
      s1_trip_thr_q <= sensor_regs_i[ptr_q].trip;
      s1_mask_q     <= sensor_regs_i[ptr_q].mask;
      s1_pend_q     <= pend_q[ptr_q];
      s1_pwr_q      <= core_est_i[ptr_q] - core_leak_i[ptr_q];
    end
  end

  // Age every sensor once per bucket, consumed at its next screening
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (tick_i.bucket) begin
      pend_q <= '1;
    end else begin
      pend_q[ptr_q] <= 1'b0;
    end
  end

  // Check range and stuck code
  assign out_of_range = (s1_code_q < glob_i.sensor_min) || (s1_code_q > glob_i.sensor_max);
  assign changed = (s1_code_q != last_code_q[s1_idx_q]);
  assign pwr_move = (s1_pwr_q > ref_pwr_q[s1_idx_q]) ? s1_pwr_q - ref_pwr_q[s1_idx_q]
      : ref_pwr_q[s1_idx_q] - s1_pwr_q;

  assign moved = moved_q[s1_idx_q];
  assign moved_next = !changed && (moved || (pwr_move > glob_i.stuck_delta));
  assign stuck_off = (glob_i.stuck_buckets == '0);

  // Count buckets only after the power has moved. A flat code under flat
  // power is a steady state, so the silicon gets the full count to respond.
  // Hold the age at 0 while the rule is off, so that a rule turned on again
  // starts a full count instead of faulting on buckets counted while off.
  always_comb begin
    if (changed || !moved || stuck_off) begin
      age_next = '0;
    end else if (s1_pend_q && (age_q[s1_idx_q] != '1)) begin
      age_next = age_q[s1_idx_q] + 1'b1;
    end else begin
      age_next = age_q[s1_idx_q];
    end
  end

  // Clear a stuck fault when the code changes or the rule is turned off
  assign stuck_next = !changed && !stuck_off && (stuck_q[s1_idx_q] || (moved
      && (age_next >= glob_i.stuck_buckets)));
  assign faulted = out_of_range || stuck_next;

  // Apply thresholds with hysteresis
  always_comb begin
    warn_next  = warn_q[s1_idx_q];
    trip_next  = trip_q[s1_idx_q];
    fault_next = 1'b0;
    temp_next  = s1_code_q;
    if (s1_mask_q) begin
      warn_next = 1'b0;
      trip_next = 1'b0;
    end else if (faulted) begin
      warn_next  = 1'b1;
      trip_next  = 1'b1;
      fault_next = 1'b1;
      temp_next  = FaultCode;
    end else begin
      if (s1_code_q >= s1_warn_thr_q) begin
        warn_next = 1'b1;
      end else if (temp_sum_t'(s1_code_q) + temp_sum_t'(glob_i.therm_hyst)
          < temp_sum_t'(s1_warn_thr_q)) begin
        warn_next = 1'b0;
      end
      if (s1_code_q >= s1_trip_thr_q) begin
        trip_next = 1'b1;
      end else if (temp_sum_t'(s1_code_q) + temp_sum_t'(glob_i.therm_hyst)
          < temp_sum_t'(s1_trip_thr_q)) begin
        trip_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warn_q      <= '0;
      trip_q      <= '0;
      fault_q     <= '0;
      stuck_q     <= '0;
      moved_q     <= '0;
      temp_q      <= '0;
      last_code_q <= '0;
      age_q       <= '0;
      ref_pwr_q   <= '0;
    end else if (s1_valid_q) begin
      warn_q[s1_idx_q]      <= warn_next;
      trip_q[s1_idx_q]      <= trip_next;
      fault_q[s1_idx_q]     <= fault_next;
      stuck_q[s1_idx_q]     <= stuck_next;
      moved_q[s1_idx_q]     <= moved_next;
      temp_q[s1_idx_q]      <= temp_next;
      last_code_q[s1_idx_q] <= s1_code_q;
      age_q[s1_idx_q]       <= age_next;
      if (changed) begin
        ref_pwr_q[s1_idx_q] <= s1_pwr_q;
      end
    end
  end

  kpc_therm_prochot #(
      .FilterLen(ProchotFilterLen)
  ) u_prochot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prochot_ni(prochot_ni),
      .prochot_o (prochot)
  );

  // Fold the sensors into their domains
  for (genvar d = 0; d < ND; d++) begin : g_dom
    assign dom_warn_o[d]  = |warn_q[d*CPD+:CPD];
    assign dom_floor_o[d] = (|trip_q[d*CPD+:CPD]) || (|fault_q[d*CPD+:CPD]) || prochot;
  end

  assign temp_o    = temp_q;
  assign warn_o    = warn_q;
  assign trip_o    = trip_q;
  assign fault_o   = fault_q;
  assign prochot_o = prochot;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NS == ND * CPD)
    else $error("kpc_therm: one sensor per core");
  end

  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unsigned'(int'(ptr_q)) < NS);

  a_leak_in_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_leak_i[ptr_q] <= core_est_i[ptr_q])
  else $error("kpc_therm: leakage above the total estimate");

  a_masked_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_mask_q |-> !warn_next && !trip_next && !fault_next);

  a_stuck_off_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && stuck_off |-> !stuck_next && (age_next == '0))
  else $error("kpc_therm: stuck state kept with the stuck rule off");

  for (genvar i = 0; i < NS; i++) begin : g_assert
    a_fault_is_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fault_q[i] |-> warn_q[i] && trip_q[i] && temp_q[i] == FaultCode);
  end
`endif

endmodule
