DVFS sequencing
===============

``kpc_dvfs_seq`` moves the voltage and frequency of each of the eight domains
to its target through a safe order. Every domain has its own sequencer with
two four-phase handshake channels, one to the regulator controller (voltage
code, ``req``/``ack``) and one to the clock generator (ratio, ``req``/``lock``).
A raise is voltage first, a lowering is frequency first, so the rail is never
below the table minimum of the ratio the clock runs at. The targets come from
the PI loops and from the thermal unit. The sequencer also brings each domain
to a known operating point after reset, and it is switched on and off by
``DVFS_EN``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Use
   * - ``tick_i``
     - in
     - ``period`` closes the peak-throttle history (see Raise holds).
   * - ``glob_i``
     - in
     - Fields read: ``dvfs_en``, ``vf_guard``, ``hs_timeout``.
   * - ``dom_i[d]``
     - in
     - Fields read: ``therm_ceil``, ``therm_floor``.
   * - ``vf_min_i[r]``
     - in
     - Programmed minimum voltage code of ratio ``r``, non-decreasing in
       ``r``. Changes only after a cycle in which ``dvfs_en`` and
       ``active_o`` are both low. The sequencer uses it through its active
       table (see Active table).
   * - ``ratio_valid_i``, ``dom_ratio_i[d]``
     - in
     - PI requests, sampled only in the cycle of ``ratio_valid_i``.
   * - ``dom_warn_i[d]``
     - in
     - Thermal warn level. Caps the target at ``therm_ceil``.
   * - ``dom_floor_i[d]``
     - in
     - Trip, faulted sensor or PROCHOT level. Forces the target to
       ``therm_floor``.
   * - ``dom_stretch_i[d]``
     - in
     - Droop stretch active in the domain. Holds off frequency raises.
   * - ``peak_thr_i[d]``
     - in
     - Peak-current throttle level. Holds off raises.
   * - ``vr_rsp_i[d].ack``, ``cg_rsp_i[d].lock``
     - in
     - Acknowledges of the two handshakes.
   * - ``vr_req_o[d]``
     - out
     - ``req`` and ``code`` to the regulator controller (registered).
   * - ``cg_req_o[d]``
     - out
     - ``req`` and ``ratio`` to the clock generator (registered).
   * - ``dom_state_o[d]``
     - out
     - Operating point (registered), see below.
   * - ``dom_held_o[d]``
     - out
     - Target held below the PI request (registered level).
   * - ``timeout_o[d]``
     - out
     - A handshake of the domain is overdue (level).
   * - ``active_o``
     - out
     - Sequencer enabled on the active table (registered level, shown as
       ``STATUS.DVFS_ACTIVE``).

Operating point
---------------

Each domain keeps the following state. The first three fields are what
``dom_state_o`` shows.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - State
     - Reset
     - Meaning
   * - ``R`` (``ratio``)
     - boot ratio
     - Locked ratio. Loaded with the requested ratio in the cycle after
       ``lock`` is seen high.
   * - ``ratio_next``
     - boot ratio
     - The ratio on ``cg_req_o`` while ``f_busy`` is high, else ``R``.
   * - ``f_busy``
     - 0
     - High from the first cycle of the clock request through the cycle in
       which ``lock`` is first seen high.
   * - ``Vc`` (``vcode``)
     - 255
     - Last acknowledged code. Loaded with the requested code in the cycle
       after ``ack`` is seen high. The reset value stands for an unknown
       rail. The current limits take BOOT_VCODE in its place until the
       first acknowledge (see Current limits, Voltage code).
   * - ``Q`` (PI request)
     - boot ratio
     - ``dom_ratio_i[d]`` of the last ``ratio_valid_i``. Kept across disable.
   * - sync phase
     - ``VTOP``
     - Resynchronization progress, see below.

The boot ratio is ``Cfg.BootRatio`` (20 in the default build). The required
code of ratio ``x`` and the top code are

``need(x) = min(A[x] + vf_guard, 255)``

``top = need(63)``

where ``A`` is the active table. Both are computed from ``A`` and
``vf_guard`` in the cycle of use.

Target
------

The target ``T`` of domain ``d`` is evaluated in every cycle, so thermal
requests act at once.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - ``T``
   * - ``dom_floor_i[d]``
     - ``therm_floor``, whatever ``dom_warn_i[d]`` and ``Q`` are
   * - ``dom_warn_i[d]`` only
     - ``min(Q, therm_ceil)``
   * - neither
     - ``Q``

A forced floor above the PI request is a raise like any other.

Handshakes
----------

A channel is settling, idle, requesting or releasing. A channel that is
requesting or releasing is open. A handshake is launched from the idle phase
only, and only when the channel's acknowledge input is low. A channel that is
idle with its acknowledge low is called free.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - ``t``
     - The sequencer decides to launch (rules below).
   * - ``t + 1``
     - ``req`` high with the new code or ratio. Both hold until the
       acknowledge is seen.
   * - ``a`` (first cycle with the acknowledge high, ``a >= t + 1``)
     - The acknowledge is seen.
   * - ``a + 1``
     - ``req`` low. ``Vc`` or ``R`` takes the requested value.
   * - ``z`` (first cycle after ``a`` with the acknowledge low)
     - The acknowledge is seen low.
   * - ``z + 1``
     - The channel is idle and can launch again in this cycle.

Each domain launches at most one handshake per cycle. Launches need
the sequencer running and ``dvfs_en`` high in the cycle of the decision (see
Enable and disable).

The regulator controller and the clock generator must follow the four-phase
order as well. In particular, a request whose ``req`` falls before its
acknowledge (which only a block reset can cause) must be abandoned without
raising the acknowledge for it. The block cannot tell a late acknowledge of
such a request from the acknowledge of its next request, because the
interface carries no tag.

The block also guards against a peer that finishes the dropped request
anyway. After a block reset each channel settles before it becomes idle. The
settle length is ``S = hs_timeout``, or 1 cycle when ``hs_timeout`` is 0, and
``S`` is read in every cycle of the settle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - ``0``
     - First cycle after reset. Both channels of every domain settle.
   * - ``q``
     - Cycle ``0``, or the first cycle after the last cycle with the
       acknowledge high. An acknowledge seen high during the settle restarts
       the count from the cycle after it falls.
   * - ``q + S - 1``
     - Last settle cycle. The acknowledge was low in every cycle from ``q``.
   * - ``q + S``
     - The channel is idle and can launch in this cycle.

A late acknowledge is therefore waited out if it rises within the first
``S`` cycles after reset. A peer that is slower than that is also slower than
the handshake timeout, which the block reports as a fault in normal
operation. A channel settles whatever ``dvfs_en`` is, and it settles only
after a reset, never after a disable. A settling channel is not open, so it
neither counts a handshake age nor keeps the sequencer running.

Decision rules
--------------

In every cycle each domain checks the rules below in order and applies the
first that matches. The floor rule looks only at the clock channel. Every
other rule needs both channels free.

.. list-table::
   :header-rows: 1
   :widths: 8 16 46 30

   * - Rule
     - Sync phase
     - Condition
     - Launch
   * - F
     - ``FBOOT``
     - ``dom_floor_i[d]``, clock channel free, ``Vc >= top``
     - clock to ``therm_floor``
   * - F
     - ``SETTLE``, ``RUN``
     - ``dom_floor_i[d]``, clock channel free, ``therm_floor < R``
     - clock to ``therm_floor``
   * - S1
     - ``VTOP``
     - both free
     - voltage to ``top``
   * - S1
     - ``FBOOT``
     - both free, ``Vc < top``
     - voltage to ``top``
   * - S2
     - ``FBOOT``
     - both free, ``Vc >= top``
     - clock to the boot ratio
   * - S3
     - ``SETTLE``
     - both free
     - voltage to ``need(R)``
   * - 1
     - ``RUN``
     - ``Vc < need(R)``
     - voltage to ``need(R)``
   * - 2
     - ``RUN``
     - ``T > R``, no peak hold, ``Vc < need(T)``
     - voltage to ``need(T)``
   * - 3
     - ``RUN``
     - ``T > R``, no peak hold, no stretch, ``Vc >= need(T)``
     - clock to ``T``
   * - 4
     - ``RUN``
     - ``T < R``
     - clock to ``T``
   * - 5
     - ``RUN``
     - ``T == R``, ``Vc > need(R)``
     - voltage to ``need(R)``

Rule F runs beside an open voltage handshake. This is safe because the rail
is at least ``need(R)`` (``top`` in ``FBOOT``), and a non-decreasing table
makes that at least the minimum of the floor ratio. Rule 1 repairs a rail
left below ``need(R)`` by a guardband raised while the sequencer runs, and
the domain waits for its acknowledge before anything else. A table raised
while the sequencer was disabled is handled before the switch (see Active
table). A domain whose target
is above ``R`` but is held (peak hold, or stretch with the voltage already
up) keeps its raised voltage and waits.

Together the rules keep these invariants once the domain is in ``RUN``: the
acknowledged code is never below ``vf_min_i[R]``, and while ``f_busy`` is high
it is at least the minimum of both ``R`` and ``ratio_next``.

Raise holds
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Hold
     - Condition
   * - Stretch
     - ``dom_stretch_i[d]`` high in the cycle of the decision. Blocks rule 3
       only, so the voltage can still rise ahead of the clock.
   * - Peak
     - ``peak_thr_i[d]`` high now, or in any earlier cycle of the current
       period, or in any cycle of the last complete period. Blocks rules 2
       and 3.

A period ends with the cycle of ``tick_i.period``, which counts to the period
that it ends. Neither hold blocks rules F, S1 to S3, 1, 4 or 5.

``dom_held_o[d]`` is registered. It is high in cycle ``t + 1`` if in cycle
``t`` either ``T < Q``, or ``T > R`` and the stretch or peak hold is active.

Resynchronization
-----------------

After reset the block knows neither the rail nor the clock of a domain, so
the domain starts in phase ``VTOP`` and resynchronizes on the first enable.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Phase
     - Work
     - Leaves
   * - ``VTOP``
     - Voltage to ``top`` (rule S1) once both channels have settled. A
       floor request waits, because the clock ratio is unknown.
     - to ``FBOOT`` when that ``ack`` is seen
   * - ``FBOOT``
     - Voltage to ``top`` again (rule S1) while ``Vc < top``, then clock to
       the boot ratio (rule S2), or to ``therm_floor`` under a floor request
       (rule F)
     - to ``SETTLE`` when ``lock`` is seen
   * - ``SETTLE``
     - Voltage to ``need(R)`` (rule S3)
     - to ``RUN`` when the acknowledge of a voltage handshake is seen in
       ``SETTLE`` (rule S3, or rule P during a raise)
   * - ``RUN``
     - Rules F and 1 to 5
     - only by reset

Until the first lock in ``FBOOT`` the clock of the domain may run at any
ratio, so its rail must cover ``top``. A guardband raised while the
sequencer runs makes ``Vc < top`` possible in ``FBOOT``. The domain then
repeats the top-code handshake before any clock request and stays in
``FBOOT`` while it does so.

A disable in the middle of resynchronization keeps the phase, and the next
enable continues from it. Only a reset returns a domain to ``VTOP``.

Enable and disable
------------------

The sequencer runs from the cycle after ``dvfs_en`` is seen high. After
``dvfs_en`` is seen low, no domain launches a handshake, the open handshakes
run to completion, and the sequencer stops in the cycle after the first
cycle in which no channel of any domain is open. Launches need the
sequencer running and ``dvfs_en`` high in the cycle of the decision. Each
domain keeps ``R``, ``Vc``, ``Q`` and its sync phase across the disable.
``Q`` keeps sampling ``ratio_valid_i`` while the sequencer is disabled.

``active_o`` is high while the sequencer runs, except during the raise
before a table switch. When no rail needs a raise, ``active_o`` rises in
the cycle after ``dvfs_en`` is seen high and falls with the stop.

``dvfs_en`` high for a single cycle starts the sequencer for one cycle and
launches nothing. A ``dvfs_en`` that returns high before the sequencer has
stopped keeps it running, starts no new enable, and launches resume in the
first cycle with both high.

Active table
------------

The sequencer and its rules use an active copy ``A`` of the V/F table, kept
in ``kpc_dvfs_seq``. Management writes go to the programmed table
``vf_min_i`` in ``kpc_cfg``, and register reads return the programmed
table. ``A`` is all zero after reset and changes only at a switch, which
loads the whole programmed table. A switch happens only at an enable, once
every known rail covers the programmed table, so you never see a rail below
the active minimum of its clock, even when you raise the table while DVFS is
disabled.

An enable starts in a cycle with ``dvfs_en`` high while the sequencer is
stopped. From that cycle on, each domain is checked against the programmed
table with ``P(x) = min(vf_min_i[x] + vf_guard, 255)``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Sync phase
     - Domain ready when
   * - ``VTOP``
     - always, because the rail is unknown and the domain launches nothing
       before the switch
   * - ``FBOOT``
     - ``Vc >= P(63)`` and ``req`` of the voltage channel low
   * - ``SETTLE``, ``RUN``
     - ``Vc >= P(R)`` and ``req`` of the voltage channel low

The switch is the first cycle from the start of the enable on with
``dvfs_en`` high and every domain ready. At its end ``A`` takes ``vf_min_i``
of that cycle, and ``active_o`` rises in the next cycle. If every domain is
ready when the enable starts, the switch is that cycle, so ``active_o`` rises
in the cycle after ``dvfs_en`` is seen high.

Between the start and the switch (the raise) the sequencer runs with
``active_o`` low, and a domain applies only these rules:

.. list-table::
   :header-rows: 1
   :widths: 8 16 46 30

   * - Rule
     - Sync phase
     - Condition
     - Launch
   * - F
     - ``FBOOT``
     - as rule F above, and ``Vc >= P(63)``
     - clock to ``therm_floor``
   * - F
     - ``SETTLE``, ``RUN``
     - as rule F above
     - clock to ``therm_floor``
   * - P
     - ``FBOOT``
     - both free, ``Vc < P(63)``
     - voltage to ``P(63)``
   * - P
     - ``SETTLE``, ``RUN``
     - both free, ``Vc < P(R)``
     - voltage to ``P(R)``

The raise only moves rails up and clocks down to the floor, so every rail
stays above ``A`` and, once acknowledged, also covers the programmed table.
A floor lowering in ``SETTLE`` or ``RUN`` keeps the domain ready, because the
table is non-decreasing. If ``dvfs_en`` falls during the raise, the open
handshakes finish, the sequencer stops, ``A`` is unchanged, and the next
enable starts again. The programmed table can be written once ``dvfs_en``
and ``active_o`` are low, so a raise cut by a disable can be followed by
another table.

You can track ``A`` from the ports: it is all zero after reset, and in each
cycle in which ``active_o`` rises, ``A`` is ``vf_min_i`` of the cycle
before. Through the registers, ``STATUS.DVFS_ACTIVE`` shows ``active_o``.
The V/F registers refuse writes while ``DVFS_EN`` or ``DVFS_ACTIVE`` is 1, so
while ``DVFS_ACTIVE`` is 1 the table that you read is ``A``, and ``A`` keeps
it until the next switch. With ``A`` tracked this way the acknowledged code
of a domain is never below ``A`` of its locked ratio, nor of the requested
ratio during a clock handshake, nor of ratio 63 while its clock is unknown,
in any cycle.

Timeout
-------

The age of an open handshake is 0 in the first cycle of its request and
counts up by one per cycle until the channel is idle again, saturating at
65535. ``timeout_o[d]`` is high in every cycle in which a channel of domain
``d`` is open with an age of at least ``hs_timeout``. It is therefore a level
that rises ``hs_timeout`` cycles after the request rose and falls in the cycle
in which the channel is idle again. ``hs_timeout`` of 0 turns the timeout off.
The sequencer keeps waiting after a timeout, and a floor request still lowers
the clock past a silent regulator through rule F.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Floor request while a voltage raise is open
     - Rule F launches the clock handshake to ``therm_floor`` in the same
       cycle. The raise completes, and after the floor lock and the voltage
       release rule 5 lowers the rail to ``need(therm_floor)``.
   * - Floor request while a clock handshake is open
     - The floor waits for that handshake to finish, then rule F fires in the
       first cycle the clock channel is free. The floor ratio is reached
       within two lock times of the request.
   * - Floor request with a silent regulator
     - The clock handshake to the floor completes, the voltage handshake
       stays open with ``timeout_o`` high.
   * - PI strobe while a handshake is open
     - ``Q`` changes at once. The open handshake completes unchanged and the
       next decision uses the new target.
   * - Warn and floor together
     - ``T = therm_floor``.
   * - Target change between the voltage and the clock step of a raise
     - The voltage step completes. The next decision uses the new target, and
       a voltage above need is lowered by rule 5 once ``T == R``.
   * - Enable and disable back to back
     - See Enable and disable.
   * - Floor request during ``VTOP``
     - Waits for the top code to be acknowledged.
   * - Floor request in ``FBOOT`` after a table raise while disabled
       (``Vc < P(63)``)
     - Rule P raises the rail to ``P(63)``. Once it is acknowledged, rule F
       launches the clock to ``therm_floor``, during the raise or after the
       switch.
   * - Reset during a handshake
     - ``req`` falls at once. After reset each channel settles (see
       Handshakes) before any launch, and the domain resynchronizes on the
       next enable.
   * - Late acknowledge of a request dropped by reset
     - If it rises within the first ``S`` cycles after reset, the channel
       settles until it has fallen and then stayed low for ``S`` cycles, and
       the block's first request follows. A later acknowledge is taken for
       the block's next request, which the peer requirement above rules out.

Reset
-----

The block reset clears every request, returns every domain to ``VTOP`` with
the reset values above and drops ``active_o``. During reset no request is
raised. After reset every channel settles for at least ``S`` cycles with its
acknowledge low before its first launch (see Handshakes). A domain enabled in
the first cycle after reset, with both acknowledges low, decides its top-code
launch in cycle ``S`` and raises ``req`` in cycle ``S + 1``.
``vr_req_o.code`` resets to 0 and ``cg_req_o.ratio`` to the boot ratio.
