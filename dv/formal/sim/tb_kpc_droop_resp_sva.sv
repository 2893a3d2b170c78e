// Paced release properties in simulation

module tb_kpc_droop_resp_sva;
  import kpc_pkg::*;
  import kpc_bench_pkg::*;

  localparam int unsigned NumCore = 4;
  localparam int unsigned NumSegments = 40;
  localparam int unsigned SegmentCycles = 5000;

  localparam kpc_cfg_t Cfg = domain_cfg(NumCore);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  glob_regs_t               glob = '0;
  dom_regs_t  [        0:0] dom = '0;
  baseline_t  [        0:0] baseline = '0;
  dom_state_t [        0:0] dom_state = '0;
  level_t     [NumCore-1:0] req_level = '0;
  droop_thr_t [        0:0] thr;
  level_t     [NumCore-1:0] stretch;
  disp_t      [NumCore-1:0] droop_lim;
  logic       [        0:0] dom_stretch;
  logic       [NumCore-1:0] droop_evt;
  logic                     stretch_only = 1'b1;

  always #5 clk = ~clk;

  kpc_droop_resp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .glob_i       (glob),
      .dom_i        (dom),
      .baseline_i   (baseline),
      .dom_state_i  (dom_state),
      .req_level_i  (req_level),
      .thr_o        (thr),
      .stretch_o    (stretch),
      .droop_lim_o  (droop_lim),
      .dom_stretch_o(dom_stretch),
      .droop_evt_o  (droop_evt)
  );

  // Effects of an action
  function automatic logic [1:0] effects(input action_e action);
    case (action)
      ActionStretch: return 2'b01;
      ActionThrottle: return 2'b10;
      default: return 2'b11;
    endcase
  endfunction

  // Compute the target of each core
  level_t prop;
  level_t [NumCore-1:0] target;

  always_comb begin
    prop = '0;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (req_level[c] > prop) prop = req_level[c];
    end
    if (prop > dom[0].prop_ceil) prop = dom[0].prop_ceil;
    for (int unsigned c = 0; c < NumCore; c++) begin
      target[c] = (req_level[c] > prop) ? req_level[c] : prop;
    end
  end

  // Reference level, hold count, action and carry from the specification
  level_t  [NumCore-1:0]       level_m = '0;
  logic    [NumCore-1:0][15:0] hold_m = '0;
  action_e                     action_m = ActionStretch;
  logic    [NumCore-1:0][ 1:0] carry_m = '0;
  logic    [NumCore-1:0]       evt_m = '0;
  level_t  [NumCore-1:0]       stretch_m = '0;
  level_t  [NumCore-1:0]       level_next;
  logic    [NumCore-1:0][15:0] hold_next;
  logic    [NumCore-1:0][ 1:0] carry_next;

  always_comb begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      level_next[c] = level_m[c];
      hold_next[c]  = '0;
      if (target[c] > level_m[c]) begin
        level_next[c] = target[c];
      end else if (target[c] < level_m[c]) begin
        if (17'(hold_m[c]) + 17'd1 >= 17'(dom[0].hold_time)) begin
          level_next[c] = level_m[c] - 2'd1;
        end else begin
          hold_next[c] = hold_m[c] + 16'd1;
        end
      end
      carry_next[c] = carry_m[c];
      if (level_next[c] == '0) begin
        carry_next[c] = '0;
      end else if (glob.action != action_m && level_m[c] != '0) begin
        carry_next[c] = carry_m[c] | effects(action_m);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_m   <= '0;
      hold_m    <= '0;
      action_m  <= ActionStretch;
      carry_m   <= '0;
      evt_m     <= '0;
      stretch_m <= '0;
    end else begin
      level_m  <= level_next;
      hold_m   <= hold_next;
      action_m <= glob.action;
      carry_m  <= carry_next;
      for (int unsigned c = 0; c < NumCore; c++) begin
        evt_m[c] <= (level_m[c] == '0) && (level_next[c] != '0);
        stretch_m[c] <= ((effects(glob.action) | carry_next[c]) & 2'b01) != '0 ? level_next[c] : '0;
      end
    end
  end

  // Count cycles since the last drop of each core
  logic   [NumCore-1:0][15:0] since_drop_q = '0;
  logic   [NumCore-1:0]       dropped_q = '0;
  level_t [NumCore-1:0]       stretch_q = '0;

  always_ff @(posedge clk) begin
    stretch_q <= stretch;
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (!rst_n) begin
        dropped_q[c]    <= 1'b0;
        since_drop_q[c] <= '0;
      end else if (stretch[c] < stretch_q[c]) begin
        dropped_q[c]    <= 1'b1;
        since_drop_q[c] <= 16'd1;
      end else if (since_drop_q[c] != '1) begin
        since_drop_q[c] <= since_drop_q[c] + 16'd1;
      end
    end
  end

  // Properties per core, the same as the proof
  for (genvar c = 0; c < NumCore; c++) begin : g_prop
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> stretch[c] == '0 && !droop_evt[c]);

    a_rise_to_target :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 stretch[c] > $past(
        stretch[c]
    ) |-> stretch[c] == $past(
        target[c]
    ));

    a_rise_at_once :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        target[c] > stretch[c] |=> stretch[c] == $past(
        target[c]
    ));

    a_fall_by_one :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 stretch[c] < $past(
        stretch[c]
    ) |-> stretch[c] == $past(
        stretch[c]
    ) - 2'd1 && $past(
        target[c]
    ) < $past(
        stretch[c]
    ));

    a_drop_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only)
        rst_n ##1 (stretch[c] < $past(
        stretch[c]
    ) && dropped_q[c]) |-> since_drop_q[c] >=
        ((dom[0].hold_time == '0) ? 16'd1 : dom[0].hold_time));

    a_level_model :
    assert property (@(posedge clk) disable iff (!rst_n || !stretch_only) stretch[c] == level_m[c]);

    a_stretch_action :
    assert property (@(posedge clk) disable iff (!rst_n) stretch[c] == stretch_m[c]);

    a_limit_action :
    assert property (@(posedge clk) disable iff (!rst_n) droop_lim[c] == ((((effects(
        action_m
    ) | carry_m[c]) & 2'b10) != '0) ? glob.droop_disp[level_m[c]] : DispFull));

    a_event :
    assert property (@(posedge clk) disable iff (!rst_n) droop_evt[c] == evt_m[c]);
  end

  a_dom_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) dom_stretch[0] == (stretch != '0));

  // Count drops and carried actions so that the run is known to exercise them
  int unsigned drops = 0;
  int unsigned carried = 0;

  always @(posedge clk) begin
    for (int unsigned c = 0; c < NumCore; c++) begin
      if (rst_n && stretch[c] < stretch_q[c]) drops++;
      if (rst_n && carry_m[c] != '0 && level_m[c] != '0) carried++;
    end
  end

  // Run segments, each from reset with its own hold time and ceiling
  bench_tally tally = new("paced release properties");

  initial begin
    for (int unsigned seg = 0; seg < NumSegments; seg++) begin
      rst_n <= 1'b0;
      stretch_only <= (seg < NumSegments / 2);
      glob.action <= ActionStretch;
      dom[0].hold_time <= 16'($urandom_range(12));
      dom[0].prop_ceil <= level_t'($urandom_range(3));
      for (int unsigned l = 0; l < NumLevels; l++) begin
        glob.droop_disp[l] <= disp_t'($urandom);
      end
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;

      for (int unsigned cycle = 0; cycle < SegmentCycles; cycle++) begin
        @(posedge clk);
        for (int unsigned c = 0; c < NumCore; c++) begin
          if ($urandom_range(30) == 0) begin
            req_level[c] <= level_t'($urandom);
          end else if ($urandom_range(6) == 0) begin
            req_level[c] <= '0;
          end
        end
        if (!stretch_only && $urandom_range(80) == 0) begin
          glob.action <= action_e'($urandom_range(3));
        end
        if ($urandom_range(500) == 0) begin
          dom[0].prop_ceil <= level_t'($urandom_range(3));
        end
      end
      if (seg % 10 == 9) begin
        $display("[%0t] %0d segments, %0d drops, %0d carried cycles", $time, seg + 1, drops,
                 carried);
      end
    end

    // Fail a run that exercised too little
    tally.require(drops >= 1000, $sformatf("too little activity: %0d drops", drops));
    tally.require(carried >= 100, $sformatf("too little activity: %0d carried cycles", carried));
    tally.finish();
  end

endmodule
