// Per-domain DVFS sequencer

module kpc_dvfs_fsm
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type vr_req_t = kpc_pkg::vr_req_t,
    parameter type cg_req_t = kpc_pkg::cg_req_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       launch_en_i,
    input  logic       period_i,
    input  vf_table_t  vf_min_i,
    input  vf_table_t  vf_prog_i,
    input  logic       raise_i,
    input  vcode_t     vf_guard_i,
    input  time_t      hs_timeout_i,
    input  ratio_t     therm_ceil_i,
    input  ratio_t     therm_floor_i,
    input  logic       ratio_valid_i,
    input  ratio_t     pi_ratio_i,
    input  logic       warn_i,
    input  logic       floor_i,
    input  logic       stretch_i,
    input  logic       peak_i,
    input  logic       ack_i,
    input  logic       lock_i,
    output vr_req_t    vr_req_o,
    output cg_req_t    cg_req_o,
    output dom_state_t state_o,
    output logic       held_o,
    output logic       timeout_o,
    output logic       idle_o,
    output logic       ready_o
);

  localparam ratio_t BootRatio = ratio_t'(Cfg.BootRatio);
  localparam ratio_t TopRatio = ratio_t'(NumRatios - 1);

  typedef enum logic [1:0] {
    HsIdle,
    HsReq,
    HsRel,
    HsSettle
  } hs_e;

  typedef enum logic [1:0] {
    SyncVtop,
    SyncFboot,
    SyncSettle,
    SyncRun
  } sync_e;

  typedef time_t age_t;

  // Required code of a ratio, table minimum plus guardband
  function automatic vcode_t need_code(input vcode_t table_min, input vcode_t guard);
    logic [VcodeW:0] sum;
    sum = {1'b0, table_min} + {1'b0, guard};
    return sum[VcodeW] ? '1 : sum[VcodeW-1:0];
  endfunction

  hs_e v_hs_q;
  hs_e f_hs_q;
  sync_e sync_q;
  logic v_req_q;
  logic f_req_q;
  vcode_t v_code_q;
  ratio_t f_ratio_q;
  ratio_t ratio_q;
  vcode_t vcode_q;
  ratio_t pi_req_q;
  age_t v_age_q;
  age_t f_age_q;
  logic peak_acc_q;
  logic peak_last_q;
  logic held_q;

  ratio_t target;
  vcode_t need_locked;
  vcode_t need_target;
  vcode_t need_top;
  vcode_t raise_code;
  logic raise_low;
  age_t settle_last;
  logic v_settled;
  logic f_settled;
  logic v_open;
  logic f_open;
  logic v_free;
  logic f_free;
  logic peak_hold;
  logic rail_top_ok;
  logic raise_ok;
  logic launch_v;
  logic launch_f;
  vcode_t launch_code;
  ratio_t launch_ratio;

  // Select the target
  always_comb begin
    if (floor_i) begin
      target = therm_floor_i;
    end else if (warn_i && (therm_ceil_i < pi_req_q)) begin
      target = therm_ceil_i;
    end else begin
      target = pi_req_q;
    end
  end

  // Look up the required codes
  assign need_locked = need_code(vf_min_i[ratio_q], vf_guard_i);
  assign need_target = need_code(vf_min_i[target], vf_guard_i);
  assign need_top = need_code(vf_min_i[TopRatio], vf_guard_i);

  // Rail the programmed table needs before it becomes active. The clock is
  // unknown in FBOOT and the rail is unknown in VTOP.
  always_comb begin
    if (sync_q == SyncFboot) begin
      raise_code = need_code(vf_prog_i[TopRatio], vf_guard_i);
    end else begin
      raise_code = need_code(vf_prog_i[ratio_q], vf_guard_i);
    end
  end
  assign raise_low = (sync_q != SyncVtop) && (vcode_q < raise_code);

  // Wait out a late acknowledge of a request dropped by reset. A peer slower
  // than the handshake timeout is already reported as a fault.
  assign settle_last = (hs_timeout_i == '0) ? '0 : hs_timeout_i - age_t'(1);
  assign v_settled = !ack_i && (v_age_q >= settle_last);
  assign f_settled = !lock_i && (f_age_q >= settle_last);

  assign v_open = (v_hs_q == HsReq) || (v_hs_q == HsRel);
  assign f_open = (f_hs_q == HsReq) || (f_hs_q == HsRel);
  assign v_free = (v_hs_q == HsIdle) && !ack_i;
  assign f_free = (f_hs_q == HsIdle) && !lock_i;
  assign peak_hold = peak_i || peak_acc_q || peak_last_q;
  assign rail_top_ok = vcode_q >= need_top;
  assign raise_ok = (target > ratio_q) && !peak_hold;

  // Decide the next launch
  always_comb begin
    launch_v = 1'b0;
    launch_f = 1'b0;
    launch_code = need_locked;
    launch_ratio = target;

    if (launch_en_i) begin
      // Lower the clock to the floor beside an open voltage handshake, so a
      // silent regulator cannot hold the domain up. The rail already covers
      // the running ratio and the table is monotonic.
      if (floor_i && f_free && ((sync_q == SyncFboot && rail_top_ok && !(raise_i && raise_low)) ||
          (sync_q inside {SyncSettle, SyncRun} && therm_floor_i < ratio_q))) begin
        launch_f = 1'b1;
        launch_ratio = therm_floor_i;
      end else if (v_free && f_free && raise_i) begin
        // Only raise the rail until the programmed table becomes active
        if (raise_low) begin
          launch_v = 1'b1;
          launch_code = raise_code;
        end
      end else if (v_free && f_free) begin
        case (sync_q)
          SyncVtop: begin
            launch_v = 1'b1;
            launch_code = need_top;
          end
          SyncFboot: begin
            // Raise the rail again if the table rose while disabled, because
            // the clock may still run at any ratio
            if (!rail_top_ok) begin
              launch_v = 1'b1;
              launch_code = need_top;
            end else begin
              launch_f = 1'b1;
              launch_ratio = BootRatio;
            end
          end
          SyncSettle: begin
            launch_v = 1'b1;
            launch_code = need_locked;
          end
          SyncRun: begin
            // Repair a rail left below a table raised while disabled
            if (vcode_q < need_locked) begin
              launch_v = 1'b1;
              launch_code = need_locked;
            end else if (raise_ok && vcode_q < need_target) begin
              launch_v = 1'b1;
              launch_code = need_target;
            end else if (raise_ok && !stretch_i) begin
              launch_f = 1'b1;
              launch_ratio = target;
            end else if (target < ratio_q) begin
              launch_f = 1'b1;
              launch_ratio = target;
            end else if (target == ratio_q && vcode_q > need_locked) begin
              launch_v = 1'b1;
              launch_code = need_locked;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Run the voltage channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_hs_q   <= HsSettle;
      v_req_q  <= 1'b0;
      v_code_q <= '0;
      vcode_q  <= '1;
    end else begin
      case (v_hs_q)
        HsSettle: begin
          if (v_settled) begin
            v_hs_q <= HsIdle;
          end
        end
        HsIdle: begin
          if (launch_v) begin
            v_hs_q   <= HsReq;
            v_req_q  <= 1'b1;
            v_code_q <= launch_code;
          end
        end
        HsReq: begin
          if (ack_i) begin
            v_hs_q  <= HsRel;
            v_req_q <= 1'b0;
            vcode_q <= v_code_q;
          end
        end
        HsRel: begin
          if (!ack_i) begin
            v_hs_q <= HsIdle;
          end
        end
        default: begin
          v_hs_q <= HsIdle;
        end
      endcase
    end
  end

  // Run the clock channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_hs_q <= HsSettle;
      f_req_q <= 1'b0;
      f_ratio_q <= BootRatio;
      ratio_q <= BootRatio;
    end else begin
      case (f_hs_q)
        HsSettle: begin
          if (f_settled) begin
            f_hs_q <= HsIdle;
          end
        end
        HsIdle: begin
          if (launch_f) begin
            f_hs_q <= HsReq;
            f_req_q <= 1'b1;
            f_ratio_q <= launch_ratio;
          end
        end
        HsReq: begin
          if (lock_i) begin
            f_hs_q  <= HsRel;
            f_req_q <= 1'b0;
            ratio_q <= f_ratio_q;
          end
        end
        HsRel: begin
          if (!lock_i) begin
            f_hs_q <= HsIdle;
          end
        end
        default: begin
          f_hs_q <= HsIdle;
        end
      endcase
    end
  end

  // Advance the resynchronization on each completed step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= SyncVtop;
    end else begin
      case (sync_q)
        SyncVtop: begin
          if (v_hs_q == HsReq && ack_i) begin
            sync_q <= SyncFboot;
          end
        end
        SyncFboot: begin
          if (f_hs_q == HsReq && lock_i) begin
            sync_q <= SyncSettle;
          end
        end
        SyncSettle: begin
          if (v_hs_q == HsReq && ack_i) begin
            sync_q <= SyncRun;
          end
        end
        SyncRun: ;
        default: ;
      endcase
    end
  end

  // Sample the PI request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_req_q <= BootRatio;
    end else if (ratio_valid_i) begin
      pi_req_q <= pi_ratio_i;
    end
  end

  // Track the peak throttle over this and the last period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_acc_q  <= 1'b0;
      peak_last_q <= 1'b0;
    end else if (period_i) begin
      peak_acc_q  <= 1'b0;
      peak_last_q <= peak_acc_q || peak_i;
    end else if (peak_i) begin
      peak_acc_q <= 1'b1;
    end
  end

  // Count handshake age, or quiet acknowledge cycles while settling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_age_q <= '0;
      f_age_q <= '0;
    end else begin
      if ((v_hs_q == HsIdle) || (v_hs_q == HsSettle && ack_i)) begin
        v_age_q <= '0;
      end else if (v_age_q != '1) begin
        v_age_q <= v_age_q + age_t'(1);
      end
      if ((f_hs_q == HsIdle) || (f_hs_q == HsSettle && lock_i)) begin
        f_age_q <= '0;
      end else if (f_age_q != '1) begin
        f_age_q <= f_age_q + age_t'(1);
      end
    end
  end

  // Flag a target held below the PI request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= (target < pi_req_q) || ((target > ratio_q) && (stretch_i || peak_hold));
    end
  end

  // Drive the outputs
  always_comb begin
    vr_req_o = '0;
    vr_req_o.req = v_req_q;
    vr_req_o.code = v_code_q;
    cg_req_o = '0;
    cg_req_o.req = f_req_q;
    cg_req_o.ratio = f_ratio_q;
  end

  assign state_o.ratio = ratio_q;
  assign state_o.ratio_next = f_req_q ? f_ratio_q : ratio_q;
  assign state_o.f_busy = f_req_q;
  assign state_o.vcode = vcode_q;
  assign held_o = held_q;
  assign timeout_o = (hs_timeout_i != '0) &&
      ((v_open && (v_age_q >= hs_timeout_i)) || (f_open && (f_age_q >= hs_timeout_i)));
  assign idle_o = !v_open && !f_open;
  assign ready_o = !raise_low && (v_hs_q != HsReq);

  // Assertions
`ifndef SYNTHESIS
  logic rail_ok;
  logic rail_ok_both;

  assign rail_ok = vcode_q >= vf_min_i[ratio_q];
  assign rail_ok_both = rail_ok && (!f_req_q || vcode_q >= vf_min_i[f_ratio_q]);

  a_vr_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_req_q && !ack_i |=> v_req_q)
  else $error("kpc_dvfs_fsm: voltage request dropped before ack");

  a_cg_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_req_q && !lock_i |=> f_req_q)
  else $error("kpc_dvfs_fsm: clock request dropped before lock");

  a_vr_code_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_req_q && $past(
      v_req_q
  ) |-> v_code_q == $past(
      v_code_q
  ))
  else $error("kpc_dvfs_fsm: voltage code changed during a request");

  a_cg_ratio_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_req_q && $past(
      f_req_q
  ) |-> f_ratio_q == $past(
      f_ratio_q
  ))
  else $error("kpc_dvfs_fsm: ratio changed during a request");

  // Judge the acknowledge of the launch cycle, because a peer may answer in
  // the first cycle of the request
  a_vr_no_req_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(v_req_q) |-> !$past(ack_i))
  else $error("kpc_dvfs_fsm: voltage request raised with ack still high");

  a_cg_no_req_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(f_req_q) |-> !$past(lock_i))
  else $error("kpc_dvfs_fsm: clock request raised with lock still high");

  // Voltage raise before frequency raise, frequency lowered before voltage
  a_raise_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      f_req_q
  ) && sync_q != SyncVtop && f_ratio_q > ratio_q |-> vcode_q >= vf_min_i[f_ratio_q])
  else $error("kpc_dvfs_fsm: clock raise without the voltage for it");

  a_lower_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      v_req_q
  ) && sync_q == SyncRun && v_code_q < vcode_q |-> !f_req_q && v_code_q >= vf_min_i[ratio_q])
  else $error("kpc_dvfs_fsm: voltage lowered below the locked ratio");

  // Start the first clock handshake only on a rail that covers every ratio
  a_resync_rail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      f_req_q
  ) && sync_q == SyncFboot |-> vcode_q >= vf_min_i[TopRatio])
  else $error("kpc_dvfs_fsm: clock handshake of unknown ratio below the top minimum");

  // The rail covers the locked ratio, and both ratios during a clock handshake
  a_rail_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_q == SyncRun && $past(
      sync_q == SyncRun
  ) && $stable(
      vf_min_i
  ) && $past(
      rail_ok
  ) |-> rail_ok_both)
  else $error("kpc_dvfs_fsm: rail below the minimum of the clock ratio");

  a_rail_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      f_req_q
  ) && sync_q != SyncVtop && $past(
      rail_ok
  ) |-> rail_ok_both)
  else $error("kpc_dvfs_fsm: clock handshake started below the minimum of a ratio");

  // Shadow count of quiet acknowledge cycles since reset
  age_t v_quiet_q;
  age_t f_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_quiet_q <= '0;
      f_quiet_q <= '0;
    end else begin
      v_quiet_q <= ack_i ? '0 : (v_quiet_q == '1) ? v_quiet_q : v_quiet_q + age_t'(1);
      f_quiet_q <= lock_i ? '0 : (f_quiet_q == '1) ? f_quiet_q : f_quiet_q + age_t'(1);
    end
  end

  // A channel leaves the settle only after a quiet acknowledge of the settle length
  a_vr_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (v_hs_q == HsSettle) ##1 (v_hs_q != HsSettle)
                   |-> $past(
      !ack_i && (v_quiet_q >= settle_last)
  ))
  else $error("kpc_dvfs_fsm: voltage channel left the settle early");

  a_cg_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (f_hs_q == HsSettle) ##1 (f_hs_q != HsSettle)
                   |-> $past(
      !lock_i && (f_quiet_q >= settle_last)
  ))
  else $error("kpc_dvfs_fsm: clock channel left the settle early");

  a_one_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(launch_v && launch_f))
  else $error("kpc_dvfs_fsm: two launches in one cycle");

  a_raise_only_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise_i && launch_v |-> launch_code > vcode_q && sync_q != SyncVtop)
  else $error("kpc_dvfs_fsm: rail lowered or resynchronized before the table switch");

  a_raise_no_clock_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise_i && launch_f |-> floor_i && (sync_q == SyncFboot || launch_ratio < ratio_q))
  else $error("kpc_dvfs_fsm: clock moved other than to the floor before the table switch");

  a_no_launch_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !launch_en_i |-> !launch_v && !launch_f)
  else $error("kpc_dvfs_fsm: launch while disabled");
`endif

endmodule
