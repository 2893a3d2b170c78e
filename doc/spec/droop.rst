Droop response
==============

The droop path turns each core's 63-tap detector code into a clock-stretch
level and a dispatch-slot limit. It has three units. Each of the 32
``kpc_droop_fe`` front ends reduces its core's code to a ones count and
compares it with count thresholds of its domain. ``kpc_droop_resp`` computes
those thresholds, holds a 4-level state per core with paced release and
propagation inside the domain, and drives the stretch pins and the droop
dispatch limit. ``kpc_ramp_lim`` combines the droop limit and the
prediction limit of the core's domain (see Droop prediction) with the slow
limits (peak-current throttle, budget guard, wake from idle) and drives the
dispatch pins.

Every unit runs on the one clock and is reset by the active-low asynchronous
block reset. There is no other reset in the path.

Pipeline and latency
--------------------

Edges are counted from the rising edge that loads a code into the front-end
input register (edge 0). A code driven on ``core_i[c].droop_code`` during the
cycle before edge 0 therefore reaches the pins as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - Register
     - Loaded at edge
   * - Code sampled
     - front-end input register
     - 0
   * - Majority and ones count
     - front-end count register
     - 1
   * - Compare, hysteresis, level, propagation
     - front-end hysteresis state, response level register
     - 2
   * - Stretch at the core pin (own or propagated level)
     - ``stretch_o`` register in ``kpc_droop_resp``
     - 2
   * - Dispatch limit at the core pin
     - ``dispatch_o`` register in ``kpc_ramp_lim``
     - 3

The requirements bound stretch to 3 cycles and dispatch to 4 cycles after the
crossing, and the path meets them with one cycle to spare. The pin values
after edge 2 and edge 3 are the response to that code alone, provided no
other rule (hold timer, action, slow limits) holds them higher.

Ones count
----------

The front end first corrects bubbles with a three-tap majority. Corrected tap
``i`` is the majority of input taps ``i-1``, ``i`` and ``i+1``. The two end
taps have only one neighbour, so tap 0 and tap 62 pass unchanged. The ones
count ``n`` is the number of corrected taps that are 1 (0 to 63, 6 bits).

A larger count means more timing margin. A droop lowers the supply, the
detector's edge travels through fewer taps, and the count falls. All
thresholds below are therefore compared as "count below threshold means
droop".

Count thresholds
----------------

``kpc_droop_resp`` keeps one set of count thresholds per domain
(``thr_o[d]``, type ``droop_thr_t``). Index ``l-1`` of ``enter`` and
``leave`` belongs to level ``l`` (1 to 3). The baseline is the count at zero
margin for the domain's frequency, and it is read from the domain's 16-entry
baseline table.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Baseline index
     - ``ratio / 4`` (ratio bits 5 to 2), so ratios 0 to 3 use entry 0
   * - Baseline ``b``
     - ``baseline_i[d][dom_state_i[d].ratio / 4]`` while ``f_busy`` is 0,
       otherwise the larger of that entry and
       ``baseline_i[d][dom_state_i[d].ratio_next / 4]``
   * - Enter threshold of level ``l``
     - ``b + droop_thr[l-1]`` (7 bits, at most 126, never saturates)
   * - Leave threshold of level ``l``
     - ``min(b + droop_thr[l-1] + droop_hyst, 127)``

``droop_thr`` and ``droop_hyst`` are fields of the domain's registers. The
thresholds are registered. They are recomputed in every cycle, so a change of
the domain's ratio, ``ratio_next``, ``f_busy``, baseline entry,
``droop_thr`` or ``droop_hyst`` in cycle ``t`` is used by the front-end
compares from cycle ``t+1``. Every threshold reads 0 during reset and until
the first clock edge after it.

Because the count never exceeds 63, an enter threshold of 64 or more makes
the level permanently requested while the front end is enabled, and a leave
threshold of 64 or more makes the level impossible to leave. Program
``droop_thr`` so that level 3 has the smallest margin threshold and level 1
the largest. The front end does not require it.

Front end levels and hysteresis
-------------------------------

Each front end holds one hysteresis bit ``h[l]`` per level. In every cycle,
with ``n`` the count register and ``E[l]``, ``X[l]`` the domain's enter and
leave thresholds in that cycle, it computes

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - Active ``a[l]``
     - ``en_i and (n < E[l] or (h[l] and n < X[l]))``
   * - Next hysteresis bit
     - ``h[l]`` loads ``a[l]`` at the clock edge
   * - Requested level ``level_o``
     - the highest ``l`` with ``a[l]`` set, otherwise 0

Both compares are strict. A level is entered when the count is below its
enter threshold and is left when the count is at or above its leave
threshold. The levels are independent, so a level 3 compare alone requests
level 3 even if level 1 is not active. ``level_o`` is combinational from the
count register, the thresholds and the hysteresis bits, and the level
register of ``kpc_droop_resp`` loads it at the same edge as ``h``.

``en_i`` is ``droop_en`` from the global registers. While it is 0 the front
end requests level 0 and clears its hysteresis bits, so a later enable starts
from the enter thresholds. The input and count registers keep running.

Levels and paced release
------------------------

``kpc_droop_resp`` holds a level ``L`` (0 to 3) and a 16-bit hold count
``K`` per core, and a 16-bit release count ``Q`` and a 2-bit round-robin
pointer ``p`` per domain. Core ``c`` belongs to domain ``d = c / 4`` and sits
at position ``c mod 4`` within it. With ``r[c]`` the requested level of core
``c`` in the current cycle:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Domain propagation level ``P[d]``
     - ``min(max of r over the cores of d, prop_ceil)``, 0 when ``prop_ceil`` is 0
   * - Target ``T[c]``
     - ``max(r[c], P[d])``
   * - Hold time ``H``
     - ``hold_time`` of domain ``d`` in the current cycle
   * - Stagger ``S``
     - ``release_stagger`` (global) in the current cycle
   * - Core due
     - ``T < L`` and ``K + 1 >= H``
   * - Domain slot free
     - ``S`` is 0, or ``Q[d] + 1 >= S``
   * - Core granted
     - ``S`` is 0 and the core is due, or the slot is free and the core is
       the first due core of its domain after position ``p[d]`` in
       round-robin order (positions 0 to 3, wrapping)

At every clock edge the first matching row applies to each core.

.. list-table::
   :header-rows: 1

   * - Condition
     - Next ``L``
     - Next ``K``
   * - ``T > L``
     - ``T``
     - 0
   * - ``T = L``
     - ``L``
     - 0
   * - Core due and granted
     - ``L - 1``
     - 0
   * - Core due and not granted (waiting)
     - ``L``
     - ``K``
   * - ``T < L``
     - ``L``
     - ``K + 1``

A higher target is therefore taken at once, even several levels up. Release
steps down exactly one level after ``H`` consecutive cycles with the target
below the level, then counts ``H`` cycles again from zero. With the stagger
off (``S`` of 0) and the target falling to 0 in cycle ``t0`` from level 3,
the level reads 3 in cycles ``t0`` to ``t0+H-1``, 2 from ``t0+H``, 1 from
``t0+2H`` and 0 from ``t0+3H``.
A ``hold_time`` of 0 acts as 1 (one step per cycle), so release never skips
a level. ``K`` is compared with the register value of the current cycle, so
a new ``hold_time`` applies at once, and a value at or below the running
count ends the hold in that cycle.

Propagation uses the requested levels of the front ends, not the held
levels of the other cores. Stopping a request ends its propagation at once,
and every core then releases on its own hold timer.

Release stagger
~~~~~~~~~~~~~~~

With propagation every core of a domain shares one target, so without a
stagger all four cores take their release step in the same cycle. At full
load a step from level 1 to 0 raises four cores by two dispatch slots each
at once, and the power delivery network rings past the new level by about
0.62 of that step. Near the level 1 entry that ring enters level 1 again and
the domain never settles. A domain therefore takes at most one release step
per ``S`` cycles.

The domain's release count ``Q[d]`` restarts at 0 in the cycle after a
granted step and otherwise counts up, saturating at 65535. ``p[d]`` loads the
position of the granted core, and with ``S`` of 0 that of the first due core
after ``p[d]``. In a cycle without a grant ``p[d]`` holds. A
due core that is not granted waits. It keeps its level and its hold count,
so it stays due and steps as soon as the slot is its own, without counting
``H`` again. Only a release step uses the slot. A rise is taken at once
whatever the slot, and ``Q`` and ``p`` do not change with it.

Two release steps of one domain are therefore at least ``S`` cycles apart
(``S`` of 1 allows one step per cycle), a core never steps sooner than ``H``
cycles after its own last change, and it still steps exactly one level at a
time. With ``n = 4`` cores per domain and the target of a core below its
level throughout, consecutive release steps of that core are at most
``max(H + (n - 1) x S, n x S)`` cycles apart, with a ``hold_time`` of 0
counted as 1. The same bound holds from a rise of the core or any other
restart of its hold count to its next step. The second term applies when
``H`` is shorter than ``S``. With ``H = 100`` and ``S = 200`` and four cores
due in cycle 0 with ``p`` at 3, the steps are taken in cycles 0, 200, 400
and 600. Core 0 is due again at cycle 100 but is behind the other three in
round-robin order, so its next step is at cycle 800, which is ``4 x S``.

``S`` of 0 turns the stagger off. Every due core is granted, so the cores of
a domain step together as in a block without the stagger. ``Q`` and ``p``
still count and load, but nothing reads them. A new ``S`` applies at once,
compared with the running ``Q`` like ``H`` with ``K``.

The reset value of ``release_stagger`` is 64 cycles (160 ns). The plant of
the testbench rings at 20 to 40 MHz (10 to 20 cycles a period) with a decay
of about 0.15 of critical damping, so a ring has fallen to about 5% of its
first peak 64 cycles later at 20 MHz and well below that at 40 MHz. Each
step then rings about as far as the step of one core alone, a quarter of the
ring of the unstaggered domain step. A release from level 3 of a domain whose
four cores all wait takes 12 steps, 768 cycles at the reset values.

Because the droop dispatch limit follows the core's level, the stagger
spreads the dispatch rise of the throttle and both actions in the same way.
The prediction release mask of a core starts with its own stretch step, so a
staggered release starts the masks one core at a time.

Droop action
------------

``action`` in the global registers selects what a level drives. The unit
copies it into its own action register ``A`` every cycle, so the unit sees a
new active value one cycle after the global registers show it (two cycles
after the period strobe). Each action is a set of two effects.

.. list-table::
   :header-rows: 1

   * - ``action``
     - Stretch
     - Throttle
   * - Stretch (0)
     - yes
     - no
   * - Throttle (1)
     - no
     - yes
   * - Both (2)
     - yes
     - yes
   * - 3 (reserved)
     - yes
     - yes

Each core also holds a 2-bit carry set ``C`` of effects from earlier
actions, and its effective set is ``M = effects(A) | C``. At every edge, with
``L'`` the next level and ``A'`` the next action (the global field now):

* if ``L'`` is 0, ``C`` clears;
* otherwise, if ``A' != A`` and ``L > 0``, ``C`` loads ``C | effects(A)``;
* otherwise ``C`` holds.

A core that is above level 0 when the action changes therefore keeps the
old effects added to the new ones until its level reaches 0, and then drives
the new action alone. The new action is in force from the change, and no
effect ends without paced release. A core at level 0 in the cycle the change
is seen takes the new action alone, even if its level rises at that same
edge. Several changes during one droop accumulate in ``C``.

Outputs of kpc_droop_resp
-------------------------

All outputs follow from the level, action and carry registers of the same
cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Value
     - Timing
   * - ``stretch_o[c]``
     - ``L`` if ``M`` contains stretch, otherwise 0
     - registered (loaded at the same edge as ``L``, ``A`` and ``C``)
   * - ``droop_lim_o[c]``
     - ``droop_disp[L]`` if ``M`` contains throttle, otherwise 15
     - combinational from the registers, ``droop_disp`` of the current cycle
   * - ``dom_stretch_o[d]``
     - 1 while any core of ``d`` has ``stretch_o`` above 0
     - combinational from the ``stretch_o`` registers
   * - ``droop_evt_o[c]``
     - 1 for the one cycle in which ``L`` is above 0 and was 0 in the cycle
       before
     - registered
   * - ``thr_o[d]``
     - count thresholds, see above
     - registered

``droop_disp[0]`` is driven at level 0 in throttle and both modes, so leave
it at 15 unless you want a standing limit in those modes. ``droop_disp`` is
read combinationally, so a write to it reaches the dispatch pins two edges
later without waiting for a level change.

Dispatch ramp limiter
---------------------

``kpc_ramp_lim`` holds a ramped value ``R`` (4 bits) and a 16-bit ramp count
``J`` per core, a wake-pending bit per core, and per domain a 16-bit stagger
count ``G`` and a round-robin pointer ``p``. Its slow target is

``S[c] = min(peak_thr_i[d] ? throttle_level : 15, max(guard_cap_i[c], 1), idle_i[c] ? wake_level : 15, pred_lim_i[d])``

with ``throttle_level`` and ``wake_level`` from the global registers and
``pred_lim_i[d]`` the prediction limit of the core's domain (see Droop
prediction).
``idle_i`` is the idle flag of ``kpc_pwr_est``, which compares a core's
activity with the threshold scaled by the lowest dispatch limit of its window
(see Power estimation, Idle). A core held at ``wake_level`` that still issues
work therefore leaves idle at its next estimate. A ``guard_cap_i`` of 0 is
treated as 1, because the budget guard may slow a core but must never stop
it. ``throttle_level`` and ``droop_disp`` are used as written, 0 included.
The configuration unit refuses a ``wake_level`` of 0, because an idle core
held at 0 would see a limit of 0 in its next window and leave idle at once.

Wake stagger
~~~~~~~~~~~~

A core leaves idle in the first cycle ``idle_i`` is 0 after a cycle in which
it was 1. It then requests a wake turn in its domain in that cycle and in
every following cycle until it is granted or ``idle_i`` rises again. A
pending request is dropped when ``idle_i`` rises.

In each cycle a domain grants at most one request, and only if ``G + 1 >=
stagger_interval``. The granted core is the first requesting core after
position ``p`` in round-robin order (positions 0 to 3 within the domain,
wrapping). A grant sets ``p`` to the granted position and ``G`` to 0. In a
cycle without a grant ``G`` increments, saturating at 65535. Two grants in
one domain are therefore at least ``stagger_interval`` cycles apart, and
``stagger_interval`` values 0 and 1 both allow one grant per cycle. A core
that requests and is not granted is blocked in that cycle. A core is granted
in its first cycle out of idle if its domain is free.

Ramp
~~~~

At every clock edge the first matching row applies.

.. list-table::
   :header-rows: 1

   * - Condition
     - Next ``R``
     - Next ``J``
   * - ``S < R``
     - ``S``
     - 0
   * - ``S = R`` or the core is blocked
     - ``R``
     - 0
   * - ``ramp_interval`` is 0
     - ``S``
     - 0
   * - ``J + 1 >= ramp_interval``
     - ``R + 1``
     - 0
   * - otherwise
     - ``R``
     - ``J + 1``

A lower target is taken at once, also while blocked. A higher target is
approached by one step after every ``ramp_interval`` consecutive cycles with
the target above ``R`` and the core not blocked. A ``ramp_interval`` of 0
turns pacing off and the target is taken at once. ``ramp_interval`` is
compared as in the hold timer, so a new value applies at once. The wake
ramp counts from the grant cycle, which is the first unblocked cycle.

Output
~~~~~~

``dispatch_o[c]`` loads ``min(R', droop_lim_i[c])`` at every edge, with
``R'`` the next ramped value. It therefore never exceeds the droop limit or
the prediction limit of the cycle before, and it follows the droop limit and
a falling prediction limit within one edge. This holds in every droop
action, because the prediction limit acts on dispatch alone. The droop limit
is not ramped, so a droop release in throttle mode raises the dispatch limit
at the pace of the droop hold time. A prediction release is ramped like the
other slow limits, one slot per ``ramp_interval``. Releasing the prediction
limit of every core of a domain at once would step the domain's current in
one cycle, and that step rings the power delivery network harder than the
load step that the prediction was holding back.

Reset values
------------

.. list-table::
   :header-rows: 1

   * - State
     - Reset value
   * - Front-end input register
     - all ones (count 63, no droop)
   * - Front-end count register
     - 63
   * - Hysteresis bits
     - 0
   * - ``thr_o``
     - 0
   * - Level ``L``, hold count ``K``, carry ``C``
     - 0
   * - Release count ``Q``
     - 65535 (first release step is free)
   * - Release pointer ``p``
     - 3 (position 0 has the first turn)
   * - Action register ``A``
     - Stretch (0)
   * - ``stretch_o``, ``droop_evt_o``
     - 0
   * - Ramped value ``R``, ``dispatch_o``
     - ``DispatchReset`` of the configuration (15 by default)
   * - Ramp count ``J``, wake-pending bits, previous idle
     - 0
   * - Stagger count ``G``
     - 65535 (first grant is free)
   * - Round-robin pointer ``p``
     - 3 (position 0 has the first turn)

While reset is asserted and in the cycle it is released, stretch is 0 and
dispatch is ``DispatchReset``. A reset mid-droop drops every level to 0
without paced release, because the whole block restarts. A core waiting for
the release slot is dropped with the others, and the first release after
reset finds the slot free. ``droop_en``
returns to 0 with the register reset, so no level is requested until
management enables it again.

Coinciding events
-----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Target above the level in the cycle the hold count expires
     - The level rises to the target and ``K`` restarts. The release step
       is not taken.
   * - Target equal to the level in the cycle the hold count would expire
     - No step, ``K`` restarts
   * - Target more than one below the level at expiry
     - The level drops by exactly one
   * - Several cores of a domain due in one cycle, ``S`` above 0
     - The first due core after ``p`` steps. The others wait with ``L``
       and ``K`` held.
   * - Several cores of a domain due in one cycle, ``S`` of 0
     - Every due core steps
   * - Target of a waiting core rises to or above its level
     - The rise row applies. ``K`` restarts, the core no longer waits, and
       it needs ``H`` cycles below its level again before it is due.
   * - Target of a waiting core falls further, still above 0
     - The core keeps waiting and still steps by exactly one level
   * - ``hold_time`` raised above a waiting core's ``K + 1``
     - The core is no longer due and counts ``K`` up again
   * - ``release_stagger`` written while cores wait
     - The new value is compared with ``Q`` from the cycle it is seen
   * - A core rises in the cycle another core of its domain is granted
     - Both take effect. The rise does not use or block the slot.
   * - Action change while cores wait
     - The carry rule applies to each core as in any other cycle. A waiting
       core is above level 0, so it drives the union of the old and new
       actions until it reaches 0.
   * - Own request and propagated level differ
     - The larger is the target. Propagated levels are held and released
       like own levels.
   * - Action change seen in the cycle a level rises from 0
     - The core takes the new action alone
   * - Action change seen in the cycle a level drops to 0
     - The carry clears. Stretch is 0 and the limit is the new action's
       value for level 0 from the next cycle.
   * - Level rises while a carry is set
     - The carry stays until the level reaches 0
   * - ``droop_en`` cleared during a droop
     - Requests go to 0 and levels release through the hold timer
   * - Slow target falls in the cycle a ramp step is due
     - The lower target is taken, ``J`` restarts
   * - Wake grant and ``idle_i`` rising in one cycle
     - ``idle_i`` wins. The core is not requesting, no grant is used.
   * - Several cores of a domain leave idle in one cycle
     - Round-robin order from ``p``, one per ``stagger_interval`` cycles
   * - Core leaves idle while the slow target is not above ``R``
     - It still requests a turn and uses one grant

Registers used
--------------

.. list-table::
   :header-rows: 1

   * - Field
     - Register group
     - Use
   * - ``droop_en``
     - global
     - front-end enable
   * - ``action``
     - global (shadowed)
     - droop action
   * - ``droop_disp[0..3]``
     - global
     - droop dispatch limit per level
   * - ``throttle_level``
     - global
     - dispatch limit while the domain is peak-throttled
   * - ``wake_level``
     - global
     - dispatch limit while the core is idle
   * - ``ramp_interval``
     - global
     - cycles per upward dispatch step, 0 for no pacing
   * - ``stagger_interval``
     - global
     - minimum cycles between wake grants in a domain
   * - ``droop_thr[0..2]``
     - domain
     - margin threshold of levels 1 to 3, in counts above the baseline
   * - ``droop_hyst``
     - domain
     - hysteresis in counts, shared by the three levels
   * - ``hold_time``
     - domain
     - release hold in cycles, 0 acts as 1
   * - ``prop_ceil``
     - domain
     - propagation ceiling, 0 turns propagation off
   * - ``release_stagger``
     - global (``RELEASE_STAGGER``), not shadowed
     - minimum cycles between release steps in a domain, 0 turns the
       stagger off
   * - baseline table
     - domain table (16 entries of 6 bits)
     - zero-margin count per ratio / 4

Ports
-----

.. list-table:: kpc_droop_fe
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``en_i``
     - in
     - logic
     - ``droop_en``
   * - ``code_i``
     - in
     - 63 bits
     - detector code, sampled every edge
   * - ``thr_i``
     - in
     - ``droop_thr_t``
     - count thresholds of the core's domain
   * - ``level_o``
     - out
     - ``level_t``
     - requested level, combinational

.. list-table:: kpc_droop_resp
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``glob_i``, ``dom_i``
     - in
     - register structs
     - fields listed above
   * - ``release_stagger_i``
     - in
     - ``time_t``
     - ``release_stagger``, from ``kpc_cfg``
   * - ``baseline_i``
     - in
     - ``baseline_t`` per domain
     - baseline tables
   * - ``dom_state_i``
     - in
     - ``dom_state_t`` per domain
     - ``ratio``, ``ratio_next``, ``f_busy``
   * - ``req_level_i``
     - in
     - ``level_t`` per core
     - front-end requests
   * - ``thr_o``
     - out
     - ``droop_thr_t`` per domain
     - count thresholds
   * - ``stretch_o``
     - out
     - ``level_t`` per core
     - stretch level at the core pins
   * - ``droop_lim_o``
     - out
     - ``disp_t`` per core
     - droop dispatch limit
   * - ``dom_stretch_o``
     - out
     - 1 bit per domain
     - stretch active in the domain
   * - ``droop_evt_o``
     - out
     - 1 bit per core
     - level left 0

.. list-table:: kpc_ramp_lim
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``droop_lim_i``
     - in
     - ``disp_t`` per core
     - droop dispatch limit
   * - ``pred_lim_i``
     - in
     - ``disp_t`` per domain
     - prediction dispatch limit, from ``kpc_droop_pred``
   * - ``peak_thr_i``
     - in
     - 1 bit per domain
     - peak-current throttle
   * - ``guard_cap_i``
     - in
     - ``disp_t`` per core
     - budget-guard cap
   * - ``idle_i``
     - in
     - 1 bit per core
     - core idle
   * - ``dispatch_o``
     - out
     - ``disp_t`` per core
     - dispatch limit at the core pins

Assertions
----------

The units carry concurrent assertions that a level rises only to its target
and falls by at most one per edge and only when the hold count has expired,
that with the stagger on a domain takes at most one release step per edge
and none while its slot is not free,
that a stretch above 0 appears only at the level and with stretch in the
effective action, that a droop event marks a level leaving 0, that
``dispatch_o`` never exceeds the droop limit or the prediction limit of the
cycle before and equals the least of its limits, and that
the ramped value rises by at most one per ``ramp_interval`` cycles when
pacing is on.
