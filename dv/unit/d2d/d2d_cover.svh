// Exchange cover points

typedef enum int {
  // Roles
  CovRoleStandalone,
  CovRolePrimary,
  CovRoleSecondary,

  // Messages at the pins
  CovMsgGrant,
  CovMsgReport,
  CovMsgLost,
  CovMsgFlushed,
  CovMsgIgnoredStandalone,
  CovMsgWrongKind,
  CovMsgAfterReset,

  // Report causes on the secondary
  CovCausePublish,
  CovCauseCutPublish,
  CovCauseBoundaryUncapped,
  CovCauseGrant,
  CovCauseLinkUp,
  CovCauseRole,
  CovCauseCapEnable,
  CovCauseCapDisable,
  CovReportUnbounded,
  CovReportFlushed,

  // Reports at the primary
  CovRxFirst,
  CovRxAck,
  CovRxNoAck,
  CovRxTagOtherHolding,
  CovRxNoGrant,
  CovRxWithResend,

  // Grants and raises of the primary
  CovGrantNew,
  CovGrantSupersede,
  CovGrantBelowR,
  CovGrantAtR,
  CovGrantAfterRaise,
  CovGrantAtPublish,
  CovGrantTagHeld,
  CovRaise,
  CovRaiseOutstanding,
  CovRaiseWaits,
  CovResend,
  CovSilent,

  // Grants at the secondary
  CovTakeRepeated,
  CovTakeBelowLimit,
  CovTakeAboveLimit,
  CovTakeAtBoundary,
  CovTakeAtPublish,

  // Cuts
  CovCut,
  CovCutAtPublish,
  CovCutLinkDown,
  CovCutDeferred,
  CovCutCancelled,

  // Cuts of the primary
  CovPriCut,
  CovPriCutDropped,
  CovPriCutRoom,
  CovPriCutFallBack,

  // Link-down by phase
  CovDownIdle,
  CovDownOutstanding,
  CovDownRaise,
  CovDownCut,
  CovDownTransfer,

  // Boundaries, windows and resets
  CovPrimaryBoundary,
  CovPrimaryAtZero,
  CovFallInAlloc,
  CovFallInCut,
  CovFallRaise,
  CovUncapInAlloc,
  CovSafetyUnbounded,
  CovOversub,
  CovWeightWrite,
  CovResetPrimary,
  CovResetSecondary
} d2d_cov_e;

class d2d_cover;
  longint unsigned counts[d2d_cov_e];
  longint unsigned role_counts[3][2];

  covergroup cg_d2d_role with function sample(d2d_cov_e item, int die);
    cp_role: coverpoint item {
      bins standalone = {CovRoleStandalone};
      bins primary = {CovRolePrimary};
      bins secondary = {CovRoleSecondary};
    }
    cp_die: coverpoint die {bins die_a = {0}; bins die_b = {1};}
    x_role_die: cross cp_role, cp_die;
  endgroup

  covergroup cg_d2d_msg with function sample(d2d_cov_e item);
    cp_msg: coverpoint item {
      bins grant = {CovMsgGrant};
      bins report = {CovMsgReport};
      bins lost = {CovMsgLost};
      bins flushed = {CovMsgFlushed};
      bins ignored_standalone = {CovMsgIgnoredStandalone};
      bins wrong_kind = {CovMsgWrongKind};
      bins after_reset = {CovMsgAfterReset};
    }
  endgroup

  covergroup cg_d2d_report with function sample(d2d_cov_e item);
    cp_cause: coverpoint item {
      bins publish = {CovCausePublish};
      bins cut_publish = {CovCauseCutPublish};
      bins boundary_uncapped = {CovCauseBoundaryUncapped};
      bins grant = {CovCauseGrant};
      bins link_up = {CovCauseLinkUp};
      bins role = {CovCauseRole};
      bins cap_enable = {CovCauseCapEnable};
      bins cap_disable = {CovCauseCapDisable};
      bins unbounded = {CovReportUnbounded};
      bins flushed = {CovReportFlushed};
    }
  endgroup

  covergroup cg_d2d_report_rx with function sample(d2d_cov_e item);
    cp_rx: coverpoint item {
      bins first = {CovRxFirst};
      bins ack = {CovRxAck};
      bins no_ack = {CovRxNoAck};
      bins tag_other_holding = {CovRxTagOtherHolding};
      bins no_grant = {CovRxNoGrant};
      bins with_resend = {CovRxWithResend};
    }
  endgroup

  covergroup cg_d2d_grant with function sample(d2d_cov_e item);
    cp_grant: coverpoint item {
      bins fresh = {CovGrantNew};
      bins supersede = {CovGrantSupersede};
      bins below_r = {CovGrantBelowR};
      bins at_r = {CovGrantAtR};
      bins after_raise = {CovGrantAfterRaise};
      bins at_publish = {CovGrantAtPublish};
      bins tag_held = {CovGrantTagHeld};
      bins raise = {CovRaise};
      bins raise_outstanding = {CovRaiseOutstanding};
      bins raise_waits = {CovRaiseWaits};
      bins resend = {CovResend};
      bins silent = {CovSilent};
    }
  endgroup

  covergroup cg_d2d_take with function sample(d2d_cov_e item);
    cp_take: coverpoint item {
      bins repeated = {CovTakeRepeated};
      bins below_limit = {CovTakeBelowLimit};
      bins above_limit = {CovTakeAboveLimit};
      bins at_boundary = {CovTakeAtBoundary};
      bins at_publish = {CovTakeAtPublish};
    }
  endgroup

  covergroup cg_d2d_cut with function sample(d2d_cov_e item);
    cp_cut: coverpoint item {
      bins cut = {CovCut};
      bins at_publish = {CovCutAtPublish};
      bins link_down = {CovCutLinkDown};
      bins deferred = {CovCutDeferred};
      bins cancelled = {CovCutCancelled};
    }
  endgroup

  covergroup cg_d2d_pri_cut with function sample(d2d_cov_e item);
    cp_pri_cut: coverpoint item {
      bins started = {CovPriCut};
      bins dropped_at_boundary = {CovPriCutDropped};
      bins deferred_for_room = {CovPriCutRoom};
      bins dropped_at_fall = {CovPriCutFallBack};
    }
  endgroup

  covergroup cg_d2d_link_down with function sample(d2d_cov_e item);
    cp_phase: coverpoint item {
      bins idle = {CovDownIdle};
      bins outstanding = {CovDownOutstanding};
      bins raise = {CovDownRaise};
      bins cut = {CovDownCut};
      bins transfer = {CovDownTransfer};
    }
  endgroup

  covergroup cg_d2d_window with function sample(d2d_cov_e item);
    cp_window: coverpoint item {
      bins primary_boundary = {CovPrimaryBoundary};
      bins primary_at_zero = {CovPrimaryAtZero};
      bins fall_in_alloc = {CovFallInAlloc};
      bins fall_in_cut = {CovFallInCut};
      bins fall_raise = {CovFallRaise};
      bins uncap_in_alloc = {CovUncapInAlloc};
      bins safety_unbounded = {CovSafetyUnbounded};
      bins oversub = {CovOversub};
      bins weight_write = {CovWeightWrite};
      bins reset_primary = {CovResetPrimary};
      bins reset_secondary = {CovResetSecondary};
    }
  endgroup

  function new();
    d2d_cov_e item;
    cg_d2d_role = new;
    cg_d2d_msg = new;
    cg_d2d_report = new;
    cg_d2d_report_rx = new;
    cg_d2d_grant = new;
    cg_d2d_take = new;
    cg_d2d_cut = new;
    cg_d2d_pri_cut = new;
    cg_d2d_link_down = new;
    cg_d2d_window = new;
    item = item.first();
    do begin
      counts[item] = 0;
      item = item.next();
    end while (item != item.first());
  endfunction

  // Count one event and sample the group it belongs to
  function void hit(d2d_cov_e item, int die = 0);
    counts[item]++;
    if (item <= CovRoleSecondary) begin
      role_counts[int'(item)][die]++;
      cg_d2d_role.sample(item, die);
    end
    else if (item <= CovMsgAfterReset) cg_d2d_msg.sample(item);
    else if (item <= CovReportFlushed) cg_d2d_report.sample(item);
    else if (item <= CovRxWithResend) cg_d2d_report_rx.sample(item);
    else if (item <= CovSilent) cg_d2d_grant.sample(item);
    else if (item <= CovTakeAtPublish) cg_d2d_take.sample(item);
    else if (item <= CovCutCancelled) cg_d2d_cut.sample(item);
    else if (item <= CovPriCutFallBack) cg_d2d_pri_cut.sample(item);
    else if (item <= CovDownTransfer) cg_d2d_link_down.sample(item);
    else cg_d2d_window.sample(item);
  endfunction

  function longint unsigned count(d2d_cov_e item);
    return counts[item];
  endfunction

  // Print every count and return how many stayed at zero
  function int report();
    d2d_cov_e item;
    int       zeros;
    zeros = 0;
    item = item.first();
    do begin
      $display("cover: %-28s %0d", item.name(), counts[item]);
      if (counts[item] == 0) zeros++;
      item = item.next();
    end while (item != item.first());

    // Count each role on each die
    for (int role = 0; role < 3; role++)
      for (int die = 0; die < 2; die++)
        if (role_counts[role][die] == 0) begin
          $display("cover: role %0d never active on die %0d", role, die);
          zeros++;
        end
    return zeros;
  endfunction
endclass
