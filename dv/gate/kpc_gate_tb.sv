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
  localparam int CoreInW = TapCount + 1 + EventCount * DeltaW;
  localparam int CoreOutW = 6;
  localparam int VrReqW = 9;
  localparam int CgReqW = 7;
  localparam int TempW = 12;
  localparam int PwrW = 24;
  localparam int CurW = 16;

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
  localparam logic [15:0] RegDomBase = 16'h0200;
  localparam logic [15:0] DomDroopThr = 16'h0008;
  localparam logic [15:0] RegBaseline = 16'h0A00;
  localparam logic [31:0] IdValue = 32'h4B50_4301;
  localparam logic [3:0] RequesterMgmt = 4'd8;
  localparam logic [1:0] RespOkay = 2'b00;

  // Test settings
  localparam int BaselineEntries = 16;
  localparam int Baseline = 16;
  localparam int ThrLevel1 = 20;
  localparam int ThrLevel2 = 14;
  localparam int ThrLevel3 = 8;
  localparam int Hyst = 3;
  localparam logic [31:0] DroopThrValue = {8'(Hyst), 8'(ThrLevel3), 8'(ThrLevel2), 8'(ThrLevel1)};
  localparam logic [31:0] DroopDispValue = 32'h0000_37BF;
  localparam int PropCeilReset = 1;
  localparam int DispFull = 15;
  localparam int DroopCount = 20;  // below Baseline + ThrLevel3
  localparam int HoldTimeReset = 64;
  localparam int StretchBound = 3;
  localparam int DispatchBound = 4;
  localparam int ResetCycles = 10;
  localparam int SettleCycles = 200;
  localparam int TimeoutCycles = 100;
  parameter int ProgressCycles = 1000;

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
      .irq_o           (irq)
  );

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  int cycle;
  int errors;
  int x_cycles;
  bit checking_x;
  bit smoke;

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
  logic [NumCores*CoreOutW+2*NumDomains+5:0] control;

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
    irq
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

  // Droop step on core 0 after programming the thresholds
  task automatic run_droop_step();
    int stretch_edge = -1;
    int dispatch_edge = -1;
    int release_limit;

    $display("gate: programming the droop path of domain 0");
    axi_write(RegIdleThr, 32'd0);
    axi_write(RegRampInterval, 32'd0);
    axi_write(RegStaggerInterval, 32'd0);
    axi_write(RegDroopDisp, DroopDispValue);
    axi_write(RegDomBase + DomDroopThr, DroopThrValue);
    for (int i = 0; i < BaselineEntries; i++) axi_write(RegBaseline + 16'(4 * i), Baseline);
    axi_write(RegCtrl, 32'h0000_0001);
    check_read(RegDomBase + DomDroopThr, DroopThrValue);
    check_read(RegDroopDisp, DroopDispValue);

    // Keep the reset action, stretch, because a new action waits for the first
    // period boundary at cycle 39,999, hours away at this simulation speed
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

    // Release paces down one level per hold time
    set_count(0, TapCount);
    release_limit = 3 * HoldTimeReset + 2 * DispatchBound;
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

  initial begin
    logic [31:0] id;
    smoke = $test$plusargs("smoke");
    errors = 0;
    x_cycles = 0;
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

    $display("gate: reset for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    checking_x = 1;
    cycle = 0;
    $display("gate: reset released, checking control outputs every cycle");

    if (smoke) begin
      $display("gate: reading the identification register");
      axi_read(RegId, id);
      if (id !== IdValue) fail($sformatf("ID 0x%08h, expected 0x%08h", id, IdValue));
      else $display("gate: ID 0x%08h as expected", id);
      run_droop_step();
    end else begin
      repeat (SettleCycles) @(posedge clk);
    end
    @(negedge clk);

    if (x_cycles != 0)
      fail($sformatf("control outputs unknown in %0d cycles after reset", x_cycles));
    $display("gate: %0d cycles after reset, %0d with an unknown control output", cycle, x_cycles);
    if (errors == 0) $display("gate: PASSED (%s)", smoke ? "smoke test" : "reset from X");
    else $display("gate: FAILED with %0d errors", errors);
    $finish;
  end

endmodule
