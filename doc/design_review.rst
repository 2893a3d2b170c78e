Design review findings
======================

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the architecture. They worked concrete
cases through the plan and reported the faults they could show. A second
reading of the plan against the requirements added the R-1 case. The table
keeps each failing case, its severity, the fix now in the design and the test
or run that covers it. Test names are top-level tests of ``make test-top``
unless they name a unit testbench (``dv/unit/<unit>``).

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - High
     - In hard-cap mode the floor claim was min(demand, cap). With a 200 W
       limit, P0 with an 80 W guarantee and cap and P1 to P3 with 40 W
       guarantees and 120 W caps, all demanding 150 W, the common fraction
       gave P0 36 W, below its guarantee.
     - The floor phase is the same for every policy, min(demand,
       guarantee) also bounded by the cap in hard-cap mode. Hard-cap surplus
       is shared by weight over min(demand, cap) less the floor.
     - ``pwr_alloc_random`` (hard-cap setups against exact water-filling), the
       DR-1 directed case of ``dv/unit/alloc``, and ``kpc_ref_selftest``
       (``make test-ref``)
   * - DR-2
     - High
     - A sustained-current budget cap stepped every period on a 64 ms
       average that lags by up to 32 ms, fell through zero, starved every
       core of the domain and then rose without bound.
     - The cap is set once per bucket from the ring's headroom at the
       domain voltage and clamped between the management minimum and
       maximum.
     - ``slow_sustained`` (cap against the model every cycle, clamps, ring
       restarts), ``dv/unit/cur_lim``
   * - DR-3
     - High
     - PROCHOT or trip during an open voltage raise with a regulator that
       never acknowledges left the domain above the floor ratio for ever.
     - A floor request starts the floor clock handshake at once beside the
       open voltage handshake. The V/F table must be non-decreasing, and
       DVFS enable is refused otherwise.
     - ``slow_floor_silent_vr`` (PROCHOT and trip during a raise with a silent
       regulator, floor within detection plus two lock times),
       ``slow_dvfs_storm``, ``dv/unit/dvfs_seq``
   * - DR-4
     - High
     - After a reset of the block alone the sequencer assumed the boot point
       while the rail and clock were elsewhere, and a later lowering put the
       rail below the minimum of the running clock.
     - The first enable after reset resynchronizes every domain (highest
       code plus guardband, boot ratio, then the boot voltage). A disable
       waits for every domain to be idle and keeps the committed state.
     - ``slow_reset_raise``, ``kpc_reset_dvfs_test``,
       ``kpc_reset_late_ack_test``, ``dv/unit/dvfs_seq``
   * - DR-5
     - Medium
     - A core moved between partitions at a boundary. Partition averages
       used the old map and budgets the new one, giving two tenants false
       errors of opposite sign.
     - Partition averages are summed from per-core averages with the map
       that becomes active at the boundary.
     - ``pwr_alloc_remap`` (core 5 moved between partitions at four boundaries)
   * - DR-6
     - High
     - The PI integrator kept integrating while a domain was
       peak-throttled, pushed the ratio to the ceiling and caused the next
       violation.
     - The integrator holds in a period with a peak throttle, a guard cap or
       a thermal, PROCHOT or sequencer limit on the partition. A domain
       peak-throttled in the last period starts no frequency raise.
     - ``pwr_loop_peak_hold`` (integrator held and no raise while a domain is
       peak-throttled)
   * - DR-7
     - High
     - A 20 W domain cap clipped every core to 5 W, so a partition with a
       12 W guarantee on two cores of a shared domain received 10 W.
     - The core phase keeps guaranteed and surplus parts apart. Domain caps
       clip surplus parts first and guaranteed parts only when the
       guarantees alone exceed the cap, with a domain oversubscription
       status.
     - ``pwr_alloc_domain_cap`` (12 W guarantee beside a 30 W tenant on a 20 W
       and a 10 W domain cap), the DR-7 case of ``dv/unit/alloc``
   * - DR-8
     - Medium
     - A "code unchanged for N buckets" stuck rule faulted a healthy sensor
       in any thermal steady state.
     - A sensor is stuck only if its code has not changed for N buckets
       while its core's power moved by more than a programmable amount.
     - ``slow_stuck_sensor`` (frozen code under moving power faults, frozen
       code under flat power does not)
   * - DR-9
     - Medium
     - PI ratios published one partition at a time made the sequencer see a
       transient domain target and start two needless transitions.
     - All domain ratios are published in one cycle, and the sequencer
       samples PI targets only on that strobe.
     - ``pwr_loop_publish`` and the per-cycle publish check of every ``pwr_*``
       test
   * - DR-10
     - High
     - A droop-action change deferred until level 0 left a core in a
       sustained droop unstretched for more than 3 cycles, or unthrottled.
     - A core above level 0 drives the union of the old and new actions
       until its level is 0.
     - ``kpc_droop_action_test`` (all six action changes during a sustained
       droop), ``dv/unit/droop_resp``
   * - DR-11
     - High
     - Majority, ones count, baseline subtract and three compares in one
       stage needed about 2.6 ns against 2.5 ns.
     - The ones count is registered at edge 1, the baseline and thresholds
       are folded into per-domain count thresholds, and the compares sit in
       the edge-2 stage.
     - Latency checks of every ``kpc_droop_*`` test (stretch by edge 2,
       dispatch by edge 3). The stage timing is measured by ``make synth``.
   * - DR-12
     - High
     - The platform current limit was applied to each rail alone, so eight
       rails at 0.9 of the limit drew 7.2 times it unthrottled.
     - The platform limit applies to the socket sum of the rail currents,
       checked when the last domain of each window reports.
     - ``slow_peak_current`` (eight rails each below their own limit, the
       socket sum above the platform limit)
   * - DR-13
     - Medium
     - The minimum period equalled the allocator bound with the PI update
       still to run, so a boundary could arrive mid-allocation.
     - Timebase writes below a 4,000-cycle period or a 200-cycle window are
       refused with SLVERR, and an assertion checks that no boundary
       arrives while the allocator or the PI loops are busy.
     - ``kpc_reg_test`` (timebase writes below the minimum refused) and the
       boundary-while-busy assertion in ``kpc_cfg``, active in every top-level
       test
   * - R-1
     - High
     - A domain at ratio 30 and code 144 (minimum 140, guardband 4). DVFS is
       disabled, the table minimum for ratio 30 is raised to 150, and DVFS
       is enabled again with an unchanged PI request. No transition starts,
       so the rail stays 6 codes below its minimum.
     - Every enable checks each domain's committed code against the new
       table minimum plus guardband for its committed ratio and raises the
       rail first where it is below.
     - ``slow_vf_reenable`` (the case as written, then a guardband raise)
