// Sensor thresholds and calibration tables

module kpc_cfg_tables
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Write port, one strobe per table
    input  logic                              wr_sensor_i,
    input  logic                              wr_weight_i,
    input  logic                              wr_vf_i,
    input  logic                              wr_leak_i,
    input  logic                              wr_base_i,
    input  map_unit_t                         wr_unit_i,
    input  map_index_t                        wr_index_i,
    input  map_data_t                         wr_data_i,
    input  map_strb_t                         wr_strb_i,
    // Read port, one word per table
    input  map_unit_t                         rd_unit_i,
    input  map_index_t                        rd_index_i,
    output map_data_t                         rd_sensor_o,
    output map_data_t                         rd_weight_o,
    output map_data_t                         rd_vf_o,
    output map_data_t                         rd_leak_o,
    output map_data_t                         rd_base_o,
    // Table values
    output sensor_regs_t [Cfg.NumSensors-1:0] sensor_o,
    output weight_t      [ Cfg.NumEvents-1:0] weight_o,
    output leak_table_t                       leak_o,
    output vf_table_t                         vf_min_o,
    output baseline_t    [Cfg.NumDomains-1:0] baseline_o,
    output logic                              vf_ok_o
);

  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NS = Cfg.NumSensors;
  localparam int unsigned NE = Cfg.NumEvents;
  localparam int unsigned DataW = AxiDataW;
  localparam int unsigned ByteW = 8;
  localparam int unsigned SensorIdxW = $clog2(MaxCores);
  localparam int unsigned WeightIdxW = $clog2(NumEventsFixed);
  localparam int unsigned VfIdxW = $clog2(NumRatios);
  localparam int unsigned LeakTIdxW = $clog2(LeakTPoints);
  localparam int unsigned LeakIdxW = $clog2(LeakVPoints * LeakTPoints);
  localparam int unsigned BaseIdxW = $clog2(BaselineEntries);

  localparam sensor_regs_t SensorReset = '{warn: 12'hC00, trip: 12'hE00, mask: 1'b0};

  sensor_regs_t [NS-1:0] sensor_q;
  weight_t      [NE-1:0] weight_q;
  leak_table_t           leak_q;
  vf_table_t             vf_q;
  baseline_t    [ND-1:0] baseline_q;
  logic                  vf_ok_q;

  // Merge the strobed bytes of the write into a field placed at bit lsb. Each
  // byte is a mux on its strobe, which synthesis folds into the flop enables.
  function automatic map_data_t field(input map_data_t old, input int unsigned lsb);
    map_data_t placed;
    map_data_t merged;
    placed = old << lsb;
    for (int b = 0; b < MapWordBytes; b++) begin
      merged[b*ByteW+:ByteW] = wr_strb_i[b] ? wr_data_i[b*ByteW+:ByteW] : placed[b*ByteW+:ByteW];
    end
    return merged >> lsb;
  endfunction

  function automatic map_data_t merge(input map_data_t old);
    return field(old, 0);
  endfunction

  function automatic map_data_t place(input map_data_t value, input int unsigned lsb);
    return value << lsb;
  endfunction

  // Sensor thresholds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NS; s++) begin
        sensor_q[s] <= SensorReset;
      end
    end else if (wr_sensor_i) begin
      for (int s = 0; s < NS; s++) begin
        if (32'(wr_index_i) == s) begin
          sensor_q[s].warn <= temp_t'(field(32'(sensor_q[s].warn), SensorWarnLsb));
          sensor_q[s].trip <= temp_t'(field(32'(sensor_q[s].trip), SensorTripLsb));
          sensor_q[s].mask <= 1'(field(32'(sensor_q[s].mask), SensorMaskLsb));
        end
      end
    end
  end

  // Event weights
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else if (wr_weight_i) begin
      for (int e = 0; e < NE; e++) begin
        if (32'(wr_index_i) == e) begin
          weight_q[e] <= weight_t'(merge(32'(weight_q[e])));
        end
      end
    end
  end

  // V/F table, programmed copy. The sequencer keeps the active copy and takes
  // this one into use only at a DVFS enable, so vf_min_o may differ from the table in force.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRatios; r++) begin
        vf_q[r] <= vcode_t'(VfResetBase + VfResetStep * r);
      end
    end else if (wr_vf_i) begin
      for (int r = 0; r < NumRatios; r++) begin
        if (32'(wr_index_i) == r) begin
          vf_q[r] <= vcode_t'(merge(32'(vf_q[r])));
        end
      end
    end
  end

  // Leakage table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q <= '0;
    end else if (wr_leak_i) begin
      for (int v = 0; v < LeakVPoints; v++) begin
        for (int t = 0; t < LeakTPoints; t++) begin
          if (32'(wr_index_i) == v * LeakTPoints + t) begin
            leak_q[v][t] <= pwr_core_t'(merge(32'(leak_q[v][t])));
          end
        end
      end
    end
  end

  // Droop baseline tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      baseline_q <= '0;
    end else if (wr_base_i) begin
      for (int d = 0; d < ND; d++) begin
        for (int i = 0; i < BaselineEntries; i++) begin
          if (32'(wr_unit_i) == d && 32'(wr_index_i) == i) begin
            baseline_q[d][i] <= count_t'(merge(32'(baseline_q[d][i])));
          end
        end
      end
    end
  end

  // Check the V/F table order every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_ok_q <= 1'b1;
    end else begin
      vf_ok_q <= 1'b1;
      for (int r = 1; r < NumRatios; r++) begin
        if (vf_q[r] < vf_q[r-1]) begin
          vf_ok_q <= 1'b0;
        end
      end
    end
  end

  // Pad the tables to whole index ranges and select by array index
  logic [      MaxCores-1:0][          DataW-1:0]            sensor_words;
  logic [NumEventsFixed-1:0][          DataW-1:0]            weight_words;
  logic [    MaxDomains-1:0][BaselineEntries-1:0][DataW-1:0] base_words;

  always_comb begin
    sensor_words = '0;
    weight_words = '0;
    base_words   = '0;
    for (int s = 0; s < NS; s++) begin
      sensor_words[s] = place(32'(sensor_q[s].warn), SensorWarnLsb) |
          place(32'(sensor_q[s].trip), SensorTripLsb) | place(32'(sensor_q[s].mask), SensorMaskLsb);
    end
    for (int e = 0; e < NE; e++) begin
      weight_words[e] = 32'(weight_q[e]);
    end
    for (int d = 0; d < ND; d++) begin
      for (int i = 0; i < BaselineEntries; i++) begin
        base_words[d][i] = 32'(baseline_q[d][i]);
      end
    end
  end

  assign rd_sensor_o = sensor_words[rd_index_i[SensorIdxW-1:0]];
  assign rd_weight_o = weight_words[rd_index_i[WeightIdxW-1:0]];
  assign rd_vf_o     = 32'(vf_q[rd_index_i[VfIdxW-1:0]]);
  assign rd_leak_o   = 32'(leak_q[rd_index_i[LeakIdxW-1:LeakTIdxW]][rd_index_i[LeakTIdxW-1:0]]);
  assign rd_base_o   = base_words[rd_unit_i][rd_index_i[BaseIdxW-1:0]];

  assign sensor_o    = sensor_q;
  assign weight_o    = weight_q;
  assign leak_o      = leak_q;
  assign vf_min_o    = vf_q;
  assign baseline_o  = baseline_q;
  assign vf_ok_o     = vf_ok_q;

  // Keep lint quiet on the index bit that only the counter block uses
  logic unused_index_msb;
  assign unused_index_msb = rd_index_i[MapIndexW-1];

  // Assertions
`ifndef SYNTHESIS
  a_one_table_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_sensor_i, wr_weight_i, wr_vf_i, wr_leak_i, wr_base_i}
  ));
  a_vf_ok_follows_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(vf_ok_q) |-> $past(wr_vf_i, 2));
`endif

endmodule
