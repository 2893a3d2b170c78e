// Clock generator with lock time, four-phase

class kpc_cg_model extends kpc_scoreboard;
  typedef enum int {
    CgIdle,
    CgLocking,
    CgLocked,
    CgRelease
  } cg_state_e;

  int unsigned domain;
  int unsigned lock_cycles = 40;
  int unsigned release_delay = 1;
  bit          silent = 1'b0;   // never locks

  int        ratio_now = 20;    // running ratio
  int        ratio_new = 20;    // ratio being locked
  bit        in_transition = 1'b0;
  cg_state_e state = CgIdle;
  int unsigned timer = 0;
  bit        lock = 1'b0;
  int unsigned requests = 0;
  longint unsigned req_cycle = 0;
  bit        abandoned = 1'b0;
  bit        trace = 1'b0;
  // A request dropped before its acknowledge (block reset) is finished and
  // acknowledged when set, and abandoned on the spot when clear
  bit        finish_dropped = 1'b0;
  bit        last_req = 1'b0;
  // Lock from the live pins in the first cycle of the request, and drop the
  // lock in the first cycle with the request low
  bit        same_cycle = 1'b0;
  virtual kpc_tb_if vif;

  function new(int unsigned domain);
    super.new($sformatf("cg%0d", domain));
    this.domain = domain;
  endfunction

  function void reset_link();
    state = CgIdle;
    lock = 1'b0;
    timer = 0;
    in_transition = 1'b0;
    ratio_new = ratio_now;
  endfunction

  // Switch to locking in the cycle of the request
  function void answer_in_cycle(virtual kpc_tb_if vif);
    this.vif = vif;
    same_cycle = 1'b1;
  endfunction

  // Advance one cycle with the request seen in this cycle
  function void step(longint unsigned cycle, cg_req_t req, bit rst_active);
    if (same_cycle) begin
      step_same_cycle(cycle, vif.cg_req[domain], rst_active || !vif.rst_n);
      return;
    end
    if (trace && req.req != last_req)
      info($sformatf("cycle %0d req %0b ratio %0d (running %0d, lock %0b)", cycle, req.req, req.ratio, ratio_now, lock));
    last_req = req.req;
    // A block reset may drop an open request, the generator still locks
    if (state != CgIdle && rst_active && !req.req) begin
      abandoned = 1'b1;
      if (!finish_dropped && state == CgLocking) begin
        // The generator settles on the new ratio at once when the request is dropped
        state = CgIdle;
        lock = 1'b0;
        ratio_now = ratio_new;
        in_transition = 1'b0;
      end
    end
    if (state == CgIdle) abandoned = 1'b0;
    if (state == CgLocking && !rst_active && !abandoned) begin
      checks++;
      if (!(req.req)) error($sformatf("request for ratio %0d raised in cycle %0d dropped before lock in cycle %0d",
                               ratio_new, req_cycle, cycle));
    end
    if ((state == CgLocking || state == CgLocked) && req.req && !rst_active && !abandoned) begin
      checks++;
      if (!(req.ratio == ratio_t'(ratio_new))) error($sformatf("ratio changed from %0d to %0d while the request was open", ratio_new, req.ratio));
    end
    case (state)
      CgIdle: begin
        if (req.req && !rst_active) begin
          ratio_new = req.ratio;
          in_transition = (ratio_new != ratio_now);
          requests++;
          req_cycle = cycle;
          state = CgLocking;
          timer = 0;
        end
      end
      CgLocking: begin
        if (!silent && ++timer >= lock_cycles) begin
          ratio_now = ratio_new;
          in_transition = 1'b0;
          lock = 1'b1;
          state = CgLocked;
        end
      end
      CgLocked: begin
        if (!req.req || abandoned) begin
          state = CgRelease;
          timer = 0;
        end
      end
      default: begin
        checks++;
        if (!(!req.req || rst_active)) error($sformatf("new request raised while lock was still high (cycle %0d)", cycle));
        if (++timer >= release_delay) begin
          lock = 1'b0;
          state = CgIdle;
        end
      end
    endcase
  endfunction

  // Follow the request of the present cycle, read at the falling edge. The
  // clock runs at the new ratio from the first request cycle, which locks.
  function void step_same_cycle(longint unsigned cycle, cg_req_t req, bit rst_active);
    if (trace && req.req != last_req)
      info($sformatf("cycle %0d req %0b ratio %0d (running %0d, lock %0b)", cycle, req.req, req.ratio, ratio_now, lock));
    last_req = req.req;
    if (state != CgIdle && req.req) begin
      checks++;
      if (!(req.ratio == ratio_t'(ratio_new))) error($sformatf("ratio changed from %0d to %0d while the request was open", ratio_new, req.ratio));
    end
    case (state)
      CgIdle: begin
        if (req.req && !rst_active) begin
          ratio_new = req.ratio;
          requests++;
          req_cycle = cycle;
          if (silent) begin
            in_transition = (ratio_new != ratio_now);
            state = CgLocking;
          end else begin
            ratio_now = ratio_new;
            in_transition = 1'b0;
            lock = 1'b1;
            state = CgLocked;
          end
        end
      end
      CgLocked: begin
        if (!req.req) begin
          lock = 1'b0;
          state = CgIdle;
        end
      end
      default: begin
        // Only a silent generator waits here, and only a block reset may drop its request
        if (!req.req) begin
          checks++;
          if (!rst_active) error($sformatf("request for ratio %0d raised in cycle %0d dropped before lock in cycle %0d",
                                           ratio_new, req_cycle, cycle));
          state = CgIdle;
          ratio_now = ratio_new;
          in_transition = 1'b0;
        end
      end
    endcase
  endfunction
endclass
