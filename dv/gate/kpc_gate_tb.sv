// Kaimai-PCC gate-level testbench

`timescale 1ns / 10ps

module kpc_gate_tb;

  // Layout configuration of kpc_top_pnr
  parameter int NumCores = 2;
  parameter int NumDomains = 1;
  parameter int CoresPerDomain = 2;
  parameter int NumSensors = 2;

  // Port layout from the interface specification
  localparam int TapCount = 63;
  localparam int EventCount = 16;
  localparam int DeltaW = 16;
  localparam int SlotW = 4;
  localparam int CoreInW = TapCount + 1 + EventCount * DeltaW + SlotW;
  localparam int CoreOutW = 6;
  localparam int VrReqW = 9;
  localparam int CgReqW = 7;
  localparam int TempW = 12;
  localparam int PwrW = 24;
  localparam int CurW = 16;
  localparam int D2dMsgW = 1 + 2 + 3 * PwrW;
  localparam int D2dTxReqW = 1 + D2dMsgW;
  localparam int D2dRxW = 2 + D2dMsgW;

  typedef struct packed {
    logic [15:0] addr;
    logic [2:0]  prot;
    logic [3:0]  user;
  } axi_ax_t;

  typedef struct packed {
    axi_ax_t     aw;
    logic        aw_valid;
    logic [31:0] w_data;
    logic [3:0]  w_strb;
    logic        w_valid;
    logic        b_ready;
    axi_ax_t     ar;
    logic        ar_valid;
    logic        r_ready;
  } axi_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    logic [31:0] r_data;
    logic [1:0]  r_resp;
    logic        r_valid;
  } axi_rsp_t;

  // Register map
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegMode = 16'h0008;
  localparam logic [15:0] RegDroopDisp = 16'h0040;
  localparam logic [15:0] RegRampInterval = 16'h0044;
  localparam logic [15:0] RegStaggerInterval = 16'h0048;
  localparam logic [15:0] RegIdleThr = 16'h0050;
  localparam logic [15:0] RegReleaseStagger = 16'h0098;
  localparam logic [15:0] RegDomBase = 16'h0200;
  localparam logic [15:0] DomDroopThr = 16'h0008;
  localparam logic [15:0] RegBaseline = 16'h0A00;
  localparam logic [31:0] IdValue = 32'h4B50_4301;
  localparam logic [3:0] RequesterMgmt = 4'd8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [31:0] ModeThrottle = 32'h0000_0110;  // throttle action, one partition

  // Test settings
  localparam int BaselineEntries = 16;
  localparam int Baseline = 16;
  localparam int ThrLevel1 = 20;
  localparam int ThrLevel2 = 14;
  localparam int ThrLevel3 = 8;
  localparam int Hyst = 3;
  localparam logic [31:0] DroopThrValue = {8'(Hyst), 8'(ThrLevel3), 8'(ThrLevel2), 8'(ThrLevel1)};
  localparam logic [31:0] DroopDispValue = 32'h0000_37BF;
  // A level 0 limit of 14 shows on every dispatch port when the throttle action starts
  localparam logic [31:0] DroopDispMarker = 32'h0000_37BE;
  localparam int PropCeilReset = 1;
  localparam int DispFull = 15;
  localparam int DroopCount = 20;  // below Baseline + ThrLevel3
  localparam int HoldTimeReset = 64;
  localparam int ReleaseStaggerReset = 64;
  localparam int ReleaseBound = HoldTimeReset + (CoresPerDomain - 1) * ReleaseStaggerReset >
      CoresPerDomain * ReleaseStaggerReset ? HoldTimeReset + (CoresPerDomain - 1) * ReleaseStaggerReset :
      CoresPerDomain * ReleaseStaggerReset;
  localparam int StretchBound = 3;
  localparam int DispatchBound = 4;
  localparam int ResetCycles = 10;
  localparam int SettleCycles = 200;
  localparam int TimeoutCycles = 100;
  localparam int DroopHoldCycles = 100;
  parameter int ProgressCycles = 1000;

  // Edges after rst_ni rises to that limit: two synchronizer edges, the period strobe in
  // cycle 39,999, two cycles to the droop unit's action register and one to the dispatch port
  localparam int SyncEdges = 2;
  localparam int FirstPeriodStrobe = 39_999;
  localparam int ActionLatency = 2;
  localparam int MarkerEdge = SyncEdges + FirstPeriodStrobe + ActionLatency + 1;
  localparam int MarkerSlack = 20;

  // Cycle watchdogs per mode
  localparam int WatchdogReset = 1_000;
  localparam int WatchdogSmoke = 5_000;
  localparam int WatchdogThrottle = MarkerEdge + 5_000;

  logic                             clk;
  logic                             rst_n;
  logic     [ NumCores*CoreInW-1:0] core_in;
  logic     [NumCores*CoreOutW-1:0] core_out;
  logic     [NumDomains*VrReqW-1:0] vr_req;
  logic     [       NumDomains-1:0] vr_ack;
  logic     [NumDomains*CgReqW-1:0] cg_req;
  logic     [       NumDomains-1:0] cg_lock;
  logic     [ NumSensors*TempW-1:0] sensor;
  logic                             prochot_n;
  logic     [             PwrW-1:0] plat_pwr_limit;
  logic     [             CurW-1:0] plat_cur_limit;
  axi_req_t                         axi_req;
  axi_rsp_t                         axi_rsp;
  logic                             irq;
  logic     [        D2dTxReqW-1:0] d2d_tx_req;
  logic                             d2d_tx_ready;
  logic     [           D2dRxW-1:0] d2d_rx;

  kpc_top_pnr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_i          (core_in),
      .core_o          (core_out),
      .vr_req_o        (vr_req),
      .vr_rsp_i        (vr_ack),
      .cg_req_o        (cg_req),
      .cg_rsp_i        (cg_lock),
      .sensor_i        (sensor),
      .prochot_ni      (prochot_n),
      .plat_pwr_limit_i(plat_pwr_limit),
      .plat_cur_limit_i(plat_cur_limit),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .irq_o           (irq),
      .d2d_tx_req_o    (d2d_tx_req),
      .d2d_tx_rsp_i    (d2d_tx_ready),
      .d2d_rx_i        (d2d_rx)
  );

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  int cycle;
  int errors;
  int x_cycles;
  bit checking_x;
  bit smoke;
  bit throttle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % ProgressCycles == ProgressCycles - 1) begin
      $display("gate: cycle %0d", cycle + 1);
      $fflush();
    end
  end

  // Regulator and clock generator peers
  always @(posedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      vr_ack[d]  <= vr_req[d*VrReqW+VrReqW-1] === 1'b1;
      cg_lock[d] <= cg_req[d*CgReqW+CgReqW-1] === 1'b1;
    end
  end

  function automatic logic [1:0] stretch_of(int core);
    return core_out[core*CoreOutW+4+:2];
  endfunction

  function automatic logic [3:0] dispatch_of(int core);
    return core_out[core*CoreOutW+:4];
  endfunction

  // Control outputs, gathered for the X check
  logic [NumDomains-1:0] vr_req_bit;
  logic [NumDomains-1:0] cg_req_bit;
  logic [NumCores*CoreOutW+2*NumDomains+6:0] control;

  for (genvar d = 0; d < NumDomains; d++) begin : g_dom
    assign vr_req_bit[d] = vr_req[d*VrReqW+VrReqW-1];
    assign cg_req_bit[d] = cg_req[d*CgReqW+CgReqW-1];
  end

  assign control = {
    core_out,
    vr_req_bit,
    cg_req_bit,
    axi_rsp.aw_ready,
    axi_rsp.w_ready,
    axi_rsp.b_valid,
    axi_rsp.ar_ready,
    axi_rsp.r_valid,
    irq,
    d2d_tx_req[D2dTxReqW-1]
  };

  function automatic void report_x();
    for (int c = 0; c < NumCores; c++) begin
      if ($isunknown(core_out[c*CoreOutW+:CoreOutW])) begin
        $display("gate:   core %0d out %b", c, core_out[c*CoreOutW+:CoreOutW]);
      end
    end
    for (int d = 0; d < NumDomains; d++) begin
      if ($isunknown(vr_req[d*VrReqW+VrReqW-1]) || $isunknown(cg_req[d*CgReqW+CgReqW-1])) begin
        $display("gate:   domain %0d vr req %b cg req %b", d, vr_req[d*VrReqW+VrReqW-1],
                 cg_req[d*CgReqW+CgReqW-1]);
      end
    end
    $display("gate:   axi aw_ready %b w_ready %b b_valid %b ar_ready %b r_valid %b irq %b",
             axi_rsp.aw_ready, axi_rsp.w_ready, axi_rsp.b_valid, axi_rsp.ar_ready, axi_rsp.r_valid,
             irq);
    $display("gate:   sideband transmit valid %b", d2d_tx_req[D2dTxReqW-1]);
  endfunction

  // Fail on any unknown control output after reset
  always @(negedge clk) begin
    if (checking_x && $isunknown(control)) begin
      if (x_cycles == 0) begin
        $display("gate: ERROR control output unknown in cycle %0d: %b", cycle, control);
        report_x();
      end
      x_cycles++;
    end
  end

  // Fail on a sideband message, the link is down for the whole run
  int tx_cycles;

  always @(negedge clk) begin
    if (d2d_tx_req[D2dTxReqW-1] === 1'b1) begin
      if (tx_cycles == 0) begin
        $display("gate: ERROR sideband transmit valid in cycle %0d with the link down", cycle);
        errors++;
      end
      tx_cycles++;
    end
  end

  function automatic void fail(string msg);
    $display("gate: ERROR %s", msg);
    errors++;
  endfunction

  // AXI transfers as management
  task automatic axi_write(logic [15:0] addr, logic [31:0] data);
    int n = 0;
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    axi_req.aw <= {addr, 3'b0, RequesterMgmt};
    axi_req.aw_valid <= 1'b1;
    axi_req.w_data <= data;
    axi_req.w_strb <= 4'hF;
    axi_req.w_valid <= 1'b1;
    axi_req.b_ready <= 1'b1;
    while (!(aw_done && w_done) && n < TimeoutCycles) begin
      @(posedge clk);
      if (axi_rsp.aw_ready === 1'b1 && axi_req.aw_valid) aw_done = 1;
      if (axi_rsp.w_ready === 1'b1 && axi_req.w_valid) w_done = 1;
      @(negedge clk);
      if (aw_done) axi_req.aw_valid <= 1'b0;
      if (w_done) axi_req.w_valid <= 1'b0;
      n++;
    end
    while (axi_rsp.b_valid !== 1'b1 && n < TimeoutCycles) begin
      @(negedge clk);
      n++;
    end
    if (n >= TimeoutCycles) begin
      fail($sformatf("write to 0x%04h timed out", addr));
    end else if (axi_rsp.b_resp !== RespOkay) begin
      fail($sformatf("write to 0x%04h answered %b", addr, axi_rsp.b_resp));
    end
    @(posedge clk);
    @(negedge clk);
    axi_req.b_ready  <= 1'b0;
    axi_req.aw_valid <= 1'b0;
    axi_req.w_valid  <= 1'b0;
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data);
    int n = 0;
    @(negedge clk);
    axi_req.ar <= {addr, 3'b0, RequesterMgmt};
    axi_req.ar_valid <= 1'b1;
    axi_req.r_ready <= 1'b1;
    do begin
      @(posedge clk);
      n++;
    end while (axi_rsp.ar_ready !== 1'b1 && n < TimeoutCycles);
    @(negedge clk);
    axi_req.ar_valid <= 1'b0;
    while (axi_rsp.r_valid !== 1'b1 && n < TimeoutCycles) begin
      @(negedge clk);
      n++;
    end
    data = axi_rsp.r_data;
    if (n >= TimeoutCycles) begin
      fail($sformatf("read of 0x%04h timed out", addr));
    end else if (axi_rsp.r_resp !== RespOkay) begin
      fail($sformatf("read of 0x%04h answered %b", addr, axi_rsp.r_resp));
    end
    @(posedge clk);
    @(negedge clk);
    axi_req.r_ready <= 1'b0;
  endtask

  task automatic check_read(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    axi_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("read of 0x%04h gave 0x%08h, expected 0x%08h", addr, data, expected));
    end else begin
      $display("gate: read 0x%04h = 0x%08h as expected", addr, data);
    end
  endtask

  // Set every core's detector to a ones count
  task automatic set_count(int core, int count);
    core_in[core*CoreInW+CoreInW-TapCount+:TapCount] = TapCount'((64'd1 << count) - 1);
  endtask

  // Every core but the drooping one stays quiet
  function automatic void check_quiet(int skip_domain, string when);
    for (int c = 0; c < NumCores; c++) begin
      if (c / CoresPerDomain != skip_domain) begin
        if (stretch_of(c) !== 2'd0 || dispatch_of(c) !== 4'(DispFull)) begin
          fail($sformatf(
               "%s: core %0d stretch %0d dispatch %0d, expected 0 and %0d",
               when,
               c,
               stretch_of(
                   c
               ),
               dispatch_of(
                   c
               ),
               DispFull
               ));
        end
      end
    end
  endfunction

  // Program the droop path of domain 0
  task automatic program_droop_path(logic [31:0] droop_disp);
    $display("gate: programming the droop path of domain 0");
    axi_write(RegIdleThr, 32'd0);
    axi_write(RegRampInterval, 32'd0);
    axi_write(RegStaggerInterval, 32'd0);
    axi_write(RegDroopDisp, droop_disp);
    axi_write(RegDomBase + DomDroopThr, DroopThrValue);
    for (int i = 0; i < BaselineEntries; i++) axi_write(RegBaseline + 16'(4 * i), Baseline);
    axi_write(RegCtrl, 32'h0000_0001);
    check_read(RegDomBase + DomDroopThr, DroopThrValue);
    check_read(RegDroopDisp, droop_disp);
    check_read(RegReleaseStagger, ReleaseStaggerReset);
  endtask

  // Droop step on core 0 in the stretch action
  task automatic run_droop_step();
    int stretch_edge = -1;
    int dispatch_edge = -1;
    int release_limit;

    repeat (20) @(negedge clk);
    check_quiet(-1, "before the droop");

    // Apply the step just after an edge and count edges to each response
    $display("gate: droop step on core 0 in cycle %0d, count %0d", cycle, DroopCount);
    set_count(0, DroopCount);
    for (int edge_count = 1; edge_count <= DispatchBound + 2; edge_count++) begin
      @(posedge clk);
      #0.1;
      if (stretch_edge < 0 && stretch_of(0) === 2'd3) stretch_edge = edge_count;
      if (dispatch_edge < 0 && dispatch_of(0) !== 4'(DispFull)) dispatch_edge = edge_count;
    end
    $display("gate: stretch 3 after %0d edges, dispatch left %0d after %0d edges", stretch_edge,
             DispFull, dispatch_edge);
    if (stretch_edge < 0 || stretch_edge > StretchBound) begin
      fail($sformatf(
           "stretch not at level 3 within %0d cycles (now %0d)", StretchBound, stretch_of(0)));
    end
    if (dispatch_edge >= 0) begin
      fail($sformatf("dispatch left %0d in stretch mode (now %0d)", DispFull, dispatch_of(0)));
    end
    check_quiet(0, "during the droop");

    // The domain's other cores follow up to the propagation ceiling
    for (int c = 1; c < CoresPerDomain; c++) begin
      if (stretch_of(c) !== 2'(PropCeilReset) || dispatch_of(c) !== 4'(DispFull)) begin
        fail($sformatf(
             "core %0d stretch %0d dispatch %0d, expected %0d and %0d by propagation",
             c,
             stretch_of(
                 c
             ),
             dispatch_of(
                 c
             ),
             PropCeilReset,
             DispFull
             ));
      end
    end

    // Release paces down one level per hold time and release slot
    set_count(0, TapCount);
    release_limit = 3 * ReleaseBound + 2 * DispatchBound;
    for (int n = 0; n < release_limit; n++) @(posedge clk);
    #0.1;
    if (stretch_of(0) !== 2'd0 || dispatch_of(0) !== 4'(DispFull)) begin
      fail($sformatf(
           "core 0 stretch %0d dispatch %0d %0d cycles after the droop ended",
           stretch_of(
               0
           ),
           dispatch_of(
               0
           ),
           release_limit
           ));
    end
    check_quiet(-1, "after the release");
    if (irq !== 1'b0) fail("interrupt raised with every interrupt disabled");
  endtask

  // Slot of the domain's throttle release that carries step s of core c
  function automatic int release_slot(int c, int s);
    return c == 0 ? s + 1 : s;
  endfunction

  function automatic int release_edge(int rise, int c, int s);
    return rise + HoldTimeReset - 1 + release_slot(c, s) * ReleaseStaggerReset;
  endfunction

  // Dispatch limit of a level in a DROOP_DISP value
  function automatic logic [3:0] disp_level(logic [31:0] droop_disp, int level);
    return droop_disp[4*level+:4];
  endfunction

  // Every core at stretch 0 and the given dispatch limit
  function automatic bit all_at(logic [3:0] dispatch);
    for (int c = 0; c < NumCores; c++) begin
      if (stretch_of(c) !== 2'd0 || dispatch_of(c) !== dispatch) return 0;
    end
    return 1;
  endfunction

  function automatic void report_cores(string when);
    for (int c = 0; c < NumCores; c++) begin
      $display("gate:   %s: core %0d stretch %0d dispatch %0d", when, c, stretch_of(c),
               dispatch_of(c));
    end
  endfunction

  // Wait for the throttle action and its level 0 limit at the first period boundary
  task automatic wait_boundary();
    int change_edge = -1;
    logic [3:0] marker = disp_level(DroopDispMarker, 0);

    $display("gate: waiting for the first period boundary, level 0 limit %0d expected at edge %0d",
             marker, MarkerEdge);
    while (cycle < MarkerEdge + MarkerSlack) begin
      @(posedge clk);
      #0.1;
      if (change_edge < 0 && !all_at(4'(DispFull))) begin
        change_edge = cycle;
        if (!all_at(marker)) begin
          fail($sformatf(
               "outputs left stretch 0 and dispatch %0d in cycle %0d, not to %0d",
               DispFull,
               cycle,
               marker
               ));
          report_cores("at the change");
        end
      end
    end
    $display("gate: level 0 limit %0d first seen at edge %0d", marker, change_edge);
    if (change_edge != MarkerEdge) begin
      fail($sformatf("throttle action seen at edge %0d, expected %0d", change_edge, MarkerEdge));
    end
    if (!all_at(marker)) begin
      fail($sformatf("cores not at stretch 0 and dispatch %0d after the boundary", marker));
      report_cores("after the boundary");
    end
  endtask

  // Droop step on core 0 in the throttle action, then its paced release
  task automatic run_throttle_step(logic [31:0] droop_disp);
    int rise_edge[NumCores];
    int step_edge[NumCores][3];
    logic [3:0] level_disp[4];
    logic [3:0] expected[NumCores];
    int steps[NumCores];
    int expected_steps[NumCores];
    int hold_errors = 0;
    int release_edges;

    for (int l = 0; l < 4; l++) level_disp[l] = disp_level(droop_disp, l);
    for (int c = 0; c < NumCores; c++) begin
      rise_edge[c] = -1;
      steps[c] = 0;
    end

    // Core 0 goes to level 3, its domain to the propagation ceiling
    expected[0] = level_disp[3];
    expected_steps[0] = 3;
    for (int c = 1; c < NumCores; c++) begin
      expected[c] = c < CoresPerDomain ? level_disp[PropCeilReset] : level_disp[0];
      expected_steps[c] = c < CoresPerDomain ? PropCeilReset : 0;
    end

    @(negedge clk);
    $display("gate: throttle droop step on core 0 in cycle %0d, count %0d", cycle, DroopCount);
    set_count(0, DroopCount);
    for (int edge_count = 1; edge_count <= DispatchBound + 2; edge_count++) begin
      @(posedge clk);
      #0.1;
      for (int c = 0; c < NumCores; c++) begin
        if (stretch_of(c) !== 2'd0) begin
          fail($sformatf("core %0d stretch %0d in the throttle action", c, stretch_of(c)));
        end
        if (rise_edge[c] < 0 && dispatch_of(c) === expected[c]) begin
          rise_edge[c] = edge_count;
        end else if (rise_edge[c] < 0 && dispatch_of(c) !== level_disp[0]) begin
          fail($sformatf(
               "core %0d dispatch %0d at edge %0d, expected %0d or %0d",
               c,
               dispatch_of(
                   c
               ),
               edge_count,
               level_disp[0],
               expected[c]
               ));
        end
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      $display("gate: core %0d dispatch %0d after %0d edges", c, dispatch_of(c), rise_edge[c]);
      if (rise_edge[c] < 0 || rise_edge[c] > DispatchBound || dispatch_of(c) !== expected[c]) begin
        fail($sformatf(
             "core %0d dispatch %0d, expected %0d within %0d edges",
             c,
             dispatch_of(
                 c
             ),
             expected[c],
             DispatchBound
             ));
      end
    end

    // Limits hold while the droop lasts
    for (int n = 0; n < DroopHoldCycles; n++) begin
      @(posedge clk);
      #0.1;
      for (int c = 0; c < NumCores; c++) begin
        if (stretch_of(c) !== 2'd0 || dispatch_of(c) !== expected[c]) hold_errors++;
      end
    end
    if (hold_errors != 0) begin
      fail($sformatf("%0d core cycles off their throttle limit during a steady droop", hold_errors
           ));
    end
    $display("gate: limits held for %0d cycles of droop", DroopHoldCycles);

    // Release one level per slot, core 1 first because core 0 took the last slot of the stretch run
    @(negedge clk);
    set_count(0, TapCount);
    $display("gate: droop ends in cycle %0d", cycle);
    release_edges = 3 * ReleaseBound + 2 * DispatchBound;
    for (int edge_count = 1; edge_count <= release_edges; edge_count++) begin
      @(posedge clk);
      #0.1;
      for (int c = 0; c < NumCores; c++) begin
        if (stretch_of(c) !== 2'd0) begin
          fail($sformatf("core %0d stretch %0d in the throttle release", c, stretch_of(c)));
        end
        if (dispatch_of(c) !== expected[c]) begin
          if (steps[c] < expected_steps[c] && dispatch_of(
                  c
              ) === level_disp[expected_steps[c]-steps[c]-1]) begin
            step_edge[c][steps[c]] = edge_count;
            steps[c]++;
            expected[c] = dispatch_of(c);
          end else begin
            fail($sformatf(
                 "core %0d dispatch %0d at release edge %0d, expected %0d",
                 c,
                 dispatch_of(
                     c
                 ),
                 edge_count,
                 expected[c]
                 ));
            expected[c] = dispatch_of(c);
          end
        end
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      if (steps[c] != expected_steps[c]) begin
        fail($sformatf(
             "core %0d took %0d release steps, expected %0d", c, steps[c], expected_steps[c]));
      end
      for (int s = 0; s < steps[c]; s++) begin
        $display("gate: core %0d release step %0d to dispatch %0d at edge %0d (expected %0d)", c,
                 s + 1, level_disp[expected_steps[c]-s-1], step_edge[c][s],
                 release_edge(rise_edge[c], c, s));
        if (step_edge[c][s] != release_edge(rise_edge[c], c, s)) begin
          fail($sformatf(
               "core %0d release step %0d at edge %0d, expected %0d",
               c,
               s + 1,
               step_edge[c][s],
               release_edge(rise_edge[c], c, s)
               ));
        end
      end
    end
    if (!all_at(level_disp[0])) begin
      fail($sformatf("cores not back at dispatch %0d after the release", level_disp[0]));
      report_cores("after the release");
    end
    if (irq !== 1'b0) fail("interrupt raised with every interrupt disabled");
  endtask

  function automatic void finish_run(string mode);
    if (x_cycles != 0)
      fail($sformatf("control outputs unknown in %0d cycles after reset", x_cycles));
    $display("gate: %0d cycles after reset, %0d with an unknown control output", cycle, x_cycles);
    if (errors == 0) $display("gate: PASSED (%s)", mode);
    else $display("gate: FAILED with %0d errors", errors);
    $finish;
  endfunction

  // Stop a run that overstays its mode's cycle budget
  int watchdog_cycles;
  string mode_name;

  always @(posedge clk) begin
    if (checking_x && cycle >= watchdog_cycles) begin
      fail($sformatf("watchdog, %0d cycles after reset", cycle));
      finish_run(mode_name);
    end
  end

  initial begin
    logic [31:0] id;
    smoke = $test$plusargs("smoke");
    throttle = $test$plusargs("throttle");
    mode_name = throttle ? "throttle action" : smoke ? "smoke test" : "reset from X";
    watchdog_cycles = throttle ? WatchdogThrottle : smoke ? WatchdogSmoke : WatchdogReset;
    errors = 0;
    x_cycles = 0;
    tx_cycles = 0;
    checking_x = 0;
    cycle = 0;

    // Quiet inputs, no droop, mid-range temperatures
    rst_n = 1'b0;
    core_in = '0;
    for (int c = 0; c < NumCores; c++) set_count(c, TapCount);
    sensor = {NumSensors{12'h400}};
    prochot_n = 1'b1;
    plat_pwr_limit = '1;
    plat_cur_limit = '1;
    axi_req = '0;
    // Standalone die: the sideband takes every message and the link stays down
    d2d_tx_ready = 1'b1;
    d2d_rx = '0;

    $display("gate: reset for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    checking_x = 1;
    cycle = 0;
    $display("gate: reset released, checking control outputs every cycle");

    if (smoke || throttle) begin
      $display("gate: reading the identification register");
      axi_read(RegId, id);
      if (id !== IdValue) fail($sformatf("ID 0x%08h, expected 0x%08h", id, IdValue));
      else $display("gate: ID 0x%08h as expected", id);
    end
    if (smoke) begin
      program_droop_path(DroopDispValue);
      run_droop_step();
    end else if (throttle) begin
      // A new action waits in the pending copy, so the first step still stretches
      program_droop_path(DroopDispMarker);
      axi_write(RegMode, ModeThrottle);
      check_read(RegMode, ModeThrottle);
      run_droop_step();
      wait_boundary();
      run_throttle_step(DroopDispMarker);
    end else begin
      repeat (SettleCycles) @(posedge clk);
    end
    @(negedge clk);
    finish_run(mode_name);
  end

endmodule
