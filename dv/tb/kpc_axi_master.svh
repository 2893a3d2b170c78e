// AXI4-Lite master with requester ID

typedef enum int {
  AxiOkay,
  AxiSlverr,
  AxiBadResp,
  AxiTimeout,
  AxiAborted
} axi_status_e;

// One completed AXI access as seen by observers
typedef struct {
  bit              write;
  logic [15:0]     addr;
  logic [31:0]     data;
  logic [3:0]      strb;
  logic [3:0]      user;
  axi_status_e     status;
  longint unsigned hs_cycle;    // cycle of the handshake completing the request
  longint unsigned resp_cycle;  // first cycle with the response valid
  longint unsigned done_cycle;  // cycle of the response handshake
} axi_access_t;

// Observer of completed accesses
class kpc_axi_observer extends kpc_scoreboard;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void access_done(axi_access_t acc);
  endfunction
endclass

class kpc_axi_master extends kpc_scoreboard;
  virtual kpc_tb_if vif;

  // Random timing knobs
  int unsigned valid_delay_max = 3;
  int unsigned ready_low_pct = 30;
  int          write_order = -1;  // 0 AW first, 1 W first, 2 together, -1 random
  int unsigned timeout_cycles = 4000;

  kpc_axi_observer observers[$];
  semaphore wr_sem;
  semaphore rd_sem;
  axi_access_t last_write;
  axi_access_t last_read;
  bit          trace = 1'b0;
  int unsigned epoch = 0;   // block resets so far; a transfer never spans one

  function new(virtual kpc_tb_if vif);
    super.new("axi");
    this.vif = vif;
    wr_sem = new(1);
    rd_sem = new(1);
    trace = $test$plusargs("TRACE_AXI");
  endfunction

  function string status_name(axi_status_e s);
    case (s)
      AxiOkay: return "OKAY";
      AxiSlverr: return "SLVERR";
      AxiBadResp: return "BADRESP";
      AxiTimeout: return "TIMEOUT";
      default: return "ABORTED";
    endcase
  endfunction

  // Drive every request signal idle (also used in reset)
  function void bus_idle();
    vif.axi_req.aw_valid = 1'b0;
    vif.axi_req.w_valid  = 1'b0;
    vif.axi_req.ar_valid = 1'b0;
    vif.axi_req.b_ready  = 1'b0;
    vif.axi_req.r_ready  = 1'b0;
    vif.axi_req.aw       = axi_ax_t'($urandom);
    vif.axi_req.w        = axi_w_t'({$urandom, $urandom});
    vif.axi_req.ar       = axi_ax_t'($urandom);
  endfunction

  task automatic idle_delay();
    int unsigned n = $urandom_range(0, valid_delay_max);
    repeat (n) @(negedge vif.clk);
  endtask

  // Address write channel
  task automatic send_aw(axi_ax_t ax, int unsigned ep, output axi_status_e st, output longint unsigned hs);
    int unsigned n = 0;
    st = AxiOkay;
    hs = 0;
    @(negedge vif.clk);
    idle_delay();
    if (!vif.rst_n || epoch != ep) begin
      st = AxiAborted;
      return;
    end
    vif.axi_req.aw = ax;
    vif.axi_req.aw_valid = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      if (vif.axi_rsp.aw_ready) begin
        hs = vif.cycle;
        break;
      end
      if (++n >= timeout_cycles) begin
        st = AxiTimeout;
        break;
      end
    end
    if (st == AxiAborted) vif.axi_req.aw_valid = 1'b0;
    @(negedge vif.clk);
    vif.axi_req.aw_valid = 1'b0;
    vif.axi_req.aw = axi_ax_t'($urandom);
  endtask

  // Write data channel
  task automatic send_w(axi_w_t w, int unsigned ep, output axi_status_e st, output longint unsigned hs);
    int unsigned n = 0;
    st = AxiOkay;
    hs = 0;
    @(negedge vif.clk);
    idle_delay();
    if (!vif.rst_n || epoch != ep) begin
      st = AxiAborted;
      return;
    end
    vif.axi_req.w = w;
    vif.axi_req.w_valid = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      if (vif.axi_rsp.w_ready) begin
        hs = vif.cycle;
        break;
      end
      if (++n >= timeout_cycles) begin
        st = AxiTimeout;
        break;
      end
    end
    if (st == AxiAborted) vif.axi_req.w_valid = 1'b0;
    @(negedge vif.clk);
    vif.axi_req.w_valid = 1'b0;
    vif.axi_req.w = axi_w_t'({$urandom, $urandom});
  endtask

  // Address read channel
  task automatic send_ar(axi_ax_t ax, int unsigned ep, output axi_status_e st, output longint unsigned hs);
    int unsigned n = 0;
    st = AxiOkay;
    hs = 0;
    @(negedge vif.clk);
    idle_delay();
    if (!vif.rst_n || epoch != ep) begin
      st = AxiAborted;
      return;
    end
    vif.axi_req.ar = ax;
    vif.axi_req.ar_valid = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      if (vif.axi_rsp.ar_ready) begin
        hs = vif.cycle;
        break;
      end
      if (++n >= timeout_cycles) begin
        st = AxiTimeout;
        break;
      end
    end
    if (st == AxiAborted) vif.axi_req.ar_valid = 1'b0;
    @(negedge vif.clk);
    vif.axi_req.ar_valid = 1'b0;
    vif.axi_req.ar = axi_ax_t'($urandom);
  endtask

  // Write response with random backpressure
  task automatic take_b(input int unsigned ep, output axi_status_e st, output longint unsigned first_valid,
                        output longint unsigned done);
    int unsigned n = 0;
    bit seen = 1'b0;
    axi_resp_e held;
    st = AxiOkay;
    first_valid = 0;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      vif.axi_req.b_ready = ($urandom_range(0, 99) >= ready_low_pct);
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      if (vif.axi_rsp.b_valid) begin
        if (!seen) begin
          seen = 1'b1;
          first_valid = vif.cycle;
          held = vif.axi_rsp.b_resp;
        end else begin
          check(vif.axi_rsp.b_resp == held, "BRESP changed while BVALID waited for BREADY");
        end
        if (vif.axi_req.b_ready) begin
          done = vif.cycle;
          case (vif.axi_rsp.b_resp)
            RespOkay: st = AxiOkay;
            RespSlverr: st = AxiSlverr;
            default: st = AxiBadResp;
          endcase
          break;
        end
      end else if (seen) begin
        error("BVALID dropped before BREADY");
      end
      if (++n >= timeout_cycles) begin
        st = AxiTimeout;
        break;
      end
    end
    @(negedge vif.clk);
    vif.axi_req.b_ready = 1'b0;
  endtask

  // Read response with random backpressure
  task automatic take_r(input int unsigned ep, output axi_status_e st, output logic [31:0] data,
                        output longint unsigned first_valid, output longint unsigned done);
    int unsigned n = 0;
    bit seen = 1'b0;
    axi_r_t held;
    st = AxiOkay;
    data = '0;
    first_valid = 0;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      vif.axi_req.r_ready = ($urandom_range(0, 99) >= ready_low_pct);
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        st = AxiAborted;
        break;
      end
      if (vif.axi_rsp.r_valid) begin
        if (!seen) begin
          seen = 1'b1;
          first_valid = vif.cycle;
          held = vif.axi_rsp.r;
        end else begin
          check(vif.axi_rsp.r == held, "R payload changed while RVALID waited for RREADY");
        end
        if (vif.axi_req.r_ready) begin
          done = vif.cycle;
          data = vif.axi_rsp.r.data;
          case (vif.axi_rsp.r.resp)
            RespOkay: st = AxiOkay;
            RespSlverr: st = AxiSlverr;
            default: st = AxiBadResp;
          endcase
          break;
        end
      end else if (seen) begin
        error("RVALID dropped before RREADY");
      end
      if (++n >= timeout_cycles) begin
        st = AxiTimeout;
        break;
      end
    end
    @(negedge vif.clk);
    vif.axi_req.r_ready = 1'b0;
  endtask

  // Write one register and wait for the response
  task automatic write(input logic [15:0] addr, input logic [31:0] data, output axi_status_e status,
                       input logic [3:0] strb = 4'hF, input logic [3:0] user = RequesterMgmt,
                       input int order = -2);
    axi_status_e st_aw, st_w;
    longint unsigned hs_aw, hs_w;
    axi_access_t acc;
    axi_ax_t ax;
    axi_w_t w;
    int mode;
    int unsigned ep;
    wr_sem.get();
    ep = epoch;
    ax.addr = addr;
    ax.prot = 3'($urandom);
    ax.user = user;
    w.data = data;
    w.strb = strb;
    mode = (order != -2) ? order : write_order;
    if (mode < 0) mode = $urandom_range(0, 2);
    hs_aw = 0;
    hs_w = 0;
    case (mode)
      0: begin
        send_aw(ax, ep, st_aw, hs_aw);
        if (st_aw == AxiOkay) send_w(w, ep, st_w, hs_w);
        else st_w = st_aw;
      end
      1: begin
        send_w(w, ep, st_w, hs_w);
        if (st_w == AxiOkay) send_aw(ax, ep, st_aw, hs_aw);
        else st_aw = st_w;
      end
      default: begin
        fork
          send_aw(ax, ep, st_aw, hs_aw);
          send_w(w, ep, st_w, hs_w);
        join
      end
    endcase
    acc.write = 1'b1;
    acc.addr = addr;
    acc.data = data;
    acc.strb = strb;
    acc.user = user;
    acc.hs_cycle = (hs_aw > hs_w) ? hs_aw : hs_w;
    acc.resp_cycle = 0;
    acc.done_cycle = 0;
    if (st_aw != AxiOkay) acc.status = st_aw;
    else if (st_w != AxiOkay) acc.status = st_w;
    else take_b(ep, acc.status, acc.resp_cycle, acc.done_cycle);
    if (trace)
      info($sformatf("write 0x%04h = 0x%08h strb %h user %0d order %0d: AW %s at %0d, W %s at %0d, B %s at %0d",
                     addr, data, strb, user, mode, status_name(st_aw), hs_aw, status_name(st_w), hs_w,
                     status_name(acc.status), acc.done_cycle));
    if (acc.status == AxiTimeout)
      error($sformatf("write 0x%04h timed out (AW %s, W %s)", addr, status_name(st_aw), status_name(st_w)));
    if (acc.status == AxiBadResp) error($sformatf("write 0x%04h returned a reserved response", addr));
    if (acc.status == AxiAborted) bus_idle_write();
    last_write = acc;
    foreach (observers[i]) observers[i].access_done(acc);
    status = acc.status;
    wr_sem.put();
  endtask

  // Read one register and wait for the response
  task automatic read(input logic [15:0] addr, output logic [31:0] data, output axi_status_e status,
                      input logic [3:0] user = RequesterMgmt);
    axi_access_t acc;
    axi_ax_t ax;
    int unsigned ep;
    rd_sem.get();
    ep = epoch;
    ax.addr = addr;
    ax.prot = 3'($urandom);
    ax.user = user;
    acc.write = 1'b0;
    acc.addr = addr;
    acc.strb = '0;
    acc.user = user;
    acc.data = '0;
    acc.resp_cycle = 0;
    acc.done_cycle = 0;
    send_ar(ax, ep, acc.status, acc.hs_cycle);
    if (acc.status == AxiOkay) take_r(ep, acc.status, acc.data, acc.resp_cycle, acc.done_cycle);
    if (trace)
      info($sformatf("read 0x%04h user %0d: AR at %0d, R %s at %0d data 0x%08h", addr, user, acc.hs_cycle,
                     status_name(acc.status), acc.done_cycle, acc.data));
    if (acc.status == AxiTimeout) error($sformatf("read 0x%04h timed out", addr));
    if (acc.status == AxiBadResp) error($sformatf("read 0x%04h returned a reserved response", addr));
    if (acc.status == AxiAborted) bus_idle_read();
    last_read = acc;
    foreach (observers[i]) observers[i].access_done(acc);
    data = acc.data;
    status = acc.status;
    rd_sem.put();
  endtask

  // Wait for the falling edge inside a chosen cycle. The caller must come
  // before that edge, otherwise the access starts late and the error says so.
  task automatic wait_negedge_of(longint unsigned cycle0, string what);
    @(negedge vif.clk);
    while (vif.cycle < cycle0) @(negedge vif.clk);
    if (vif.cycle != cycle0) error($sformatf("%s planned for cycle %0d starts late in cycle %0d", what, cycle0, vif.cycle));
  endtask

  // Write with AW and W presented together in a chosen cycle and BREADY held
  // high, so that cycle 0 of the write is that cycle whenever both readies are
  // up. The access records the handshake cycles it got.
  task automatic write_at(input longint unsigned cycle0, input logic [15:0] addr, input logic [31:0] data,
                          output axi_access_t acc, input logic [3:0] strb = 4'hF,
                          input logic [3:0] user = RequesterMgmt);
    int unsigned ep;
    int unsigned n = 0;
    bit aw_done = 1'b0, w_done = 1'b0;
    longint unsigned hs_aw = 0, hs_w = 0;
    wr_sem.get();
    ep = epoch;
    acc.write = 1'b1;
    acc.addr = addr;
    acc.data = data;
    acc.strb = strb;
    acc.user = user;
    acc.status = AxiOkay;
    acc.hs_cycle = 0;
    acc.resp_cycle = 0;
    acc.done_cycle = 0;
    wait_negedge_of(cycle0, $sformatf("write 0x%04h", addr));

    // Present both channels
    if (!vif.rst_n || epoch != ep) acc.status = AxiAborted;
    else begin
      vif.axi_req.aw.addr = addr;
      vif.axi_req.aw.prot = 3'($urandom);
      vif.axi_req.aw.user = user;
      vif.axi_req.w.data = data;
      vif.axi_req.w.strb = strb;
      vif.axi_req.aw_valid = 1'b1;
      vif.axi_req.w_valid = 1'b1;
      vif.axi_req.b_ready = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || epoch != ep) begin
          acc.status = AxiAborted;
          break;
        end
        if (!aw_done && vif.axi_rsp.aw_ready) begin
          aw_done = 1'b1;
          hs_aw = vif.cycle;
        end
        if (!w_done && vif.axi_rsp.w_ready) begin
          w_done = 1'b1;
          hs_w = vif.cycle;
        end
        @(negedge vif.clk);
        if (aw_done) vif.axi_req.aw_valid = 1'b0;
        if (w_done) vif.axi_req.w_valid = 1'b0;
        if (aw_done && w_done) break;
        if (++n >= timeout_cycles) begin
          acc.status = AxiTimeout;
          break;
        end
      end
    end
    acc.hs_cycle = (hs_aw > hs_w) ? hs_aw : hs_w;

    // Take the response in its first cycle
    n = 0;
    while (acc.status == AxiOkay) begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        acc.status = AxiAborted;
        break;
      end
      if (vif.axi_rsp.b_valid) begin
        acc.resp_cycle = vif.cycle;
        acc.done_cycle = vif.cycle;
        case (vif.axi_rsp.b_resp)
          RespOkay: acc.status = AxiOkay;
          RespSlverr: acc.status = AxiSlverr;
          default: acc.status = AxiBadResp;
        endcase
        @(negedge vif.clk);
        break;
      end
      if (++n >= timeout_cycles) acc.status = AxiTimeout;
    end
    bus_idle_write();
    if (trace)
      info($sformatf("write 0x%04h = 0x%08h strb %h user %0d planned for %0d: AW at %0d, W at %0d, B %s at %0d",
                     addr, data, strb, user, cycle0, hs_aw, hs_w, status_name(acc.status), acc.done_cycle));
    if (acc.status == AxiTimeout) error($sformatf("write 0x%04h timed out", addr));
    if (acc.status == AxiBadResp) error($sformatf("write 0x%04h returned a reserved response", addr));
    last_write = acc;
    foreach (observers[i]) observers[i].access_done(acc);
    wr_sem.put();
  endtask

  // Read with AR presented in a chosen cycle and RREADY high from the start,
  // so that the register is sampled in the cycle after the chosen one
  task automatic read_at(input longint unsigned cycle0, input logic [15:0] addr, output axi_access_t acc,
                         input logic [3:0] user = RequesterMgmt);
    int unsigned ep;
    int unsigned n = 0;
    rd_sem.get();
    ep = epoch;
    acc.write = 1'b0;
    acc.addr = addr;
    acc.data = '0;
    acc.strb = '0;
    acc.user = user;
    acc.status = AxiOkay;
    acc.hs_cycle = 0;
    acc.resp_cycle = 0;
    acc.done_cycle = 0;
    wait_negedge_of(cycle0, $sformatf("read 0x%04h", addr));

    // Present the address with the data channel ready
    if (!vif.rst_n || epoch != ep) acc.status = AxiAborted;
    else begin
      vif.axi_req.ar.addr = addr;
      vif.axi_req.ar.prot = 3'($urandom);
      vif.axi_req.ar.user = user;
      vif.axi_req.ar_valid = 1'b1;
      vif.axi_req.r_ready = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || epoch != ep) begin
          acc.status = AxiAborted;
          break;
        end
        if (vif.axi_rsp.ar_ready) begin
          acc.hs_cycle = vif.cycle;
          break;
        end
        if (++n >= timeout_cycles) begin
          acc.status = AxiTimeout;
          break;
        end
      end
      @(negedge vif.clk);
      vif.axi_req.ar_valid = 1'b0;
    end

    // Take the data in its first cycle
    n = 0;
    while (acc.status == AxiOkay) begin
      @(posedge vif.clk);
      if (!vif.rst_n || epoch != ep) begin
        acc.status = AxiAborted;
        break;
      end
      if (vif.axi_rsp.r_valid) begin
        acc.resp_cycle = vif.cycle;
        acc.done_cycle = vif.cycle;
        acc.data = vif.axi_rsp.r.data;
        case (vif.axi_rsp.r.resp)
          RespOkay: acc.status = AxiOkay;
          RespSlverr: acc.status = AxiSlverr;
          default: acc.status = AxiBadResp;
        endcase
        @(negedge vif.clk);
        break;
      end
      if (++n >= timeout_cycles) acc.status = AxiTimeout;
    end
    bus_idle_read();
    if (trace)
      info($sformatf("read 0x%04h user %0d planned for %0d: AR at %0d, R %s at %0d data 0x%08h", addr, user, cycle0,
                     acc.hs_cycle, status_name(acc.status), acc.done_cycle, acc.data));
    if (acc.status == AxiTimeout) error($sformatf("read 0x%04h timed out", addr));
    if (acc.status == AxiBadResp) error($sformatf("read 0x%04h returned a reserved response", addr));
    last_read = acc;
    foreach (observers[i]) observers[i].access_done(acc);
    rd_sem.put();
  endtask

  function void bus_idle_write();
    vif.axi_req.aw_valid = 1'b0;
    vif.axi_req.w_valid  = 1'b0;
    vif.axi_req.b_ready  = 1'b0;
  endfunction

  function void bus_idle_read();
    vif.axi_req.ar_valid = 1'b0;
    vif.axi_req.r_ready  = 1'b0;
  endfunction
endclass
