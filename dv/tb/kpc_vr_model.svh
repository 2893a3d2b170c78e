// Regulator controller with slew, four-phase

class kpc_vr_model extends kpc_scoreboard;
  typedef enum int {
    VrIdle,
    VrRamp,
    VrAckDelay,
    VrAcked,
    VrRelease
  } vr_state_e;

  int unsigned domain;
  int unsigned slew_cycles = 2;   // cycles per code step
  int unsigned ack_delay = 1;
  int unsigned release_delay = 1;
  bit          silent = 1'b0;     // never acknowledges

  int        code_now = 200;      // output code in this cycle
  int        code_target = 200;
  vr_state_e state = VrIdle;
  int unsigned timer = 0;
  bit        ack = 1'b0;
  int unsigned requests = 0;
  bit        abandoned = 1'b0;
  bit        trace = 1'b0;
  // A request dropped before its acknowledge (block reset) is finished and
  // acknowledged when set, and abandoned on the spot when clear
  bit        finish_dropped = 1'b0;
  bit        last_req = 1'b0;
  longint unsigned req_cycle = 0;
  // Answer from the live pins in the first cycle of the request, and lower
  // the ack in the first cycle with the request low
  bit        same_cycle = 1'b0;
  virtual kpc_tb_if vif;

  function new(int unsigned domain);
    super.new($sformatf("vr%0d", domain));
    this.domain = domain;
  endfunction

  // Back to power-on state, the rail keeps its level
  function void reset_link();
    state = VrIdle;
    ack = 1'b0;
    timer = 0;
    code_target = code_now;
  endfunction

  // Switch to answering in the cycle of the request
  function void answer_in_cycle(virtual kpc_tb_if vif);
    this.vif = vif;
    same_cycle = 1'b1;
  endfunction

  // Advance one cycle with the request seen in this cycle
  function void step(longint unsigned cycle, vr_req_t req, bit rst_active);
    if (same_cycle) begin
      step_same_cycle(cycle, vif.vr_req[domain], rst_active || !vif.rst_n);
      return;
    end
    if (trace && req.req != last_req)
      info($sformatf("cycle %0d req %0b code %0d (rail %0d, ack %0b)", cycle, req.req, req.code, code_now, ack));
    last_req = req.req;
    // A block reset may drop an open request, the rail still completes it
    if (state != VrIdle && rst_active && !req.req) begin
      abandoned = 1'b1;
      if (!finish_dropped && state != VrAcked && state != VrRelease) begin
        state = VrIdle;
        ack = 1'b0;
        code_target = code_now;
      end
    end
    if (state == VrIdle) abandoned = 1'b0;
    if ((state == VrRamp || state == VrAckDelay) && !rst_active && !abandoned) begin
      checks++;
      if (!(req.req)) error($sformatf("request for code %0d raised in cycle %0d dropped before ack in cycle %0d (rail at %0d)",
                               code_target, req_cycle, cycle, code_now));
    end
    if (state != VrIdle && state != VrRelease && req.req && !rst_active && !abandoned) begin
      checks++;
      if (!(req.code == vcode_t'(code_target))) error($sformatf("code changed from %0d to %0d while the request was open", code_target, req.code));
    end
    case (state)
      VrIdle: begin
        if (req.req && !rst_active) begin
          code_target = req.code;
          requests++;
          req_cycle = cycle;
          state = VrRamp;
          timer = 0;
        end
      end
      VrRamp: begin
        if (!silent) begin
          if (code_now == code_target) begin
            state = VrAckDelay;
            timer = 0;
          end else if (++timer >= slew_cycles) begin
            timer = 0;
            code_now += (code_target > code_now) ? 1 : -1;
          end
        end
      end
      VrAckDelay: begin
        if (++timer >= ack_delay) begin
          ack = 1'b1;
          state = VrAcked;
        end
      end
      VrAcked: begin
        if (!req.req || abandoned) begin
          state = VrRelease;
          timer = 0;
        end
      end
      default: begin
        checks++;
        if (!(!req.req || rst_active)) error($sformatf("new request raised while ack was still high (cycle %0d)", cycle));
        if (++timer >= release_delay) begin
          ack = 1'b0;
          state = VrIdle;
        end
      end
    endcase
  endfunction

  // Follow the request of the present cycle, read at the falling edge. The
  // rail takes the code at once, so the ack rises in the first request cycle.
  function void step_same_cycle(longint unsigned cycle, vr_req_t req, bit rst_active);
    if (trace && req.req != last_req)
      info($sformatf("cycle %0d req %0b code %0d (rail %0d, ack %0b)", cycle, req.req, req.code, code_now, ack));
    last_req = req.req;
    if (state != VrIdle && req.req) begin
      checks++;
      if (!(req.code == vcode_t'(code_target))) error($sformatf("code changed from %0d to %0d while the request was open", code_target, req.code));
    end
    case (state)
      VrIdle: begin
        if (req.req && !rst_active) begin
          code_target = req.code;
          requests++;
          req_cycle = cycle;
          state = VrRamp;
          if (!silent) begin
            code_now = code_target;
            ack = 1'b1;
            state = VrAcked;
          end
        end
      end
      VrAcked: begin
        if (!req.req) begin
          ack = 1'b0;
          state = VrIdle;
        end
      end
      default: begin
        // Only a silent regulator waits here, and only a block reset may drop its request
        if (!req.req) begin
          checks++;
          if (!rst_active) error($sformatf("request for code %0d raised in cycle %0d dropped before ack in cycle %0d",
                                           code_target, req_cycle, cycle));
          state = VrIdle;
          code_target = code_now;
        end
      end
    endcase
  endfunction

  function real volts();
    return 0.005 * real'(code_now);
  endfunction
endclass
