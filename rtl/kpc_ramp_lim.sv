// Dispatch ramp limiter

module kpc_ramp_lim
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  glob_regs_t                      glob_i,
    input  disp_t      [  Cfg.NumCores-1:0] droop_lim_i,
    input  disp_t      [Cfg.NumDomains-1:0] pred_lim_i,
    input  logic       [Cfg.NumDomains-1:0] peak_thr_i,
    input  disp_t      [  Cfg.NumCores-1:0] guard_cap_i,
    input  logic       [  Cfg.NumCores-1:0] idle_i,
    output disp_t      [  Cfg.NumCores-1:0] dispatch_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned CPD = Cfg.CoresPerDomain;
  localparam int unsigned PosW = (CPD > 1) ? $clog2(CPD) : 1;
  localparam disp_t DispatchReset = disp_t'(Cfg.DispatchReset);
  localparam disp_t GuardFloor = disp_t'(1);

  typedef logic [PosW-1:0] pos_t;
  typedef logic [PosW:0] pos_sum_t;
  typedef logic [CPD-1:0] dom_cores_t;

  localparam pos_t LastPos = pos_t'(CPD - 1);
  localparam time_t TimeMax = '1;

  function automatic disp_t disp_min(disp_t a, disp_t b);
    return (a < b) ? a : b;
  endfunction

  // Slow target per core
  disp_t [NC-1:0] target;

  for (genvar c = 0; c < NC; c++) begin : g_target
    localparam int unsigned D = c / CPD;

    disp_t throttle_cap;
    disp_t guard_cap;
    disp_t idle_cap;
    disp_t slow_cap;

    assign throttle_cap = peak_thr_i[D] ? glob_i.throttle_level : DispFull;
    assign guard_cap    = (guard_cap_i[c] < GuardFloor) ? GuardFloor : guard_cap_i[c];
    assign idle_cap     = idle_i[c] ? glob_i.wake_level : DispFull;
    assign slow_cap     = disp_min(disp_min(throttle_cap, guard_cap), idle_cap);
    assign target[c]    = disp_min(slow_cap, pred_lim_i[D]);
  end

  // Wake requests
  logic [NC-1:0] idle_q;
  logic [NC-1:0] wake_q;
  logic [NC-1:0] wake_req;
  logic [NC-1:0] grant;
  logic [NC-1:0] blocked;

  assign wake_req = ~idle_i & (wake_q | idle_q);
  assign blocked  = wake_req & ~grant;

  // Compare counts with the interval less one, shared by every core.
  // G + 1 >= I is G >= I - 1, and an interval of 0 always passes.
  time_t stagger_last;
  time_t ramp_last;
  logic  stagger_any;

  assign stagger_any  = (glob_i.stagger_interval == '0);
  assign stagger_last = glob_i.stagger_interval - 1'b1;
  assign ramp_last    = glob_i.ramp_interval - 1'b1;

  // Grant one wake per domain per stagger interval, round robin
  time_t [ND-1:0] stagger_q;
  time_t [ND-1:0] stagger_d;
  pos_t  [ND-1:0] last_q;
  pos_t  [ND-1:0] last_d;

  for (genvar d = 0; d < ND; d++) begin : g_wake
    dom_cores_t request;
    dom_cores_t pick;
    pos_t       pick_pos;
    logic       open;

    assign request = wake_req[d*CPD+:CPD];
    assign open    = stagger_any || (stagger_q[d] >= stagger_last);

    // Take the first request after the last grant
    always_comb begin
      pos_sum_t pos;
      logic     found;
      pick     = '0;
      pick_pos = last_q[d];
      found    = 1'b0;
      for (int unsigned k = 1; k <= CPD; k++) begin
        pos = pos_sum_t'(last_q[d]) + pos_sum_t'(k);
        if (pos > pos_sum_t'(LastPos)) begin
          pos = pos - pos_sum_t'(CPD);
        end
        if (open && !found && request[pos_t'(pos)]) begin
          found             = 1'b1;
          pick[pos_t'(pos)] = 1'b1;
          pick_pos          = pos_t'(pos);
        end
      end
    end

    assign grant[d*CPD+:CPD] = pick;
    assign last_d[d] = pick_pos;

    // Restart the stagger count on a grant
    assign stagger_d[d] = (pick != '0) ? '0 :
        (stagger_q[d] != TimeMax) ? stagger_q[d] + 1'b1 : stagger_q[d];
  end

  // Ramp each core toward its slow target
  disp_t [NC-1:0] ramp_q;
  disp_t [NC-1:0] ramp_d;
  time_t [NC-1:0] step_q;
  time_t [NC-1:0] step_d;
  disp_t [NC-1:0] dispatch_d;
  disp_t [NC-1:0] dispatch_q;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      ramp_d[c] = ramp_q[c];
      step_d[c] = '0;
      if (target[c] < ramp_q[c]) begin
        ramp_d[c] = target[c];
      end else if (target[c] == ramp_q[c] || blocked[c]) begin
        ramp_d[c] = ramp_q[c];
      end else if (glob_i.ramp_interval == '0) begin
        ramp_d[c] = target[c];
      end else if (step_q[c] >= ramp_last) begin
        ramp_d[c] = ramp_q[c] + 1'b1;
      end else begin
        step_d[c] = step_q[c] + 1'b1;
      end
      dispatch_d[c] = disp_min(ramp_d[c], droop_lim_i[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q     <= '0;
      wake_q     <= '0;
      stagger_q  <= '1;
      last_q     <= '{default: pos_t'(CPD - 1)};
      ramp_q     <= '{default: DispatchReset};
      step_q     <= '0;
      dispatch_q <= '{default: DispatchReset};
    end else begin
      idle_q     <= idle_i;
      wake_q     <= blocked;
      stagger_q  <= stagger_d;
      last_q     <= last_d;
      ramp_q     <= ramp_d;
      step_q     <= step_d;
      dispatch_q <= dispatch_d;
    end
  end

  assign dispatch_o = dispatch_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NC == ND * CPD)
    else $error("kpc_ramp_lim: cores must fill the domains");
  end

  for (genvar c = 0; c < NC; c++) begin : g_assert
    a_droop_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_d[c] <= droop_lim_i[c])
    else $error("kpc_ramp_lim: core %0d dispatch above its droop limit", c);

    a_pred_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_d[c] <= pred_lim_i[c/CPD])
    else $error("kpc_ramp_lim: core %0d dispatch above its domain's prediction limit", c);

    a_step_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (glob_i.ramp_interval != '0) && (ramp_d[c] > ramp_q[c]) |->
        (ramp_d[c] == ramp_q[c] + 1'b1) &&
        ({1'b0, step_q[c]} + 1'b1 >= {1'b0, glob_i.ramp_interval}))
    else $error("kpc_ramp_lim: core %0d ramped faster than one step per interval", c);

    a_rise_to_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ramp_d[c] > ramp_q[c]) |-> (ramp_d[c] <= target[c]) && !blocked[c])
    else $error("kpc_ramp_lim: core %0d rose past its target or while blocked", c);

    a_fall_at_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (target[c] < ramp_q[c]) |-> (ramp_d[c] == target[c]))
    else $error("kpc_ramp_lim: core %0d did not take a lower target", c);
  end

  for (genvar d = 0; d < ND; d++) begin : g_assert_dom
    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[d*CPD+:CPD]))
    else $error("kpc_ramp_lim: domain %0d granted two wakes", d);

    a_stagger :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant[d*CPD+:CPD] != '0) |->
        ({1'b0, stagger_q[d]} + 1'b1 >= {1'b0, glob_i.stagger_interval}))
    else $error("kpc_ramp_lim: domain %0d wake inside the stagger interval", d);
  end
`endif

endmodule
