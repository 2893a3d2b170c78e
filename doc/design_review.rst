Design review findings
======================

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the architecture. They worked concrete
cases through the plan and reported the faults they could show. Later
readings of the design against the requirements added the R cases: R-1 to
R-6 are cases worked through the RTL, R-7 to R-20 are
findings from reading the RTL, its known issues and the independent checks,
R-21 to R-34 come from a search of the design for any flag, cap or
state that only an event which it prevents itself could clear, R-35 and
R-36 from the design and the first target runs of droop prediction,
R-37 from the simulation model of the RAM macros, R-38 and R-39 from the
measured ring of the droop release, R-40 to R-43 from the protocol model of
the die-to-die budget exchange, R-44 and R-45 from its tests, and R-46 to
R-48 from peers that answer in the first request cycle, the reduced build
in Verilator and timebase writes close to a strobe. DR-14 to DR-17 are the review findings
against the prediction plan, DR-18 the finding against the release
stagger, and DR-19 to DR-22 the findings against the die-to-die budget
exchange. The table
keeps each failing case, its severity, the fix now in the design and the test
or run that covers it. Test names are top-level tests of ``make test-top``
unless they name a unit testbench (``dv/unit/<unit>``), start with
``d2d_``, which are tests of the two-die testbench (``make test-d2d``), or
start with ``kpc_reduced_``, which are tests of the layout top
(``make test-reduced``).

The RTL never had the faults of DR-19 to DR-22, so each finding's test was
shown failing on a copy with the plan's original rule put back by the mutant
runner (``MUTANT_TABLE=dv/mutants/review.tsv bash dv/mutants/run.sh``): no
split on a change of S (``d2d_dr19_test``: the lower grant did not leave
before the primary's publish), the holding reported without the
uncapped-draw bound (``d2d_dr20_test``: the RTL assertion
``a_unbounded_report``), the peer-claims-valid flag set without a report
(``d2d_dr21_test``: a grant of 0 with no report since the primary's reset)
and no report at role activation or capping enable (``d2d_dr22_test``: the
first report only at the first capped publish). All four failed.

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
     - The allowed current is set once per bucket from the ring's headroom,
       converted to the cap at the present domain voltage and clamped
       between the management minimum and maximum.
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
       and a 10 W domain cap, then a 10 W sustained limit that cuts both
       guaranteed cores to a common 5.01 W with the oversubscription status),
       the DR-7 and domain_top_range cases of ``dv/unit/alloc``, and
       ``a_dom_sum`` of the allocator proof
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
   * - DR-14
     - High
     - Averages kept as F += (a - F) >> k stall up to 2^k - 1 LSB short of a
       constant input. With kf = 2 and ks = 5 each core kept F - S = 0.875
       slot for ever, R = 3.5 stayed above a threshold of 3.2, and the domain
       stayed at the prediction limit under constant demand.
     - Each average is an accumulator, A += a - (A >> k). An accumulator
       that falls to a constant input still stops up to 2^k - 1 above it,
       so the rise is formed from the whole slots of each accumulator
       (A >> k), which equal the input at rest from either side, and a
       steady core has a rise of exactly 0 (Droop prediction, Averages).
     - ``dv/unit/droop_pred`` (directed rest case: both accumulators reach
       the input from above, rise 0, a domain at threshold 0 releases),
       ``ind_pred_thr`` (threshold 0), ``pred_target_release``, and the
       settle checks of the prediction rules proof (Formal verification,
       Droop prediction)
   * - DR-15
     - High
     - Steady traffic with per-cycle activity uniform in 0 to 15 crossed a
       threshold low enough for the step target on about 5% of cycles, and
       the planned core model held demand constant between steps, so every
       target could be met by tuning the settings run by run.
     - Steady traffic uses each slot with probability 1/2 per cycle, the
       specification fixes the prediction settings (the reset values) and
       the droop action before any target run, and a target bounds the
       slots lost in 10^6 cycles of steady traffic at those settings.
     - ``unit_pred_traffic`` (10^6 cycles, loss and triggers),
       ``pred_target_step_20`` and ``pred_target_step_40`` at the reset
       settings
   * - DR-16
     - High
     - In stretch mode the droop dispatch limit is 15 at every level, so a
       paced release changed only the stretch and started no mask. Four
       cores at full demand went from 7.5 to 11.25 slots a cycle at a
       release from level 2 to 1, R reached 7.3 against 4.9, and the domain
       was throttled after every droop.
     - A fall of a core's stretch level and an upward ratio lock of its
       domain also start the mask. The core model's slots follow its
       stretch level, and the release test runs in all three droop actions.
     - ``pred_target_release`` (a prediction release and a droop release in
       stretch, throttle and both), ``dv/unit/droop_pred`` (every start
       cause), ``ind_pred_*`` against the cycle model
   * - DR-17
     - Medium
     - The mask started on any rise of the port limit and loaded S with F,
       so a core running below its limit when another limit released lost a
       real load step that began in the same cycles.
     - A rise of the port limit starts the mask only when the core's
       activity equalled the old limit in the cycle before.
     - ``pred_target_capped`` (a step under a peak throttle predicted like a
       free one), ``pred_target_beside`` (a step beside a stretch release of
       another core), ``dv/unit/droop_pred``
   * - DR-18
     - Medium
     - Hold time 100, release stagger 200, four cores of a domain due in
       cycle 0. They step at 0, 200, 400 and 600. The first core is due
       again at 100 but is behind the other three in round-robin order and
       steps at 800, 700 cycles after its hold expired, beyond a bound of
       (n - 1) x S = 600 cycles after expiry.
     - The bound is stated as consecutive steps of one core at most
       max(H + (n - 1) x S, n x S) cycles apart, a hold time of 0 counted as
       1 (Droop response, Release stagger). The RTL asserts it, and the
       proof shows it for a stagger up to 3.
     - ``ind_droop_stagger`` (the case as written, steps at +0, +200, +400,
       +600 and +800, every gap against the bound), ``dv/unit/droop_resp``
       (the same case and random H and S), ``kpc_droop_resp bound`` in
       ``make formal``, ``kpc_droop_hold_test``
   * - DR-19
     - Medium
     - S falls from 100 to 60 one cycle after a primary boundary, with R = 70
       and a guaranteed claim of 25 on each die. The lower grant left only
       after the primary's next publish and the secondary took it at its own
       next boundary, so the primary's next two boundaries read S - R = 0. A
       primary partition returning to its guarantee got it after 3.05
       periods.
     - The split runs again when S changes, so the lower grant leaves at
       once. The secondary takes a grant below its limit in force by a cut,
       an extra allocator run on the claims of its last boundary, and
       confirms after the cut publishes (Die-to-die budget exchange, The
       secondary).
     - ``d2d_dr19_test`` (lower grant 38 cycles after the fall, before the
       primary's publish), ``d2d_fall_cut_test`` (a second fall while the
       cut runs) in ``make test-d2d``, the cut cases of ``dv/unit/d2d``
   * - DR-20
     - High
     - A secondary with capping disabled, or just reset, still draws at its
       old ratios but acknowledged a lower grant or reported a holding of
       0. With S = 100 and a 50/50 split the primary allocated 80 while the
       secondary drew about 50.
     - While its capping is disabled, and from its reset, role activation or
       capping enable until an allocation that started after it publishes
       with capping on, the secondary reports the larger of its holding and
       D2D_UNCAPPED_DRAW (reset value the largest power). The primary raises
       R to at least D2D_PEER_RESERVE at link-down.
     - ``d2d_dr20_test`` (primary limit 40 W = S less the uncapped draw,
       before and after the secondary's reset), ``d2d_cap_secondary_test``,
       ``d2d_reset_secondary_test`` and the report checker of the two-die
       testbench (every report's holding against the rule)
   * - DR-21
     - High
     - After a primary reset the split ran on the peer claims' reset value of
       0 and sent the secondary a grant of 0. The first real report then set
       R to 50, but only one grant may be outstanding, so the secondary took
       0 and its partitions lost their guarantees for about two periods.
     - A peer-claims-valid flag, cleared by reset, role activation and
       link-down and set by a report, gates every split and grant. A grant at
       or below R may replace an outstanding lower grant once the
       reservation in force allows it.
     - ``d2d_dr21_test`` (lowest secondary limit 50 W against a 30 W
       guarantee, the first grant after the first report),
       ``d2d_reset_primary_test``, the proof ``kpc_d2d_pri prove`` (no grant
       and no split while the flag is clear) in ``make formal``
   * - DR-22
     - Medium
     - A secondary that came back standalone and was made secondary reported
       only after its first allocation published, 1.05 periods after capping
       was enabled, against a target of one period.
     - The secondary also reports when its role becomes active and when its
       capping is enabled or disabled.
     - ``d2d_dr22_test`` (reports 2 cycles after the role activation and
       after the capping enable), ``d2d_linkup_test``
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
   * - R-2
     - High
     - A partition's per-core budget falls from 6 W to 1.8 W. The first PI
       update lowers the ratio only partly, to a point where each core leaks
       2 W. The budget guard drives every dispatch cap of the partition down,
       and the guard hold froze the integrator whatever the sign of the
       error, so the ratio never fell further and the cores stayed over
       budget indefinitely.
     - Holds (thermal, PROCHOT, sequencer, peak throttle, budget guard) and
       the windup check stop only upward integration. With a negative error
       the integrator always steps down, to 0 at the lowest, so the ratio
       falls until the partition runs within budget.
     - ``pwr_guard_release`` (the case as written, partition within budget
       and every guard cap released within 20 control periods), the
       budget-drop case of ``dv/unit/pi``, ``kpc_ref_selftest``
       (``make test-ref``) and ``pwr_pi_scipy``
   * - R-3
     - High
     - Tenants A and B share a domain at 1 V with 8 W guaranteed each, a
       sustained limit of 20 A over 8 buckets and clamps of 5 A and 40 A.
       After idle the ring headroom let A draw 40 A for four buckets, the
       next allowances were 0, clamped to 5 A, and B received 5 W in total
       with A for 40 control periods, where a returning guarantee must be
       met within 2.
     - Each bucket's allowance is the ring headroom but never more than the
       sustained limit, so surplus load cannot borrow from later buckets.
       The current limiter publishes the sustained limit as power at the
       domain voltage. The allocator keeps a domain's guaranteed parts whole
       while they fit the larger of the cap and that power, gives surplus
       parts what the cap leaves, and cuts guarantees above it to a common
       level with the domain oversubscription status set.
     - ``slow_sust_tenant`` (the case as written, B's 8 W within 2 periods,
       moving average at or below the limit), the R-3 case of
       ``dv/unit/cur_lim``, the domain_sustained cases of ``dv/unit/alloc``,
       ``pwr_alloc_domain_cap`` (guarantees kept above a 10 W cap under the
       default sustained limit and cut under a 10 W one), ``slow_sustained``
       and ``kpc_ref_selftest``
   * - R-4
     - High
     - Socket limit 200 W. Partition 0 has 8 idle cores leaking 1 W each and
       demand 0, the other partitions demand 300 W. Partition 0 got 0 W, the
       others shared all 200 W and integrated up to it, and the socket
       settled at 208 W. Cores mapped to a partition not in use added power
       the same way.
     - Before the surplus phase the allocator reserves the period-average
       power of every core outside the partitions in use, then each
       partition's leakage above its floor allocation, through the
       remaining budget. A partition's reservation is part of its budget and
       reduces its surplus claim. Partition budgets plus the unmapped
       reservation never exceed the limit.
     - ``pwr_idle_leak`` and ``pwr_idle_leak_unused`` (the case as written
       and with the leaking cores mapped to a partition not in use, socket
       within 2% after 20 periods, overshoot under 5%), the idle_leakage
       cases of ``dv/unit/alloc``, ``pwr_alloc_random`` (random leakage
       table, leakage reserved in 42 and 16 of 48 allocations),
       ``kpc_ref_selftest``
   * - R-5
     - High
     - Stuck test 10 buckets and 2 W. A core idles at 1 W for 50 ms with a
       constant code and steps to 6 W. The age had counted the idle buckets,
       so the next screening declared the healthy sensor stuck before the
       silicon could warm, and the domain went to its floor. When power fell
       back the fault cleared, and it repeated at every step.
     - The bucket count starts at the screening that sees the power move
       past the delta from the power at the last code change, and restarts
       when the code changes. A stuck fault holds until the code changes
       or STUCK.BUCKETS is written to 0.
     - ``slow_stuck_step`` (healthy sensor never faulted, frozen sensor
       faulted after 10 buckets, held at 1 W and cleared by a code change),
       the load-step case of ``dv/unit/therm``, ``slow_stuck_sensor``,
       ``cov_therm_raise`` (a frozen sensor under a 3 W step while another
       domain's raise is open, fault not before 15 buckets)
   * - R-6
     - High
     - Wake level 2 slots, idle threshold 0.5 W. A thread at 15 slots draws
       3 W. One window of memory stall marks its core idle and drops its
       limit to 2. At 2 slots it draws 0.4 W, under the threshold, so the
       core never woke and kept about 13% of its rate, with no status. With
       a wake level of 0 the core hung.
     - The estimator judges idle by activity per permitted slot: a core is
       idle when its dynamic estimate times 15 is below the threshold times
       the lowest dispatch limit in force since its previous strobe. A limit
       of 0 in the window leaves the core not idle. A write of wake level 0
       is refused with SLVERR and changes nothing.
     - ``kpc_idle_wake`` (the case as written, back to 15 slots within the
       wake and ramp times, wake level 0 refused), ``dv/unit/pwr_est`` (the
       R-6 case and random windows against the rule), ``kpc_reg_test`` (wake
       level writes with partial strobes), ``kpc_droop_wake_test``
   * - R-7
     - Medium
     - Management raised a V/F table minimum above a domain's present rail
       while DVFS was disabled. The rail was below the table minimum of its
       running clock until the next enable, and the testbench's invariant
       monitor disarmed for that span.
     - The sequencer runs on an active copy of the table. Writes go to the
       programmed copy. At enable each domain whose rail is below the
       programmed minimum plus guardband of its committed ratio is raised
       and acknowledged first, the active copy switches only then, and
       STATUS.DVFS_ACTIVE rises in the cycle after the switch. The monitor
       checks every cycle against the table in force and never disarms.
     - Sequencer proof ``a_rail_active`` (tasks ``active``, ``active2_0`` and ``active2_1``,
       table writes between disable and enable free) and its SVA twin,
       ``slow_vf_reenable`` (raised, lowered and mixed tables),
       ``slow_dvfs_storm`` (a new table in two of three disable and enable
       pairs), ``dv/unit/dvfs_seq``
   * - R-8
     - High
     - The socket check divided each domain's window power by its voltage
       code one domain after another on a restoring divider, so the throttle
       landed about 198 cycles after the window ended and the socket current
       exceeded the platform limit in 28 pairs of consecutive windows in one
       run. With the sum formed in the rail pipeline, a window just over the
       limit after a throttled one still crossed it only at one of its last
       records, because the sum held the other domains' throttled currents
       until they reported, and the cores had ramped up for part of the next
       window by then (one pair in 30 over-limit windows in one run).
     - The rail pipeline forms each domain's current with one multiply by a
       constant reciprocal table. The sum of the latest domain currents is
       compared with the platform limit at every rail evaluation, so the
       socket throttle lands in the same cycle as a rail throttle. The flag
       also rises when the window's current projected from its records so
       far is above the limit, and it is released only when the sum and the
       projection are both at or below the release limit. The projection is
       formed per domain from its own records, and over the whole socket
       only in a window after a throttled one (see R-16).
     - ``slow_peak_current`` (socket current from the window powers over the
       domain voltages, never over the limit in two consecutive windows,
       under random traffic and sustained load, seeds 1 to 8),
       ``dv/unit/cur_lim`` (projections, a rail waking at platform limit
       65535, three random seeds against the unit model), ``ind_lim_peak`` (rail and
       socket flags, projection included, against an independent model in
       every cycle)
   * - R-9
     - Medium
     - With fewer than eight partitions built, a map entry naming a
       partition that does not exist was counted as a member of one that
       does, so the reduced builds that the proofs and the layout use did
       not behave as the full one.
     - A core belongs to a partition only if its map entry is below both
       PARTS_IN_USE and the built number of partitions. Any other core gets
       budget 0, sets the map error status and has its power reserved.
     - Allocator proof with the map unconstrained (``kpc_alloc`` tasks), the
       reduced-size build of ``dv/unit/alloc`` (2 partitions, 8 cores, map
       entries up to 7), the reduced-build case of ``kpc_ref_selftest``
   * - R-10
     - Medium
     - The configuration unit decoded blocks with bare constants, several
       ports carried bare widths, and the C header, the RTL and the register
       tables each held their own copy of the map, so a moved block or field
       could reach software unnoticed.
     - Block bases, sizes and strides, decode field widths, register indices
       and field positions are named once in the register-map section of
       kpc_pkg, every port has a named type, and ``sw/kpc_regs.h`` carries the
       same values.
     - ``make test-header`` (the header built with gcc, every address and
       field against the register tables of the specification, and the
       package block values against the header), ``kpc_reg_test``
   * - R-11
     - Low
     - The configuration unit held about 890 lines of logic in one module,
       past the split size of about 600.
     - It is split into decode and firewall, register banks with shadows,
       and the read path, each with its own assertions.
     - ``make lint elab``, ``kpc_reg_test``, ``kpc_smoke_test``,
       ``kpc_reset_test`` and the whole of ``make test-top``
   * - R-12
     - High
     - Tenants A and B share a domain at 1 V with 8 W guaranteed each, a
       sustained limit of 20 A and a CAP_MAX of 5 W. The sustained-limit
       power that the allocator compares guarantees with was 0 until the
       domain's first cap, computed after the first bucket, so the first
       allocations after reset cut both guarantees to 1.25 W per core and
       flagged the domain oversubscribed. Between two caps the power also
       kept the voltage of the last cap while DVFS moved the rail.
     - The current limiter converts the sustained limit to power at the
       present voltage one domain per cycle, in index order from the first
       cycle after reset. Every domain has its value 9 cycles after reset,
       and a SUST_LIMIT write or a voltage change reaches the allocator
       within 9 cycles.
     - ``ind_alloc_first_period`` (seeds 1 and 2), the sustained-limit bench
       of ``dv/unit/alloc`` (the case as written, strobed 8 cycles after
       reset, then the voltage halved and the limit doubled 8 cycles before a
       strobe), the limit-power case and per-cycle model check of
       ``dv/unit/cur_lim``, assertion ``a_limit_power_steady``,
       ``ind_lim_peak`` (the limit power against an independent model in
       every cycle), ``slow_sustained``, ``slow_sust_tenant``,
       ``pwr_alloc_domain_cap``
   * - R-13
     - High
     - A domain at 1 V with a sustained limit of 1000 units (15.6 A) over
       two buckets had an allowance of 800 units and a cap of 12.5 W. When
       DVFS lowered the rail to 0.8 V in the middle of the bucket, the cap
       kept the power of the old voltage until the next bucket, which at
       0.8 V is the full limit, 25 % above the allowance, for up to 1 ms.
       With a window of one bucket no later allowance paid it back:
       ``slow_sust_vfall`` measured a moving average of 25.0 A against the
       limit of 20.0 A.
     - The allowance is held as a current and converted with the limit
       power at the present voltage code, one domain per cycle, and then
       clamped. A voltage change reaches the cap within 9 cycles, and the
       cap never exceeds the sustained-limit power of the same cycle.
     - The voltage-fall case of ``dv/unit/cur_lim`` (code 200 to 160 in the
       middle of a bucket, cap at the new allowance power within 9 cycles)
       and its per-cycle model check, assertions ``a_cap_steady`` and
       ``a_cap_within_bounds``, ``slow_sust_vfall``
   * - R-14
     - High
     - A rail that boots at 0.3 V (code 60) with DVFS off was checked at
       1.275 V, the reset value of the state code, until the first voltage
       acknowledge. A domain drawing 481 power units (0.47 W) against a peak
       limit of 100 units (1.5625 A) draws 100.2 units at 0.3 V but was not
       throttled, because at 1.275 V the limit power is 2040 units. In
       ``slow_rail_boot`` the rail was over its limit in 120 consecutive
       windows.
     - The management-only register BOOT_VCODE gives each rail's boot code
       (reset 60, the lowest code of the reset V/F table). The checks take
       it until the sequencer takes the domain's first voltage acknowledge,
       and the lower of it and the requested code while that first request
       is open.
     - The boot-code case of ``dv/unit/cur_lim`` (flag at 481 power units on
       code 60, boot code kept while the first request is open and in the
       cycle of its acknowledge, the acknowledged code from the next cycle,
       a first request below the boot code), the per-cycle model check of
       the check code in the same bench, ``slow_rail_boot``,
       ``kpc_reg_test`` (BOOT_VCODE reset, access and firewall)
   * - R-15
     - High
     - During a voltage lowering from 1.0 V to 0.9 V the rail slews down
       before the acknowledge, but the checks kept the old code until the
       acknowledge was taken. A domain at 94 % of its peak limit at 1.0 V
       draws 104 % of it at 0.9 V and was not throttled for the whole
       handshake. In ``slow_rail_vlower`` 8 windows were over the limit
       without a throttle.
     - While a voltage request is open the checks use the lower of the
       present and the requested code, so a lowering takes effect at the
       request and a raise only at its acknowledge.
     - The lowering case of ``dv/unit/cur_lim`` (15000 power units against
       1000 units set at the requested code 180 while the lowering from 200
       is open, kept after its acknowledge, a raise to 220 kept at 180 until
       its acknowledge), the per-cycle model check of the check code in the
       same bench, ``slow_rail_vlower``
   * - R-16
     - Medium
     - Under random load steps on every domain, with the platform current
       limit set so that no complete window exceeded 90 % of it, the socket
       flag rose in 13 of 245 windows (5.31 %) at seed 1 and in 6 of 250
       (2.40 %) at seed 2, above the 1 % of the requirement. Every rise came
       from the projection of R-8 alone, which extended an early rise of the
       first two domains to all eight.
     - Each domain is projected from its own records of the window and its
       own current of the last window, from no fewer than two records, and a
       domain without a record counts at its current. The projection over
       all 32 records, and a domain projection from its first record, count
       only in a window after one in which the socket flag was high, when the
       domains that have not reported still hold throttled currents.
     - ``slow_sock_false`` (seeds 1 and 2), ``slow_peak_current`` (seeds 1
       to 32, see R-19 for the pairs that this projection alone left),
       ``dv/unit/cur_lim`` (an early rise of two domains below the limit
       does not throttle, the same rise after a throttled window does, the
       domain projection at and above the limit and its release, a rail
       waking at limit 65535, three random seeds against the unit model)
   * - R-17
     - Medium
     - With buckets of 250 cycles, shorter than an allowance pass, a close
       inside the pass updated the running sums at once but the averaging
       length ``w`` only at the start of the next pass. A domain computed
       after that close combined the new running sum with the old ``w``, so
       its cap and SUST_ACTIVE matched no close for one pass (found by an
       independent check, 17 such passes in one seed).
     - A computation takes ``R[d]`` and ``w`` together in its start cycle,
       and no computation starts while the ring update of a close is
       running. It then uses the latest close whose update has ended.
     - ``ind_lim_bucket_short`` (seeds 1 and 2, every allowance matched
       against the running sum and ``w`` of one close)
   * - R-18
     - High
     - Full-size synthesis missed 400 MHz by 274.8 ps on one path. The
       platform current limit entered the socket check behind the port's
       500 ps input delay and went through the projection products
       (``12 * L``, ``max(n, 8) * (L - B)``) to the flag in the same cycle.
       The same path from the rail pipeline's domain register also failed
       once the port delay was gone.
     - The socket check registers the platform limit and the hysteresis
       every cycle, so an evaluation reads them in cycle 2 of its record.
       The rail pipeline names the domain of the next evaluation a cycle
       early, and the sums of the other domains, the window base, the record
       counts and the weighted domain base are formed in registers the cycle
       before, so the evaluation cycle compares only constant multiples of
       the new current with registered thresholds. The Current limits
       chapter gives the new cycle.
     - ``make synth`` (full size, no negative setup slack),
       ``dv/unit/cur_lim`` (the limit changed between cycles 2 and 3 of an
       evaluation, assertions that compare every precomputed operand with
       its direct formula), ``ind_lim_peak`` (the model reads the limit in
       cycle 2)
   * - R-19
     - High
     - ``slow_peak_current`` had one pair of consecutive windows with the
       socket over the platform limit at seeds 9, 16, 24 and 26. An early
       projection set the flag, later records of the same window cleared it,
       and the cores, released in mid-window, ran the rest of the window
       unthrottled, so the window that reported that activity was over the
       limit as well.
     - The socket flag is released only at a window close whose socket
       current is at or below ``M``, and a set in the close cycle wins. A
       window that closes over ``L`` therefore keeps the flag through the
       whole next window, and only the first window of an episode, or the
       window after a first window caught late, can exceed ``L``. The
       specification gives the argument and the throttle depth it assumes
       (Current limits, Windows over the limit).
     - ``slow_peak_current`` seeds 1 to 32 (0 consecutive pairs, rails and
       socket, 841 socket windows over the limit, each followed by a window
       with every dispatch at or below the throttle level),
       ``slow_sock_late_step`` seeds 1 and 2 (steps on the domains that
       report last, 0 pairs in 24 episodes, the next window as the
       specification's inequality predicts), ``slow_sock_false``
       seeds 1 and 2 (0 of 250 and 0 of 233, 0 of 250 and 0 of 250 windows),
       ``ind_lim_peak`` (at least 20 releases and 20 closes held over ``M``
       against the model), ``dv/unit/cur_lim`` (release at ``s + 4``, hold
       over a close between ``M`` and ``L``, set winning in the close cycle)
   * - R-20
     - High
     - A domain whose rail flag was 1 when its check code reached 0 stayed
       throttled for ever. No evaluation at code 0 cleared the flag, and the
       peak throttle held back the raise that would leave code 0 (BOOT_VCODE
       0, or a floor ratio whose V/F entry and guardband are 0).
     - Code 0 stands for no voltage, so the rail carries no current. An
       evaluation at code 0 clears the rail flag and gives the domain
       current 0.
     - ``ind_lim_vcode0`` (BOOT_VCODE 0 before the first acknowledge, and
       PROCHOT to a floor ratio whose entry is 0: the flag clears 4 cycles
       after the first record at code 0, dispatch returns to 15, the domain
       leaves code 0), ``ind_lim_unknown_v``, ``dv/unit/cur_lim``
   * - R-21
     - High
     - The stuck rule compared the core's total estimate, whose leakage part
       follows the sensor's own screened code and jumps to the leakage of
       ``12'hFFF`` during a fault. With a leakage table of 0.4 W near 50 C
       and 3 W at the top point, a sensor read 0 for 600 cycles under
       PROCHOT. The code change that cleared the range fault took the
       reference power with the top-point leakage, the next estimate was
       2.6 W lower, and the healthy sensor, flat at code 1772 under a flat
       0.90 W, was declared stuck 9.4 buckets later. A stuck fault clears only
       at a code change, so after PROCHOT its domain stayed at the floor
       ratio for good.
     - The stuck rule watches the dynamic power, the total less
       ``core_leak_i``, so no fault of the sensor moves the power it is
       judged by.
     - ``slow_hang_leak_fault`` (the case as written, no fault and the domain
       back at ratio 20 after PROCHOT), the random-leakage drive of
       ``dv/unit/therm``, ``ind_therm_model`` on the dynamic power,
       ``slow_stuck_step``, ``slow_stuck_sensor``, ``cov_therm_raise``
   * - R-22
     - Low
     - Stuck fault release. A stuck fault clears only at a code change.
       Masking the sensor clears its reported flags, but the stuck state is
       kept and reappears when the mask is cleared, and writing
       STUCK.BUCKETS = 0 stops new faults without clearing a set one
       (``stuck_next`` keeps ``stuck_q``). A truly frozen sensor therefore
       holds its domain at the floor until it is masked, which is the
       intended protection, but a user who turns the rule off keeps the
       floor.
     - A screening with STUCK.BUCKETS = 0 clears the stuck state and holds
       the age at 0 (``stuck_off`` in ``kpc_therm``), so writing 0 clears a
       stuck fault at the sensor's next screening and a rule turned on again
       counts the full STUCK.BUCKETS from the write. Written into Thermal
       protection, Stuck sensor rule and Faults, and into the STUCK
       register. Assertion ``a_stuck_off_clears``.
     - ``dv/unit/therm`` (``directed_rule_off``: fault and floor gone within
       one screening round of the write, no fault for 15 buckets with the
       rule off, stuck again at bucket 10 of 10 and not before; random
       rewrites of STUCK.BUCKETS with a clear count checked),
       ``slow_stuck_sensor`` (sensor 13 stuck, STUCK.BUCKETS written to 0,
       domain 3 back at ratio 20, stuck again after the full count when
       the rule comes back), ``ind_therm_screen`` (rule turned off with
       frozen stuck sensors, ``ind_therm_model`` follows the new text),
       ``slow_stuck_step`` (cleared by a code change)
   * - R-23
     - None
     - Warn and trip with hysteresis, PROCHOT. Warn and trip set at the
       threshold and clear at ``x + H`` below it. The floor that a trip
       forces lowers the power, so a healthy sensor moves towards release,
       and nothing in the design holds the code up. A threshold at or below
       ``H`` never clears (documented). PROCHOT is an input with a symmetric
       4-sample filter and no internal state that it can hold.
     - None needed.
     - Reading of ``kpc_therm`` and ``kpc_therm_prochot``;
       ``slow_thermal_trip``, ``slow_floor_silent_vr``, ``ind_therm_screen``
   * - R-24
     - None
     - Rail peak flag at a code above 0 and the raise hold. The hold blocks
       only rules 2 and 3 (``raise_ok``), which add current, and never rules
       F, S1 to S3, 1, 4 and 5, so a domain always reaches ``need(R)``. At any
       code above 0 the check compares the domain's own current, so the flag
       is released when the load falls to ``M``. With ``M = 0`` (limit at or
       below PEAK_HYST) only ``P = 0`` releases it, which leakage prevents;
       this is documented in Current limits, Rail check. The code-0 case is
       R-20.
     - None needed. A note that ``PEAK_HYST`` should stay below every limit
       would help users.
     - Reading of ``kpc_dvfs_fsm`` (``peak_hold``, ``raise_ok``, launch
       rules) and DVFS sequencing, Raise holds; ``pwr_loop_peak_hold``,
       ``ind_lim_peak``, ``ind_seq_rules``
   * - R-25
     - Medium
     - Socket flag under the window-close release. The flag's consequences
       (THROTTLE dispatch, no raises, PI held upward) only lower current, so
       it cannot hold itself. But nothing lowers a ratio for a current limit,
       because the PI steps down only for power over budget. If every core at
       THROTTLE still draws more than ``M``, no close releases the flag and
       the throttle lasts as long as the load, and above ``L`` the socket
       stays over its limit.
     - No change. The specification states the throttle depth that the
       guarantee assumes (socket current at THROTTLE on every core at or
       below ``M``) and that a shallower throttle holds the flag, which is
       safe. The peak-throttle residency counters show a flag held over many
       closes.
     - Reading of the socket rule, ``kpc_ramp_lim`` (``throttle_cap``) and
       the ``kpc_pi`` holds; ``slow_peak_current`` seeds 1 to 32 (every
       episode released), ``slow_sock_false`` seeds 1 and 2
   * - R-26
     - None
     - Peak raise-hold history. ``peak_acc_q`` clears at every period strobe
       and ``peak_last_q`` takes it, so the hold ends one full period after
       the last flagged cycle. It depends on no event that the hold blocks.
     - None needed.
     - Reading of ``kpc_dvfs_fsm`` lines 325 to 335; ``pwr_loop_peak_hold``
   * - R-27
     - None
     - Budget guard caps. The cap never goes below 1 (``GuardMin`` in
       ``kpc_pi``, ``a_guard_range``, ``GuardFloor`` in ``kpc_ramp_lim``), so
       a capped core keeps dynamic power. Its claim is its average times
       ``1 + HEADROOM/256``, so its budget exceeds its estimate and the cap
       rises one step per window, and the PI hold stops only upward steps.
       With HEADROOM = 0 in a partition whose budget is fully claimed, the
       budget equals the core's own average, ``E < B`` never holds, and the
       cap stays where it is while the partition stays at its budget.
     - None needed for the case of a partition that gets room, decided by
       simulation. With room every core is at its claim, so the residue is
       spread (Budget allocation, Core phase) and ``B = a + e > E``. The cap
       rose back to 15 in 4 and 5 periods after the other core dropped to
       0.5 W, and in 3 periods after the demand rose to 8 W, with
       GUARD_MARGIN 0.25 W and 0. In a full partition the split converged
       to 2.000 W each with GUARD_MARGIN 0.25 W, but with GUARD_MARGIN 0 a
       guarded core stayed at 1.28 to 1.31 W (caps 5 to 8) against 2.69 to
       2.72 W for its equally loaded neighbour for 30 periods, because its
       claim is its own average and the guard then dithers one cap step
       around it. That is the claim rule as specified, not a hang of a
       flag. To change it, the claim of a guarded core would have to reach
       above its average (in ``kpc_alloc``), or a note in Budget guard
       should tell users to keep HEADROOM or GUARD_MARGIN above the power of
       one cap step.
     - ``pwr_guard_room`` seeds 1 (GUARD_MARGIN 0.25 W) and 2
       (GUARD_MARGIN 0): HEADROOM 0, cores 0 and 1 at 3 W in a 4 W
       partition, both guarded, core 1 drops to 0.5 W and core 0 must be
       at cap 15 for a whole period within 8 periods, then both guarded
       again and the partition demand raised to 8 W with both at 15 within
       8 periods. ``+SETTLE=30`` shows the full-partition split.
       ``pwr_guard_release``, ``ind_guard_zero``, ``ind_pi_guard``
   * - R-28
     - None
     - PI integrator holds. The hold flags collect over one period and are
       copied and cleared at every strobe. A hold stops only upward steps, so
       a partition over budget always steps down.
     - None needed.
     - Reading of ``kpc_pi``; ``pwr_guard_release``, ``ind_pi_guard``,
       ``pwr_pi_scipy``
   * - R-29
     - None
     - Droop stretch and the baseline table. The stretch hold blocks only
       rule 3, the voltage may rise and lowerings run. The level falls when
       the count reaches the leave threshold of the locked ratio, and the
       thresholds take the larger entry only while ``f_busy`` is high. A
       leave threshold of 64 or more never releases (documented).
     - None needed.
     - Reading of ``kpc_droop_resp``, ``kpc_dvfs_fsm`` and Droop response;
       ``kpc_droop_*`` tests, ``ind_droop_edge``
   * - R-30
     - None
     - Idle, wake and stagger. A limit of 0 in a window leaves the core not
       idle, WAKE = 0 is refused, and THROTTLE = 0 is not latched. Each
       domain grants one wake per stagger interval round robin, so every
       requester is granted within four intervals, and a blocked core only
       holds its ramp.
     - None needed.
     - Reading of ``kpc_ramp_lim``; ``kpc_idle_wake``, ``ind_idle_zero``,
       ``ind_droop_ramp``, ``kpc_droop_wake_test``
   * - R-31
     - None
     - Sequencer waits. Handshakes, the reset settle, a disable and the
       enable raise wait only for a peer's acknowledge. With a silent
       regulator DVFS_ACTIVE stays high and the V/F table stays closed until
       reset, ``timeout_o`` reports it and rule F still lowers the clock.
       This depends on an external fault, not on a flag of the design.
     - None needed.
     - Reading of ``kpc_dvfs_fsm`` and DVFS sequencing; ``slow_floor_silent_vr``,
       ``slow_reset_raise``, ``kpc_reset_late_ack_test``, ``slow_vf_reenable``
   * - R-32
     - None
     - Allocator busy and the period boundary. The allocator waits for the
       period averages, which the estimator sends every period, and a strobe
       while busy restarts it (asserted). The PI ignores a done while busy.
       The timebase swap waits only for its divider, which a new timebase
       write restarts.
     - None needed.
     - Reading of ``kpc_alloc``, ``kpc_pi``, ``kpc_cfg_timebase``;
       ``kpc_reg_test``, ``ind_alloc_pi_busy``, the boundary-while-busy
       assertion in every test
   * - R-33
     - None
     - Interrupt status and register shadows. A status bit clears by W1C
       once its cause has fallen, and IRQ_EN masks a standing cause. Pending
       copies load at every period boundary. A counter read answers within
       4 cycles and a read that gets no answer ends with SLVERR.
     - None needed.
     - Reading of ``kpc_telem`` and ``kpc_cfg_*``; ``cov_irq_causes``,
       ``slow_telem``, ``kpc_reg_test``
   * - R-34
     - None
     - Sustained cap. Each allowance is formed again from the ring at every
       bucket, so a domain that draws less under a low cap raises its next
       headroom, and old buckets leave after W. Only a domain whose leakage
       current alone is above SUST_LIMIT keeps ``Q`` at 0, held up by
       CAP_MIN.
     - None needed.
     - Reading of ``kpc_cur_lim_sust`` and Current limits, Sustained limit;
       ``slow_sustained``, ``slow_sust_tenant``, ``ind_lim_bucket_short``
   * - R-35
     - High
     - The first target run of droop prediction found the worst droop of the
       all-core step not at the step but at the prediction release, when the
       limit of every core of the domain rose from 12 to 15 in one cycle and
       stepped the domain's current harder than the 16-cycle load ramp.
     - The prediction limit joins the slow target of the ramp limiter, so a
       lower limit is taken at once and a release is ramped one slot per
       ``ramp_interval`` (Droop response, Dispatch ramp limiter).
     - ``pred_target_step_20``, ``pred_target_step_40``,
       ``pred_target_release``, ``dv/unit/droop_path``
   * - R-36
     - High
     - With the prediction counters the telemetry update covers all 32 words
       of the counter array, and its 5-bit end-word count wrapped to 0, so
       the update would never have run and every counter would have read
       wrong.
     - The word count of the update is one bit wider, and the update ends
       with word 31 in cycle w+130 (Telemetry and interrupts).
     - ``slow_telem``, the prediction counter checks of ``ind_pred_*``
   * - R-37
     - High
     - The sustained-current ring read the word leaving the running sum once
       and used the RAM output over the following update cycles, one domain
       per cycle, relying on the output holding between accesses. The
       platform macros give valid read data only in the cycle after a read,
       so at full size every domain after the first would have subtracted an
       unknown bucket. The flop array used in simulation held its output, so
       no test could see it.
     - The ring reads the leaving word again in every update cycle (Current
       limits, Sustained limit). The testbench now simulates the macros with
       models whose output is random, or X at gate level, in every cycle that
       does not follow a read.
     - ``dv/unit/cur_lim`` (fails on the earlier ring with the macro model),
       ``slow_sustained``, ``slow_sust_vfall``, ``slow_sust_tenant``,
       ``ind_lim_bucket_short``
   * - R-38
     - High
     - Every core of a domain took its stretch release step in the same
       cycle. At full load the step from level 1 to 0 raised four cores by
       two dispatch slots each at once, a static step of 4.27 mV, and the
       plant rang 2.64 to 2.72 mV past the new level (0.62 of the step at
       20 and 40 MHz). With the level 1 entry 1 mV below the full-load
       level the ring entered level 1 again and the domain never settled,
       so ``pred_target_step_droop_20`` and ``_40`` failed: the droop path
       cycled to the end of the window, a depth ratio of 1.000 at 40 MHz.
     - A domain takes at most one release step per release stagger
       interval, the cores whose holds have expired in round-robin order
       (Droop response, Release stagger). At the reset interval of 64
       cycles each step rings 0.66 to 0.68 mV, 0.250 of the unstaggered
       ring at both resonances.
     - ``kpc_droop_ring`` (the ring with the stagger off and at 64, at 20
       and 40 MHz, target at most 0.40 of the unstaggered ring),
       ``pred_target_step_droop_20`` and ``_40`` at seeds 1 to 4
   * - R-39
     - Medium
     - With the stagger in place the droop step targets still failed,
       because the detector model of the testbench flipped single taps next
       to the thermometer edge. The three-tap majority then moved the edge
       by one tap, against the model's own rule that it makes only bubbles
       that the majority removes, and a core at full load read one count
       below the level 1 entry.
     - The detector model flips a tap only where the two taps on each side
       equal it. The front end is unchanged. A one-count move of the edge
       is not modelled and is listed as a limit of the plant model.
     - ``pred_target_step_droop_20`` and ``_40`` (seeds 1 to 4, depth ratio
       0.302 to 0.509, loss 6.90% to 6.91%)
   * - R-40
     - High
     - The protocol model found that the planned rule for a report that does
       not acknowledge the outstanding grant, R set to the larger of the
       holding and the outstanding grant, lets R fall below a grant still in
       flight. A grant of 1 was replaced by a grant of 0 while the first was
       in flight, a report of holding 0 set R to 0, and the grant of 1 then
       arrived.
     - While a grant is outstanding, a report that does not acknowledge it
       only raises R (Die-to-die budget exchange, Reservation).
     - ``make model`` (safety run), case 4 of ``test_model_scripted`` in
       ``dv/unit/d2d``, ``a_pri_reservation_covers`` in the proof
       ``kpc_d2d_pri prove``
   * - R-41
     - High
     - In the model, four grants that replaced one another took tags 1, 2, 3
       and 0. A report with tag 0 sent before the fourth acknowledged it
       while the grant of 2 with tag 3 was in flight, and R fell to 0.
     - No new grant takes the tag of the latest report received (the tag
       window rule).
     - ``make model``, case 8 of ``test_model_scripted`` in ``dv/unit/d2d``,
       ``a_pri_tag_window`` in ``kpc_d2d_pri prove``
   * - R-42
     - Medium
     - In the model, the secondary's only report after its role became
       active was lost while its capping was disabled. No other event sent a
       report, so the primary never had peer claims (deadlock in the
       settling run).
     - The secondary also reports at each boundary while its capping is
       disabled.
     - ``make model`` (settling run), case 9 of ``test_model_reports`` in
       ``dv/unit/d2d``, the report checker of the two-die testbench
   * - R-43
     - High
     - The architecture lets a grant at or below R replace an outstanding
       lower grant at any time. In the model a grant of 1 left as soon as R
       was raised from 0 to 1 at S = 1, before the primary had published
       from S - R, and the two limits summed to 2.
     - A grant above the reservation in force, the least R read by the
       published and the running allocation, waits for a publish.
     - ``make model``, case 11 of ``test_model_scripted`` in
       ``dv/unit/d2d``, ``a_pri_grant_in_force`` in ``kpc_d2d_pri prove``
   * - R-44
     - Medium
     - The architecture reserves the uncapped-draw bound of a secondary that
       disables its capping from the primary's next boundary. A disable just
       after a primary boundary left the two limits above S for one period
       plus the report's latency and the allocation time, 1.008 periods in
       ``d2d_cap_secondary_test``, against a target of one period.
     - When R rises above the R that the primary's newest allocation read,
       the primary runs a cut of its own under the same start conditions as
       the secondary's (Die-to-die budget exchange, Primary cut).
     - ``d2d_cap_secondary_test`` (disables at four points of the primary's
       period, the monitor's window at exactly one period), the primary cut
       cases of ``dv/unit/d2d``
   * - R-45
     - Low
     - The split did not say what a die weight of 0 means, and the two-die
       testbench's reference gave a die of weight 1 all of S above its
       demand while the other die's demand was unmet.
     - A die of weight 0 receives only what the other die leaves, two
       weights of 0 count as 1 and 1, and the secondary's share of each
       division is rounded down (Die-to-die budget exchange, The split).
     - ``d2d_split_ref_test`` (41 hand-worked cases), ``d2d_weight_test``,
       the proof ``kpc_d2d_split``
   * - R-46
     - Medium
     - A regulator or clock generator may raise its acknowledge in the first
       cycle with ``req`` high. With such peers and HS_TIMEOUT 50 every
       simulation stopped in that cycle on ``a_vr_no_req_before_release``,
       which checked the acknowledge of the first request cycle instead of
       the launch decision cycle (``a_cg_no_req_before_release`` likewise).
       The sequencing logic was right. No testbench peer could answer in
       that cycle, so no test saw it.
     - Both assertions check the acknowledge of the decision cycle. The
       top-level models, the sequencer's unit testbench peers and the SVA
       bench's responders can answer in the first request cycle.
     - ``ind_seq_fast_peer``, ``kpc_reduced_ack_test``, the same-cycle runs
       of ``dv/unit/dvfs_seq``, ``tb_kpc_dvfs_seq_sva`` (``make formal``),
       the first-cycle covers of ``kpc_dvfs_seq cover``
   * - R-47
     - Medium
     - In the layout top (1 partition) a core mapped to partition 6 belongs
       to no partition, but the PI unit's sum step wrote its grant and hold
       flag at the map entry unchecked. Verilator cuts the index and wrote
       entry 0, so the core's guard flag held partition 0's integrator at
       every update and PRATIO(0) stayed at the floor (0x08). A Yosys
       netlist drops the write, so the RTL meant different things in
       different tools. The allocator's core phase wrote its remaining
       partition budgets at a cut map entry for every core in the same way.
     - Both write only for a core whose map entry is below NumParts (the
       allocator's membership travels with the index).
     - ``kpc_reduced_guard_test`` (PRATIO(0) 0x12, 0x1C, 0x26, 0x28, 0x28,
       0x28 at the six updates), ``dv/unit/pi``, ``dv/unit/alloc``
   * - R-48
     - Low
     - Two timebase writes a few cycles apart whose second write's cycle 2
       was 28 to about 50 cycles before a period strobe loaded the group one
       period late (STATUS 0x62 after the strobe), because the reciprocal
       division for the first write had to end before the second one
       started.
     - A timebase write restarts the division, so the last write alone
       decides the load. The sustained limit keeps its divider as it was.
     - ``ind_tb_double_write`` (28 cycles loads, 27 stays pending, single
       writes as controls), ``kpc_reduced_timebase_test``
