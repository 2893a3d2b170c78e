// Sequencer ordering proof harness

// Split the proof in tasks that each assume what the ones before them
// proved. Task order proves the handshake, state and white-box checks, task
// active the rail and code checks against the active table, and task kept
// the rail checks against an unchanged table. Tasks active and kept check one
// domain (CheckDom) and leave out the other domain's checks of their group,
// which they do not need. A check that a task leaves to a later one is
// compiled as a cover, which a prove task drops.
`ifdef KPC_FV_ORDER
`define KPC_FV_ORDER_CHECK(name, expr) name : assert (expr)
`define KPC_FV_ACTIVE_CHECK(dom, name, expr) name : cover (expr)
`define KPC_FV_KEPT_CHECK(dom, name, expr) name : cover (expr)
`elsif KPC_FV_ACTIVE
`define KPC_FV_ORDER_CHECK(name, expr) name : assume (expr)
`define KPC_FV_ACTIVE_CHECK(dom, name, expr) if (dom == CheckDom) name : assert (expr)
`define KPC_FV_KEPT_CHECK(dom, name, expr) name : cover (expr)
`elsif KPC_FV_KEPT
`define KPC_FV_ORDER_CHECK(name, expr) name : assume (expr)
`define KPC_FV_ACTIVE_CHECK(dom, name, expr) name : assume (expr)
`define KPC_FV_KEPT_CHECK(dom, name, expr) if (dom == CheckDom) name : assert (expr)
`else
`define KPC_FV_ORDER_CHECK(name, expr) name : assert (expr)
`define KPC_FV_ACTIVE_CHECK(dom, name, expr) name : assert (expr)
`define KPC_FV_KEPT_CHECK(dom, name, expr) name : assert (expr)
`endif

module kpc_dvfs_seq_fv
  import kpc_pkg::*;
#(
    parameter int unsigned NumDom   = 1,
    parameter int unsigned CheckDom = 0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   period_i,
    input logic                   dvfs_en_i,
    input vcode_t                 vf_guard_i,
    input time_t                  hs_timeout_i,
    input vf_table_t              vf_min_i,
    input ratio_t    [NumDom-1:0] therm_ceil_i,
    input ratio_t    [NumDom-1:0] therm_floor_i,
    input logic                   ratio_valid_i,
    input ratio_t    [NumDom-1:0] dom_ratio_i,
    input logic      [NumDom-1:0] dom_warn_i,
    input logic      [NumDom-1:0] dom_floor_i,
    input logic      [NumDom-1:0] dom_stretch_i,
    input logic      [NumDom-1:0] peak_thr_i,
    input logic      [NumDom-1:0] ack_i,
    input logic      [NumDom-1:0] lock_i
);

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

  tick_t                   tick;
  glob_regs_t              glob;
  dom_regs_t  [NumDom-1:0] dom;
  vr_rsp_t    [NumDom-1:0] vr_rsp;
  cg_rsp_t    [NumDom-1:0] cg_rsp;
  vr_req_t    [NumDom-1:0] vr_req;
  cg_req_t    [NumDom-1:0] cg_req;
  dom_state_t [NumDom-1:0] dom_state;
  logic       [NumDom-1:0] dom_held;
  logic       [NumDom-1:0] timeout;
  logic                    active;

  // Build the table, reduced to the ratios of the set when it is enabled
  localparam int unsigned SetSize = 5;
  localparam ratio_t [SetSize-1:0] RatioSet = '{6'd63, 6'd21, 6'd20, 6'd19, 6'd0};

  vf_table_t vf_table;

  function automatic logic in_set(input ratio_t ratio);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < SetSize; k++) begin
      if (ratio == RatioSet[k]) hit = 1'b1;
    end
    return hit;
  endfunction

  always_comb begin
`ifdef KPC_FV_RATIO_SET
    vf_table = '0;
    for (int unsigned k = 0; k < SetSize; k++) begin
      vf_table[RatioSet[k]] = vf_min_i[RatioSet[k]];
    end
`else
    vf_table = vf_min_i;
`endif
  end

  // Build the register views, unread fields at zero
  always_comb begin
    tick = '0;
    tick.period = period_i;
    glob = '0;
    glob.dvfs_en = dvfs_en_i;
    glob.vf_guard = vf_guard_i;
    glob.hs_timeout = hs_timeout_i;
    for (int unsigned d = 0; d < NumDom; d++) begin
      dom[d] = '0;
      dom[d].therm_ceil = therm_ceil_i[d];
      dom[d].therm_floor = therm_floor_i[d];
      vr_rsp[d].ack = ack_i[d];
      cg_rsp[d].lock = lock_i[d];
    end
  end

  kpc_dvfs_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick),
      .glob_i       (glob),
      .dom_i        (dom),
      .vf_min_i     (vf_table),
      .ratio_valid_i(ratio_valid_i),
      .dom_ratio_i  (dom_ratio_i),
      .dom_warn_i   (dom_warn_i),
      .dom_floor_i  (dom_floor_i),
      .dom_stretch_i(dom_stretch_i),
      .peak_thr_i   (peak_thr_i),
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

  // Track the previous cycle
  logic                   first_q = 1'b1;
  logic                   rst_n_q;
  vf_table_t              vf_min_q = '0;
  vcode_t                 vf_guard_q;
  logic                   table_kept_q;
  logic                   en_q;
  logic                   active_q;
  logic      [NumDom-1:0] ack_q;
  logic      [NumDom-1:0] lock_q;
  vr_req_t   [NumDom-1:0] vr_req_q;
  cg_req_t   [NumDom-1:0] cg_req_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    rst_n_q    <= rst_ni;
    vf_min_q   <= vf_table;
    vf_guard_q <= vf_guard_i;
    ack_q      <= ack_i;
    en_q       <= dvfs_en_i;
    active_q   <= active;
    lock_q     <= lock_i;
    vr_req_q   <= vr_req;
    cg_req_q   <= cg_req;
    if (!rst_ni) begin
      table_kept_q <= 1'b1;
    end else if (vf_table != vf_min_q) begin
      table_kept_q <= 1'b0;
    end
  end

  // Track the rail and the clock from the acknowledges alone. A reset of the
  // block forgets both, because an open handshake may still complete.
  logic   [NumDom-1:0] rail_known_q;
  vcode_t [NumDom-1:0] rail_q;
  logic   [NumDom-1:0] clock_known_q;
  ratio_t [NumDom-1:0] clock_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < NumDom; d++) begin
      if (!rst_ni) begin
        rail_known_q[d]  <= 1'b0;
        clock_known_q[d] <= 1'b0;
      end else begin
        if (vr_req[d].req && ack_i[d]) begin
          rail_known_q[d] <= 1'b1;
          rail_q[d] <= vr_req[d].code;
        end
        if (cg_req[d].req && lock_i[d]) begin
          clock_known_q[d] <= 1'b1;
          clock_q[d] <= cg_req[d].ratio;
        end
      end
    end
  end

  // Constrain reset, table, guardband and the four-phase responders
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
`ifdef KPC_FV_RATIO_SET
    for (int unsigned k = 0; k < SetSize - 1; k++) begin
      assume (vf_table[RatioSet[k]] <= vf_table[RatioSet[k+1]]);
    end
    for (int unsigned d = 0; d < NumDom; d++) begin
      assume (in_set(dom_ratio_i[d]) && in_set(therm_ceil_i[d]) && in_set(therm_floor_i[d]));
    end
`else
    for (int unsigned r = 0; r < NumRatios - 1; r++) begin
      assume (vf_table[r] <= vf_table[r+1]);
    end
`endif
    // Write the table only as the register file allows it, after a cycle
    // with the enable and the active status low
    if (!first_q && (en_q || active_q)) begin
      assume (vf_table == vf_min_q);
    end
    if (u_dut.active_q && !first_q) begin
      assume (vf_guard_i == vf_guard_q);
    end
    for (int unsigned d = 0; d < NumDom; d++) begin
      if (!first_q) begin
        if (ack_i[d] && !ack_q[d]) assume (vr_req[d].req);
        if (!ack_i[d] && ack_q[d]) assume (!vr_req[d].req);
        if (lock_i[d] && !lock_q[d]) assume (cg_req[d].req);
        if (!lock_i[d] && lock_q[d]) assume (!cg_req[d].req);
      end
    end
  end

  // Non-decreasing over the ratios the harness uses
  function automatic logic rising(input vf_table_t table_value);
    logic ok;
    ok = 1'b1;
`ifdef KPC_FV_RATIO_SET
    for (int unsigned k = 0; k < SetSize - 1; k++) begin
      if (table_value[RatioSet[k]] > table_value[RatioSet[k+1]]) ok = 1'b0;
    end
`else
    for (int unsigned r = 0; r < NumRatios - 1; r++) begin
      if (table_value[r] > table_value[r+1]) ok = 1'b0;
    end
`endif
    return ok;
  endfunction

  // Track the active table from the ports. It is all zero after reset and
  // takes the programmed table of the cycle before active_o rises.
  vf_table_t act_table;
  vf_table_t act_table_q;

  assign act_table = (active && !first_q && !active_q) ? vf_min_q : act_table_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      act_table_q <= '0;
    end else begin
      act_table_q <= act_table;
    end
  end

  // Check ordering and the handshakes per domain
  vcode_t [NumDom-1:0] rail_low;

  for (genvar d = 0; d < NumDom; d++) begin : g_check
    // Take the lowest rail possible now, an open request may be moving it
    assign rail_low[d] = (vr_req[d].req && vr_req[d].code < rail_q[d]) ? vr_req[d].code : rail_q[d];

    always_comb begin
      if (!rst_ni) begin
        `KPC_FV_ORDER_CHECK(a_no_req_in_reset, !vr_req[d].req && !cg_req[d].req);
      end

      // Keep the sequencer running while a request is open
      if (vr_req[d].req || cg_req[d].req) begin
        `KPC_FV_ORDER_CHECK(a_req_while_active, u_dut.active_q);
      end

      if (!first_q && rst_n_q && rst_ni) begin
        // Hold each request stable until its acknowledge
        if (vr_req_q[d].req && !ack_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_vr_held, vr_req[d].req && vr_req[d].code == vr_req_q[d].code);
        end
        if (cg_req_q[d].req && !lock_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_cg_held, cg_req[d].req && cg_req[d].ratio == cg_req_q[d].ratio);
        end

        // Drop after the acknowledge, raise again only after its release
        if (vr_req_q[d].req && ack_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_vr_drop, !vr_req[d].req);
        end
        if (cg_req_q[d].req && lock_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_cg_drop, !cg_req[d].req);
        end
        if (!vr_req_q[d].req && vr_req[d].req) begin
          `KPC_FV_ORDER_CHECK(a_vr_launch_free, !ack_q[d] && u_dut.active_q);
        end
        if (!cg_req_q[d].req && cg_req[d].req) begin
          `KPC_FV_ORDER_CHECK(a_cg_launch_free, !lock_q[d] && u_dut.active_q);
        end

        // Before the table switch, only raise a known rail and lower the clock
        if (!vr_req_q[d].req && vr_req[d].req && !active) begin
          `KPC_FV_ORDER_CHECK(a_switch_volt_up, rail_known_q[d] && vr_req[d].code > rail_q[d]);
        end
        if (!cg_req_q[d].req && cg_req[d].req && !active) begin
          `KPC_FV_ORDER_CHECK(a_switch_clock_down,
                              !clock_known_q[d] || cg_req[d].ratio < clock_q[d]);
        end

        // Raise the clock only onto an acknowledged rail of need plus guard
        if (!cg_req_q[d].req && cg_req[d].req && clock_known_q[d] &&
            cg_req[d].ratio > clock_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_raise_after_voltage, rail_known_q[d] && rail_low[d] >= need(
                              vf_min_q[cg_req[d].ratio], vf_guard_q));
        end
        // Start a clock of unknown ratio only on a rail above the table minimum
        if (!cg_req_q[d].req && cg_req[d].req && !clock_known_q[d]) begin
          `KPC_FV_ORDER_CHECK(a_resync_clock_on_rail,
                              rail_known_q[d] && rail_low[d] >= vf_min_q[cg_req[d].ratio]);
        end
      end

      // Request no code below the minimum of a ratio the clock may run at
      if (vr_req[d].req && clock_known_q[d]) begin
        `KPC_FV_ACTIVE_CHECK(d, a_code_locked, vr_req[d].code >= act_table[clock_q[d]]);
      end
      if (vr_req[d].req && cg_req[d].req) begin
        `KPC_FV_ACTIVE_CHECK(d, a_code_next, vr_req[d].code >= act_table[cg_req[d].ratio]);
      end

      // Keep the rail above the clock while the table has not moved
      if (rst_ni && table_kept_q && vf_table == vf_min_q && rail_known_q[d]) begin
        if (clock_known_q[d]) begin
          `KPC_FV_KEPT_CHECK(d, a_rail_locked, rail_low[d] >= vf_table[clock_q[d]]);
        end else begin
          `KPC_FV_ORDER_CHECK(a_rail_unknown_clock, rail_low[d] >= vf_table[NumRatios-1]);
        end
        if (cg_req[d].req) begin
          `KPC_FV_KEPT_CHECK(d, a_rail_next, rail_low[d] >= vf_table[cg_req[d].ratio]);
        end
      end

      // Keep the rail above the active table in every cycle, table writes included
      if (rst_ni && !first_q && rail_known_q[d]) begin
        if (clock_known_q[d]) begin
          `KPC_FV_ACTIVE_CHECK(d, a_rail_active, rail_low[d] >= act_table[clock_q[d]]);
        end else begin
          `KPC_FV_ORDER_CHECK(a_rail_active_unknown, rail_low[d] >= act_table[NumRatios-1]);
        end
        if (cg_req[d].req) begin
          `KPC_FV_ACTIVE_CHECK(d, a_rail_active_next, rail_low[d] >= act_table[cg_req[d].ratio]);
        end
      end

      // Report what the acknowledges set
      if (rst_ni && rail_known_q[d]) begin
        `KPC_FV_ORDER_CHECK(a_state_vcode, dom_state[d].vcode == rail_q[d]);
      end
      if (rst_ni && clock_known_q[d]) begin
        `KPC_FV_ORDER_CHECK(a_state_ratio, dom_state[d].ratio == clock_q[d]);
      end
      if (rst_ni) begin
        `KPC_FV_ORDER_CHECK(a_state_busy, dom_state[d].f_busy == cg_req[d].req);
        `KPC_FV_ORDER_CHECK(
            a_state_next,
            dom_state[d].ratio_next == (cg_req[d].req ? cg_req[d].ratio : dom_state[d].ratio));
      end
    end
  end

  // Reach a raise, a voltage step down and a floor beside an open voltage step
  always_comb begin
    if (!first_q && rst_n_q && rst_ni) begin
      c_raise :
      cover (!cg_req_q[0].req && cg_req[0].req && clock_known_q[0] && cg_req[0].ratio > clock_q[0]);
      c_volt_down :
      cover (!vr_req_q[0].req && vr_req[0].req && clock_known_q[0] && vr_req[0].code < rail_q[0]);
      c_floor_beside_volt : cover (!cg_req_q[0].req && cg_req[0].req && vr_req[0].req);
      c_raise_before_switch : cover (!vr_req_q[0].req && vr_req[0].req && !active);
    end
  end

  // Reach acknowledges that rise in the first request cycle and fall in the
  // first cycle with the request low
  always_comb begin
    if (!first_q && rst_n_q && rst_ni) begin
      c_ack_first_cycle : cover (!vr_req_q[0].req && vr_req[0].req && ack_i[0]);
      c_lock_first_cycle : cover (!cg_req_q[0].req && cg_req[0].req && lock_i[0]);
      c_ack_fall_first_cycle : cover (vr_req_q[0].req && ack_q[0] && !vr_req[0].req && !ack_i[0]);
      c_lock_fall_first_cycle :
      cover (cg_req_q[0].req && lock_q[0] && !cg_req[0].req && !lock_i[0]);
    end
  end

  // Relate the sequencer state to the acknowledges. These white-box invariants
  // are proved like every other assertion and make the properties above
  // inductive.
  localparam logic [1:0] HsReq = 2'd1;
  localparam logic [1:0] HsRel = 2'd2;
  localparam logic [1:0] SyncVtop = 2'd0;
  localparam logic [1:0] SyncFboot = 2'd1;
  localparam logic [1:0] SyncSettle = 2'd2;

  always_comb begin
    if (rst_ni && !first_q) begin
      `KPC_FV_ORDER_CHECK(i_act_table, u_dut.vf_act_q == act_table);
      `KPC_FV_ORDER_CHECK(i_act_rising, rising(act_table));
      if (active) begin
        `KPC_FV_ORDER_CHECK(i_act_is_prog, vf_table == act_table);
      end
    end
  end

  for (genvar d = 0; d < NumDom; d++) begin : g_inv
    logic [1:0] v_hs;
    logic [1:0] f_hs;
    logic [1:0] sync;

    assign v_hs = 2'(u_dut.g_dom[d].u_fsm.v_hs_q);
    assign f_hs = 2'(u_dut.g_dom[d].u_fsm.f_hs_q);
    assign sync = 2'(u_dut.g_dom[d].u_fsm.sync_q);

    always_comb begin
      if (rst_ni && !first_q) begin
        `KPC_FV_ORDER_CHECK(i_vr_req_phase, vr_req[d].req == (v_hs == HsReq));
        `KPC_FV_ORDER_CHECK(i_cg_req_phase, cg_req[d].req == (f_hs == HsReq));
        `KPC_FV_ORDER_CHECK(
            i_open_active,
            !(v_hs inside {HsReq, HsRel}) && !(f_hs inside {HsReq, HsRel}) || u_dut.active_q);
        `KPC_FV_ORDER_CHECK(i_rail_vtop, rail_known_q[d] == (sync != SyncVtop));
        `KPC_FV_ORDER_CHECK(i_clock_sync,
                            clock_known_q[d] == (sync != SyncVtop && sync != SyncFboot));
        if (sync == SyncVtop && vr_req[d].req) begin
          `KPC_FV_ORDER_CHECK(i_vtop_code, vr_req[d].code >= act_table[NumRatios-1]);
        end
        if (sync == SyncVtop) begin
          `KPC_FV_ORDER_CHECK(i_vtop_no_clock, !(f_hs inside {HsReq, HsRel}));
        end
        if (sync == SyncFboot && vr_req[d].req) begin
          `KPC_FV_ORDER_CHECK(i_fboot_volt_top, vr_req[d].code >= act_table[NumRatios-1]);
        end
        if (u_dut.raise_q && cg_req[d].req && clock_known_q[d]) begin
          `KPC_FV_ORDER_CHECK(i_raise_clock_down, cg_req[d].ratio < clock_q[d]);
        end
        if (u_dut.raise_q && vr_req[d].req) begin
          `KPC_FV_ORDER_CHECK(i_raise_volt_up, rail_known_q[d] && vr_req[d].code > rail_q[d]);
        end
      end
    end
  end

endmodule
