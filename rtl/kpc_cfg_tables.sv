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
    input  logic         [               2:0] wr_unit_i,
    input  logic         [               6:0] wr_index_i,
    input  logic         [      AxiDataW-1:0] wr_data_i,
    input  logic         [      AxiDataW-1:0] wr_mask_i,
    // Read port, one word per table
    input  logic         [               2:0] rd_unit_i,
    input  logic         [               6:0] rd_index_i,
    output logic         [      AxiDataW-1:0] rd_sensor_o,
    output logic         [      AxiDataW-1:0] rd_weight_o,
    output logic         [      AxiDataW-1:0] rd_vf_o,
    output logic         [      AxiDataW-1:0] rd_leak_o,
    output logic         [      AxiDataW-1:0] rd_base_o,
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

  localparam sensor_regs_t SensorReset = '{warn: 12'hC00, trip: 12'hE00, mask: 1'b0};

  sensor_regs_t [NS-1:0] sensor_q;
  weight_t      [NE-1:0] weight_q;
  leak_table_t           leak_q;
  vf_table_t             vf_q;
  baseline_t    [ND-1:0] baseline_q;
  logic                  vf_ok_q;

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] old);
    return (old & ~wr_mask_i) | (wr_data_i & wr_mask_i);
  endfunction

  // Sensor thresholds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NS; s++) begin
        sensor_q[s] <= SensorReset;
      end
    end else if (wr_sensor_i) begin
      for (int s = 0; s < NS; s++) begin
        if (wr_index_i == 7'(s)) begin
          sensor_q[s].warn <= (sensor_q[s].warn & ~wr_mask_i[11:0]) |
              (wr_data_i[11:0] & wr_mask_i[11:0]);
          sensor_q[s].trip <= (sensor_q[s].trip & ~wr_mask_i[27:16]) |
              (wr_data_i[27:16] & wr_mask_i[27:16]);
          sensor_q[s].mask <= wr_mask_i[31] ? wr_data_i[31] : sensor_q[s].mask;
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
        if (wr_index_i == 7'(e)) begin
          weight_q[e] <= weight_t'(merge(32'(weight_q[e])));
        end
      end
    end
  end

  // V/F table, reset to an increasing line through code 120 at ratio 20
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRatios; r++) begin
        vf_q[r] <= vcode_t'(60 + 3 * r);
      end
    end else if (wr_vf_i) begin
      for (int r = 0; r < NumRatios; r++) begin
        if (wr_index_i == 7'(r)) begin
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
          if (wr_index_i == 7'(v * LeakTPoints + t)) begin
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
          if (wr_unit_i == 3'(d) && wr_index_i == 7'(i)) begin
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
      sensor_words[s] = {sensor_q[s].mask, 3'd0, sensor_q[s].trip, 4'd0, sensor_q[s].warn};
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

  assign rd_sensor_o = sensor_words[rd_index_i[4:0]];
  assign rd_weight_o = weight_words[rd_index_i[3:0]];
  assign rd_vf_o     = 32'(vf_q[rd_index_i[5:0]]);
  assign rd_leak_o   = 32'(leak_q[rd_index_i[6:3]][rd_index_i[2:0]]);
  assign rd_base_o   = base_words[rd_unit_i][rd_index_i[3:0]];

  assign sensor_o    = sensor_q;
  assign weight_o    = weight_q;
  assign leak_o      = leak_q;
  assign vf_min_o    = vf_q;
  assign baseline_o  = baseline_q;
  assign vf_ok_o     = vf_ok_q;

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
