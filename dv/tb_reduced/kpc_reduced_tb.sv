// Layout top testbench

// Counts and register values mix 32- and 64-bit integers throughout
/* verilator lint_off WIDTHEXPAND */
module kpc_reduced_tb;
  import kpc_pkg::*;

  // Configuration of kpc_top_pnr
  localparam int unsigned NumCores = 2;
  localparam int unsigned NumDomains = 1;
  localparam int unsigned NumSensors = 2;

  localparam int unsigned HalfPeriodPs = 1250;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned AxiTimeout = 200;
  localparam temp_t CoolCode = 12'h300;

  `include "kpc_regs.svh"

  localparam int unsigned IrqTimeoutBit = 9;
  localparam int unsigned FlagsTimeoutBit = 2;

  function automatic logic [31:0] bit_mask(int unsigned index);
    return 32'(1) << index;
  endfunction

  function automatic logic [15:0] core_addr(logic [15:0] base, int unsigned core);
    return 16'(base + 4 * core);
  endfunction

  // Reset V/F table and the sequencer's need(r) with VF_GUARD 2
  function automatic int unsigned vf_min(int unsigned ratio);
    return int'(vf_reset(ratio));
  endfunction

  function automatic int unsigned vf_need(int unsigned ratio);
    return (vf_min(ratio) + 2 > 255) ? 255 : vf_min(ratio) + 2;
  endfunction

  // Pins
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  core_in_t      [  NumCores-1:0] core_in;
  core_out_t     [  NumCores-1:0] core_out;
  vr_req_t       [NumDomains-1:0] vr_req;
  vr_rsp_t       [NumDomains-1:0] vr_rsp;
  cg_req_t       [NumDomains-1:0] cg_req;
  cg_rsp_t       [NumDomains-1:0] cg_rsp;
  temp_t         [NumSensors-1:0] sensor;
  logic                           prochot_n;
  pwr_t                           plat_pwr_limit;
  cur_t                           plat_cur_limit;
  axi_lite_req_t                  axi_req;
  axi_lite_rsp_t                  axi_rsp;
  logic                           irq;
  d2d_tx_req_t                    d2d_tx_req;
  d2d_tx_rsp_t                    d2d_tx_rsp;
  d2d_rx_t                        d2d_rx;

  // Clock at 400 MHz
  always #(HalfPeriodPs) clk = ~clk;

  kpc_top_pnr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_i          (core_in),
      .core_o          (core_out),
      .vr_req_o        (vr_req),
      .vr_rsp_i        (vr_rsp),
      .cg_req_o        (cg_req),
      .cg_rsp_i        (cg_rsp),
      .sensor_i        (sensor),
      .prochot_ni      (prochot_n),
      .plat_pwr_limit_i(plat_pwr_limit),
      .plat_cur_limit_i(plat_cur_limit),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .irq_o           (irq),
      .d2d_tx_req_o    (d2d_tx_req),
      .d2d_tx_rsp_i    (d2d_tx_rsp),
      .d2d_rx_i        (d2d_rx)
  );

  // Standalone die: the link stays down and the sideband takes every message
  assign d2d_tx_rsp = '{ready: 1'b1};
  assign d2d_rx     = '{link_up: 1'b0, valid: 1'b0, msg: '0};

  // Cycle count
  //
  // The bench drives and samples at the falling edge, so a value seen there
  // is the value of the cycle that the next rising edge closes. Cycle 0 is
  // the first cycle after the synchronized reset is released, the cycle
  // before AWREADY first rises.
  longint tick = 0;
  longint origin = 0;
  bit origin_known = 1'b0;

  always @(posedge clk) tick <= tick + 1;

  function automatic longint now();
    return origin_known ? tick - origin : -1;
  endfunction

  // Verdict
  string test_name = "";
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint max_cycles = 0;
  bit verdict_given = 1'b0;

  function automatic void note(string msg);
    $display("[%0d] %s", now(), msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%0d] FAIL %s", now(), msg);
    end
  endfunction

  function automatic void check_value(string what, longint unsigned expected, longint unsigned seen);
    check(expected == seen, $sformatf("%s: expected 0x%0h (%0d), seen 0x%0h (%0d)", what, expected,
                                      expected, seen, seen));
  endfunction

  function automatic void finish_test(string why);
    verdict_given = 1'b1;
    if (why == "" && errors == 0) begin
      $display("%s: TEST PASSED, %0d checks, %0d cycles", test_name, checks, now());
      $finish;
    end else begin
      $display("%s: TEST FAILED, %0d of %0d checks failed, cycle %0d%s", test_name, errors, checks, now(),
               why == "" ? "" : {", ", why});
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  // Watchdog
  always @(negedge clk) begin
    if (origin_known && now() >= max_cycles && !verdict_given)
      finish_test($sformatf("watchdog of %0d cycles reached", max_cycles));
  end

  // Timebase model
  //
  // A segment starts with a timebase load, so a load is the only point at
  // which the window and period lengths change. The tests add a segment for
  // every load they expect, before its strobe.
  typedef struct {
    longint      start;
    int unsigned window;
    int unsigned period;
  } timebase_t;

  timebase_t timebase[$];

  function automatic timebase_t timebase_at(longint cycle);
    timebase_t seg = timebase[0];
    foreach (timebase[i]) if (timebase[i].start <= cycle) seg = timebase[i];
    return seg;
  endfunction

  function automatic int unsigned window_position(longint cycle);
    timebase_t seg = timebase_at(cycle);
    return int'((cycle - seg.start) % seg.window);
  endfunction

  function automatic bit is_window_strobe(longint cycle);
    return window_position(cycle) == timebase_at(cycle).window - 1;
  endfunction

  // First period strobe at or after a cycle, within the segment of that cycle
  function automatic longint next_period_strobe(longint cycle);
    timebase_t seg = timebase_at(cycle);
    longint length = longint'(seg.window) * seg.period;
    return seg.start + ((cycle - seg.start) / length + 1) * length - 1;
  endfunction

  function automatic void expect_timebase_load(longint strobe, int unsigned window, int unsigned period);
    timebase.push_back('{start: strobe + 1, window: window, period: period});
  endfunction

  // Core models: each core strobes one event delta at a chosen cycle of every window
  int unsigned core_offset[NumCores];
  int unsigned core_delta[NumCores];
  bit          core_on[NumCores];

  // Regulator and clock-generator peers, four-phase
  //
  // A delay of 0 answers in the cycle in which the peer first sees the
  // request (or its fall). The committed value is the code or ratio of the
  // last acknowledge. While a request is open the rail may be anywhere
  // between the committed and the requested code, and the clock at either
  // ratio.
  typedef enum int {
    PeerIdle,
    PeerWait,
    PeerAcked,
    PeerRelease
  } peer_state_e;

  typedef struct {
    string       name;
    int unsigned ack_delay;
    int unsigned release_delay;
    peer_state_e state;
    int unsigned count;
    bit          ack;
    int unsigned payload;
    bit          known;
    int unsigned value;
    int unsigned done;
  } peer_t;

  peer_t vr_peer[NumDomains];
  peer_t cg_peer[NumDomains];
  string hs_log[NumDomains][$];
  longint hs_cycle[NumDomains][$];
  int unsigned rail_checks = 0;

  function automatic void set_peers(int unsigned ack_delay, int unsigned release_delay);
    for (int d = 0; d < NumDomains; d++) begin
      vr_peer[d].ack_delay = ack_delay;
      vr_peer[d].release_delay = release_delay;
      cg_peer[d].ack_delay = ack_delay;
      cg_peer[d].release_delay = release_delay;
    end
  endfunction

  function automatic peer_t peer_step(peer_t peer, bit req, int unsigned payload, string tag,
                                      int unsigned domain);
    case (peer.state)
      PeerIdle: begin
        if (req) begin
          peer.payload = payload;
          peer.count = 0;
          hs_log[domain].push_back($sformatf("%s%0d", tag, payload));
          hs_cycle[domain].push_back(now());
          note($sformatf("%s: request for %0d", peer.name, payload));
          peer.state = PeerWait;
        end
      end
      PeerWait: begin
        check(req, $sformatf("%s: request for %0d fell before its acknowledge", peer.name, peer.payload));
        peer.count++;
      end
      PeerAcked: begin
        if (!req) begin
          peer.done++;
          peer.count = 0;
          peer.state = PeerRelease;
        end
      end
      default: begin
        check(!req, $sformatf("%s: request raised while the acknowledge was still high", peer.name));
        peer.count++;
      end
    endcase
    if (peer.state == PeerWait || peer.state == PeerAcked)
      check(!req || payload == peer.payload,
            $sformatf("%s: payload changed from %0d to %0d while the request was open", peer.name,
                      peer.payload, payload));
    if (peer.state == PeerWait && peer.count >= peer.ack_delay) begin
      peer.ack = 1'b1;
      peer.known = 1'b1;
      peer.value = peer.payload;
      peer.state = PeerAcked;
    end
    if (peer.state == PeerRelease && peer.count >= peer.release_delay) begin
      peer.ack = 1'b0;
      peer.state = PeerIdle;
    end
    return peer;
  endfunction

  // Lowest rail and highest clock ratio that the domain may have in this cycle
  function automatic void check_rail(int unsigned domain);
    int unsigned rail = vr_peer[domain].value;
    int unsigned ratio = cg_peer[domain].known ? cg_peer[domain].value : 63;
    if (!vr_peer[domain].known) return;
    if (vr_peer[domain].state == PeerWait && vr_peer[domain].payload < rail)
      rail = vr_peer[domain].payload;
    if (cg_peer[domain].state == PeerWait && cg_peer[domain].payload > ratio)
      ratio = cg_peer[domain].payload;
    rail_checks++;
    if (rail < vf_min(ratio))
      check(1'b0, $sformatf("domain %0d: rail code %0d below VF_MIN %0d of ratio %0d", domain, rail,
                            vf_min(ratio), ratio));
  endfunction

  // Dispatch pin monitor of core 0
  //
  // A guarded core steps its cap down at a window strobe in cycle w, the cap
  // shows in cycle w + 1 and the dispatch pin in cycle w + 2 (Budget guard,
  // Dispatch ramp limiter). With no other slow limit in force every fall of
  // the pin marks a window strobe.
  longint guard_steps[$];
  disp_t last_dispatch = DispFull;

  // Models at the falling edge
  always @(negedge clk) begin
    automatic longint cycle = now();
    for (int c = 0; c < NumCores; c++) begin
      core_in[c].evt_valid = core_on[c] && cycle >= 0 && window_position(cycle) == core_offset[c];
      core_in[c].evt_delta = '0;
      core_in[c].evt_delta[0] = delta_t'(core_delta[c]);
    end
    if (!rst_n) begin
      for (int d = 0; d < NumDomains; d++) begin
        vr_peer[d].state = PeerIdle;
        vr_peer[d].ack = 1'b0;
        cg_peer[d].state = PeerIdle;
        cg_peer[d].ack = 1'b0;
      end
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        vr_peer[d] = peer_step(vr_peer[d], vr_req[d].req, vr_req[d].code, "V", d);
        cg_peer[d] = peer_step(cg_peer[d], cg_req[d].req, cg_req[d].ratio, "F", d);
        check_rail(d);
      end
    end
    for (int d = 0; d < NumDomains; d++) begin
      vr_rsp[d].ack = vr_peer[d].ack;
      cg_rsp[d].lock = cg_peer[d].ack;
    end
    if (rst_n && core_out[0].dispatch < last_dispatch) guard_steps.push_back(cycle);
    last_dispatch = rst_n ? core_out[0].dispatch : DispFull;
  end

  // AXI4-Lite master, management requester, one transfer at a time
  //
  // The tasks start and end at a falling edge. BREADY and RREADY stay high,
  // so a response is taken in its first cycle.
  task automatic wait_cycle(longint cycle);
    while (now() < cycle) @(negedge clk);
  endtask

  task automatic axi_write(logic [15:0] addr, logic [31:0] data, output axi_resp_e resp,
                           output longint start);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    longint b_cycle;
    int unsigned waited = 0;
    axi_req.aw = '{addr: addr, prot: 3'b000, user: RequesterMgmt};
    axi_req.w = '{data: data, strb: 4'hF};
    axi_req.aw_valid = 1'b1;
    axi_req.w_valid = 1'b1;
    start = -1;
    resp = RespSlverr;

    // Address and data, cycle 0 is the later handshake
    while (!(aw_done && w_done)) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) aw_done = 1'b1;
      if (axi_req.w_valid && axi_rsp.w_ready) w_done = 1'b1;
      if (aw_done && w_done) start = now();
      @(negedge clk);
      if (aw_done) axi_req.aw_valid = 1'b0;
      if (w_done) axi_req.w_valid = 1'b0;
      if (++waited >= AxiTimeout) begin
        finish_test($sformatf("write of 0x%08h to 0x%04h not accepted", data, addr));
      end
    end

    // Response
    while (!axi_rsp.b_valid) begin
      @(negedge clk);
      if (++waited >= AxiTimeout) finish_test($sformatf("no response to the write of 0x%04h", addr));
    end
    resp = axi_rsp.b_resp;
    b_cycle = now();
    @(negedge clk);
    check(b_cycle == start + 3, $sformatf("write of 0x%04h: BVALID in cycle %0d, expected cycle 3 (%0d)",
                                          addr, b_cycle, start + 3));
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data, output axi_resp_e resp,
                          output longint start);
    longint r_cycle;
    int unsigned waited = 0;
    axi_req.ar = '{addr: addr, prot: 3'b000, user: RequesterMgmt};
    axi_req.ar_valid = 1'b1;
    start = -1;
    while (start < 0) begin
      if (axi_rsp.ar_ready) start = now();
      @(negedge clk);
      if (++waited >= AxiTimeout) finish_test($sformatf("read of 0x%04h not accepted", addr));
    end
    axi_req.ar_valid = 1'b0;
    while (!axi_rsp.r_valid) begin
      @(negedge clk);
      if (++waited >= AxiTimeout) finish_test($sformatf("no response to the read of 0x%04h", addr));
    end
    data = axi_rsp.r.data;
    resp = axi_rsp.r.resp;
    r_cycle = now();
    @(negedge clk);
    check(r_cycle == start + 2, $sformatf("read of 0x%04h: RVALID in cycle %0d, expected cycle 2 (%0d)",
                                          addr, r_cycle, start + 2));
  endtask

  // Write that must be accepted and answer OKAY, returning its cycle 0
  task automatic reg_write(logic [15:0] addr, logic [31:0] data, output longint start);
    axi_resp_e resp;
    axi_write(addr, data, resp, start);
    check(resp == RespOkay, $sformatf("write of 0x%08h to 0x%04h answered %s", data, addr, resp.name()));
  endtask

  task automatic reg_set(logic [15:0] addr, logic [31:0] data);
    longint start;
    reg_write(addr, data, start);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    axi_resp_e resp;
    longint start;
    axi_read(addr, data, resp, start);
    check(resp == RespOkay, $sformatf("read of 0x%04h answered %s", addr, resp.name()));
  endtask

  task automatic reg_expect(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check_value($sformatf("%s (0x%04h)", what, addr), expected, data);
  endtask

  // Write whose cycle 0 (both handshakes) is exactly the given cycle
  task automatic reg_write_at(longint cycle, logic [15:0] addr, logic [31:0] data);
    longint start;
    wait_cycle(cycle);
    check(axi_rsp.aw_ready && axi_rsp.w_ready,
          $sformatf("write to 0x%04h placed in cycle %0d: AWREADY or WREADY low", addr, cycle));
    reg_write(addr, data, start);
    check_value($sformatf("cycle 0 of the write to 0x%04h", addr), cycle, start);
  endtask

  // Read whose AR handshake is exactly the given cycle, so the value is sampled in the next
  task automatic reg_read_at(longint cycle, logic [15:0] addr, output logic [31:0] data);
    axi_resp_e resp;
    longint start;
    wait_cycle(cycle);
    check(axi_rsp.ar_ready, $sformatf("read of 0x%04h placed in cycle %0d: ARREADY low", addr, cycle));
    axi_read(addr, data, resp, start);
    check(resp == RespOkay, $sformatf("read of 0x%04h answered %s", addr, resp.name()));
    check_value($sformatf("AR handshake of the read of 0x%04h", addr), cycle, start);
  endtask

  // Inputs at rest
  task automatic init_inputs();
    axi_req = '0;
    axi_req.b_ready = 1'b1;
    axi_req.r_ready = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      core_in[c] = '0;
      core_in[c].droop_code = '1;
      core_on[c] = 1'b0;
      core_offset[c] = 0;
      core_delta[c] = 0;
    end
    for (int s = 0; s < NumSensors; s++) sensor[s] = CoolCode;
    prochot_n = 1'b1;
    plat_pwr_limit = '1;
    plat_cur_limit = '1;
    for (int d = 0; d < NumDomains; d++) begin
      vr_peer[d] = '{name: $sformatf("regulator %0d", d), state: PeerIdle, default: 0};
      cg_peer[d] = '{name: $sformatf("clock generator %0d", d), state: PeerIdle, default: 0};
      vr_rsp[d] = '0;
      cg_rsp[d] = '0;
    end
    timebase.delete();
    timebase.push_back('{start: 0, window: 400, period: 100});
  endtask

  // Reset, then find cycle 0 from the first cycle with AWREADY high (cycle 1)
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 10 && !axi_rsp.aw_ready; n++) @(negedge clk);
    if (!axi_rsp.aw_ready) finish_test("AWREADY still low 10 cycles after reset");
    origin = tick - 1;
    origin_known = 1'b1;
    note("reset released, cycle 0 found from AWREADY");
  endtask

  `include "kpc_reduced_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "kpc_reduced_ack_test";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200_000;
    $display("test %s, watchdog %0d cycles", test_name, max_cycles);
    init_inputs();
    reset_dut();
    case (test_name)
      "kpc_reduced_ack_test": ack_test();
      "kpc_reduced_guard_test": guard_test();
      "kpc_reduced_timebase_test": timebase_test();
      default: finish_test("unknown test");
    endcase
    finish_test("");
  end

endmodule
