// Sequencer ordering properties in simulation

module tb_kpc_dvfs_seq_sva;
  import kpc_pkg::*;

  localparam int unsigned NumDom = 2;
  localparam int unsigned NumCycles = 200000;

  localparam kpc_cfg_t Cfg = '{
      NumCores: 4 * NumDom,
      NumDomains: NumDom,
      CoresPerDomain: 4,
      NumParts: 1,
      NumEvents: 16,
      NumTaps: 63,
      NumSensors: 1,
      BootRatio: 20,
      WindowCycles: 400,
      PeriodWindows: 100,
      BucketWindows: 1000,
      DispatchReset: 15,
      RingDepth: 64
  };

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  tick_t                   tick = '0;
  glob_regs_t              glob = '0;
  dom_regs_t  [NumDom-1:0] dom = '0;
  vf_table_t               vf_min = '0;
  logic                    ratio_valid = 1'b0;
  ratio_t     [NumDom-1:0] dom_ratio = '0;
  logic       [NumDom-1:0] dom_warn = '0;
  logic       [NumDom-1:0] dom_floor = '0;
  logic       [NumDom-1:0] dom_stretch = '0;
  logic       [NumDom-1:0] peak_thr = '0;
  vr_rsp_t    [NumDom-1:0] vr_rsp;
  cg_rsp_t    [NumDom-1:0] cg_rsp;
  vr_req_t    [NumDom-1:0] vr_req;
  cg_req_t    [NumDom-1:0] cg_req;
  dom_state_t [NumDom-1:0] dom_state;
  logic       [NumDom-1:0] dom_held;
  logic       [NumDom-1:0] timeout;
  logic                    active;

  always #5 clk = ~clk;

  kpc_dvfs_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .glob_i       (glob),
      .dom_i        (dom),
      .vf_min_i     (vf_min),
      .ratio_valid_i(ratio_valid),
      .dom_ratio_i  (dom_ratio),
      .dom_warn_i   (dom_warn),
      .dom_floor_i  (dom_floor),
      .dom_stretch_i(dom_stretch),
      .peak_thr_i   (peak_thr),
      .vr_rsp_i     (vr_rsp),
      .cg_rsp_i     (cg_rsp),
      .vr_req_o     (vr_req),
      .cg_req_o     (cg_req),
      .dom_state_o  (dom_state),
      .dom_held_o   (dom_held),
      .timeout_o    (timeout),
      .active_o     (active)
  );

  // Required code as the specification defines it
  function automatic vcode_t need(input vcode_t table_min, input vcode_t guard);
    logic [VcodeW:0] sum;
    sum = {1'b0, table_min} + {1'b0, guard};
    return sum[VcodeW] ? '1 : sum[VcodeW-1:0];
  endfunction

  // Track the table since reset
  vf_table_t vf_min_q = '0;
  vcode_t guard_q = '0;
  logic table_kept_q = 1'b1;
  logic table_kept;

  always_ff @(posedge clk) begin
    vf_min_q <= vf_min;
    guard_q  <= glob.vf_guard;
    if (!rst_n) begin
      table_kept_q <= 1'b1;
    end else if (vf_min != vf_min_q) begin
      table_kept_q <= 1'b0;
    end
  end

  assign table_kept = table_kept_q && (vf_min == vf_min_q);

  // Track the active table from the ports: all zero after reset, then the
  // programmed table of the cycle before each rise of active_o
  vf_table_t act_table_q = '0;
  vf_table_t act_table;
  logic active_q = 1'b0;

  always_ff @(posedge clk) begin
    active_q <= active;
    if (!rst_n) begin
      act_table_q <= '0;
    end else begin
      act_table_q <= act_table;
    end
  end

  assign act_table = (active && !active_q) ? vf_min_q : act_table_q;

  // Four-phase responders with random delays. One edge in four is answered
  // in the same cycle, so an acknowledge also rises in the first request
  // cycle and falls in the first cycle with the request low.
  for (genvar d = 0; d < NumDom; d++) begin : g_env
    int unsigned v_wait = 0;
    int unsigned f_wait = 0;
    logic v_ack_q = 1'b0;
    logic f_lock_q = 1'b0;
    logic v_now = 1'b0;
    logic f_now = 1'b0;

    assign vr_rsp[d].ack  = v_now ? vr_req[d].req : v_ack_q;
    assign cg_rsp[d].lock = f_now ? cg_req[d].req : f_lock_q;

    always_ff @(posedge clk) begin
      if (vr_req[d].req != v_ack_q) begin
        if (v_now || v_wait == 0) begin
          v_ack_q <= vr_req[d].req;
          v_wait  <= $urandom_range(6);
          v_now   <= ($urandom_range(3) == 0);
        end else begin
          v_wait <= v_wait - 1;
        end
      end
      if (cg_req[d].req != f_lock_q) begin
        if (f_now || f_wait == 0) begin
          f_lock_q <= cg_req[d].req;
          f_wait <= $urandom_range(8);
          f_now <= ($urandom_range(3) == 0);
        end else begin
          f_wait <= f_wait - 1;
        end
      end
    end
  end

  // Track rail and clock from the acknowledges, forget both on reset
  logic   [NumDom-1:0] rail_known_q = '0;
  vcode_t [NumDom-1:0] rail_q = '0;
  logic   [NumDom-1:0] clock_known_q = '0;
  ratio_t [NumDom-1:0] clock_q = '0;
  vcode_t [NumDom-1:0] rail_low;

  always_ff @(posedge clk) begin
    for (int unsigned d = 0; d < NumDom; d++) begin
      if (!rst_n) begin
        rail_known_q[d]  <= 1'b0;
        clock_known_q[d] <= 1'b0;
      end else begin
        if (vr_req[d].req && vr_rsp[d].ack) begin
          rail_known_q[d] <= 1'b1;
          rail_q[d] <= vr_req[d].code;
        end
        if (cg_req[d].req && cg_rsp[d].lock) begin
          clock_known_q[d] <= 1'b1;
          clock_q[d] <= cg_req[d].ratio;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NumDom; d++) begin
      rail_low[d] = rail_q[d];
      if (vr_req[d].req && vr_req[d].code < rail_q[d]) rail_low[d] = vr_req[d].code;
    end
  end

  // Properties per domain, the same as the proof
  for (genvar d = 0; d < NumDom; d++) begin : g_prop
    a_no_req_in_reset :
    assert property (@(posedge clk) !rst_n |-> !vr_req[d].req && !cg_req[d].req);

    a_req_while_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        vr_req[d].req || cg_req[d].req |-> u_dut.active_q);

    a_vr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        vr_req[d].req && !vr_rsp[d].ack |=> vr_req[d].req && $stable(vr_req[d].code));

    a_cg_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cg_req[d].req && !cg_rsp[d].lock |=> cg_req[d].req && $stable(cg_req[d].ratio));

    a_vr_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        vr_req[d].req && vr_rsp[d].ack |=> !vr_req[d].req);

    a_cg_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        cg_req[d].req && cg_rsp[d].lock |=> !cg_req[d].req);

    a_vr_launch_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !vr_req[d].req ##1 vr_req[d].req |-> !$past(vr_rsp[d].ack) && u_dut.active_q);

    a_cg_launch_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cg_req[d].req ##1 cg_req[d].req |-> !$past(cg_rsp[d].lock) && u_dut.active_q);

    a_switch_volt_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        !vr_req[d].req ##1 (vr_req[d].req && !active)
        |-> rail_known_q[d] && vr_req[d].code > rail_q[d]);

    a_switch_clock_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cg_req[d].req ##1 (cg_req[d].req && !active)
        |-> !clock_known_q[d] || cg_req[d].ratio < clock_q[d]);

    a_rail_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_known_q[d] && clock_known_q[d] |-> rail_low[d] >= act_table[clock_q[d]]);

    a_rail_active_unknown :
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_known_q[d] && !clock_known_q[d] |-> rail_low[d] >= act_table[NumRatios-1]);

    a_rail_active_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_known_q[d] && cg_req[d].req |-> rail_low[d] >= act_table[cg_req[d].ratio]);

    a_raise_after_voltage :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cg_req[d].req ##1 (cg_req[d].req && clock_known_q[d] && cg_req[d].ratio > clock_q[d])
        |-> rail_known_q[d] &&
            rail_low[d] >= need(vf_min_q[cg_req[d].ratio], guard_q));

    a_resync_clock_on_rail :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cg_req[d].req ##1 (cg_req[d].req && !clock_known_q[d])
        |-> rail_known_q[d] && rail_low[d] >= vf_min_q[cg_req[d].ratio]);

    a_code_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        vr_req[d].req && clock_known_q[d] |-> vr_req[d].code >= act_table[clock_q[d]]);

    a_code_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        vr_req[d].req && cg_req[d].req |-> vr_req[d].code >= act_table[cg_req[d].ratio]);

    a_rail_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_kept && rail_known_q[d] && clock_known_q[d] |-> rail_low[d] >= vf_min[clock_q[d]]);

    a_rail_unknown_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_kept && rail_known_q[d] && !clock_known_q[d]
        |-> rail_low[d] >= vf_min[NumRatios-1]);

    a_rail_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_kept && rail_known_q[d] && cg_req[d].req |-> rail_low[d] >= vf_min[cg_req[d].ratio]);

    a_state_vcode :
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_known_q[d] |-> dom_state[d].vcode == rail_q[d]);

    a_state_ratio :
    assert property (@(posedge clk) disable iff (!rst_n)
        clock_known_q[d] |-> dom_state[d].ratio == clock_q[d]);

    a_state_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        dom_state[d].f_busy == cg_req[d].req);
  end

  // Count completed handshakes so that the run is known to exercise them
  int unsigned raises = 0;
  int unsigned lowers = 0;
  int unsigned volts = 0;
  int unsigned switch_raises = 0;
  int unsigned first_acks = 0;
  int unsigned first_locks = 0;
  int unsigned first_ack_falls = 0;
  int unsigned first_lock_falls = 0;
  vr_req_t [NumDom-1:0] vr_req_q = '0;
  cg_req_t [NumDom-1:0] cg_req_q = '0;

  always @(posedge clk) begin
    vr_req_q <= vr_req;
    cg_req_q <= cg_req;
    for (int unsigned d = 0; d < NumDom; d++) begin
      if (rst_n && !vr_req_q[d].req && vr_req[d].req && vr_rsp[d].ack) first_acks++;
      if (rst_n && !cg_req_q[d].req && cg_req[d].req && cg_rsp[d].lock) first_locks++;
      if (rst_n && vr_req_q[d].req && !vr_req[d].req && !vr_rsp[d].ack) first_ack_falls++;
      if (rst_n && cg_req_q[d].req && !cg_req[d].req && !cg_rsp[d].lock) first_lock_falls++;
      if (rst_n && cg_req[d].req && cg_rsp[d].lock) begin
        if (cg_req[d].ratio > dom_state[d].ratio) raises++;
        else lowers++;
      end
      if (rst_n && vr_req[d].req && vr_rsp[d].ack) begin
        volts++;
        if (!active) switch_raises++;
      end
    end
  end

  // Draw a non-decreasing table
  function automatic vf_table_t new_table();
    vf_table_t table_value;
    vcode_t value;
    value = vcode_t'($urandom_range(120));
    for (int unsigned r = 0; r < NumRatios; r++) begin
      if ($urandom_range(3) == 0) value = value + vcode_t'($urandom_range(4));
      if (value > 8'd250) value = 8'd250;
      table_value[r] = value;
    end
    return table_value;
  endfunction

  // Drive the requests, the thermal levels and the enable
  initial begin
    int unsigned off_left;
    off_left = 0;
    vf_min = new_table();
    glob.vf_guard = 8'd2;
    glob.hs_timeout = 16'd40;
    for (int unsigned d = 0; d < NumDom; d++) begin
      dom[d].therm_ceil = 6'd30;
      dom[d].therm_floor = 6'd8;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      @(posedge clk);
      tick.period <= (cycle % 250 == 0);
      ratio_valid <= ($urandom_range(40) == 0);
      for (int unsigned d = 0; d < NumDom; d++) begin
        dom_ratio[d] <= ratio_t'($urandom);
        if ($urandom_range(300) == 0) dom_warn[d] <= ~dom_warn[d];
        if ($urandom_range(500) == 0) dom_floor[d] <= ~dom_floor[d];
        if ($urandom_range(60) == 0) dom_stretch[d] <= ~dom_stretch[d];
        if ($urandom_range(400) == 0) peak_thr[d] <= ~peak_thr[d];
        if ($urandom_range(2000) == 0) begin
          dom[d].therm_ceil <= ratio_t'($urandom);
          dom[d].therm_floor <= ratio_t'($urandom_range(25));
        end
      end

      // Disable now and then, and change the table only while inactive
      if (off_left != 0) begin
        off_left--;
        glob.dvfs_en <= (off_left == 0);
        if (!glob.dvfs_en && !active && $urandom_range(20) == 0) begin
          vf_min <= new_table();
          glob.vf_guard <= vcode_t'($urandom_range(6));
        end
      end else if ($urandom_range(3000) == 0) begin
        off_left = $urandom_range(60);
        glob.dvfs_en <= 1'b0;
      end else begin
        glob.dvfs_en <= 1'b1;
      end

      // Reset the block now and then, with the enable low as its register resets too
      if ($urandom_range(40000) == 0) begin
        rst_n <= 1'b0;
        glob.dvfs_en <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        $display("[%0t] block reset", $time);
      end

      if (cycle % 50000 == 49999) begin
        $display("[%0t] %0d cycles, clock raises %0d, lowers %0d, voltage steps %0d", $time,
                 cycle + 1, raises, lowers, volts);
      end
    end

    $display("voltage raises before a table switch %0d", switch_raises);
    $display("answered in the first cycle: %0d ack and %0d lock rises, %0d ack and %0d lock falls",
             first_acks, first_locks, first_ack_falls, first_lock_falls);
    if (raises < 100 || lowers < 100 || volts < 200 || switch_raises < 10) begin
      $display("too few handshakes: raises %0d, lowers %0d, voltage steps %0d, before a switch %0d",
               raises, lowers, volts, switch_raises);
      $display("TEST FAILED");
      $fatal(1);
    end
    if (first_acks < 100 || first_locks < 100 || first_ack_falls < 100 || first_lock_falls < 100) begin
      $display("too few acknowledges raised or lowered in the first cycle");
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
