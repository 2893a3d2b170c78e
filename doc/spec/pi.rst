PI loops and frequency map
==========================

``kpc_pi`` closes one PI loop per partition. Once per control period, after
the allocator has published new budgets, it compares each partition's
granted budget with the partition's measured average power, updates the
loop, and maps the loop output to a frequency ratio. The ratios of the cores
are then folded into one requested ratio per domain and published to
``kpc_dvfs_seq`` as one set. The unit also runs the per-core budget guard,
which lowers the dispatch cap of a core that draws more than its budget.

Every register of the unit is reset by the active-low asynchronous block
reset. After reset every integrator is 0, every guard cap is 15, every
published ratio (``dom_ratio_o``, ``part_ratio_o``) is the boot ratio of the
configuration (20 in the default build), ``busy_o`` and ``ratio_valid_o``
are low, and the hold flags are clear.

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
     - ``period`` snapshots the hold flags and, with ``glob_i.cap_en`` low,
       triggers the ceiling publish. ``window`` steps the budget guard.
   * - ``glob_i``
     - in
     - Fields read: ``cap_en``, ``guard_en``, ``parts_in_use``, ``kp``,
       ``ki``, ``gain_shift``, ``floor_ratio``, ``ceil_ratio``,
       ``guard_margin``.
   * - ``core_map_i[c]``
     - in
     - Partition of core ``c`` (active copy).
   * - ``alloc_done_i``
     - in
     - One-cycle pulse from ``kpc_alloc``. Starts an update.
   * - ``core_budget_i[c]``
     - in
     - Budget of core ``c``, 16 bits, 2^-10 W.
   * - ``part_avg_i[p]``
     - in
     - Average power of partition ``p`` over the last period, 24 bits,
       2^-10 W.
   * - ``core_est_i[c]``
     - in
     - Latest total estimate of core ``c``, 16 bits, 2^-10 W. Read by the
       guard.
   * - ``dom_held_i[d]``
     - in
     - Level from ``kpc_dvfs_seq``. Domain target held below its PI request.
   * - ``peak_thr_i[d]``
     - in
     - Level from ``kpc_cur_lim``. Domain peak-throttled.
   * - ``busy_o``
     - out
     - High from the cycle after ``alloc_done_i`` through the cycle of
       ``ratio_valid_o``.
   * - ``ratio_valid_o``
     - out
     - One-cycle pulse. ``dom_ratio_o`` and ``part_ratio_o`` take their new
       values in this cycle and hold them until the next pulse.
   * - ``dom_ratio_o[d]``
     - out
     - Requested ratio of domain ``d``.
   * - ``part_ratio_o[p]``
     - out
     - Ratio computed for partition ``p`` (status only).
   * - ``guard_cap_o[c]``
     - out
     - Budget guard dispatch cap of core ``c``, 1 to 15.

Number formats
--------------

All loop arithmetic is on integers. You can model it exactly with unbounded
integers, because every internal saturation in the datapath is placed where it
cannot change the result of the steps below.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Quantity
     - Format
     - Definition
   * - Granted budget ``G[p]``
     - unsigned, 21 bits
     - Sum of ``core_budget_i[c]`` over every core with
       ``core_map_i[c] == p``, in 2^-10 W.
   * - Error ``e``
     - signed, 25 bits
     - ``G[p] - part_avg_i[p]``, in 2^-10 W.
   * - Gains ``kp``, ``ki``
     - unsigned, 16 bits
     - Register values, applied as ``kp / 2^s`` and ``ki / 2^s`` with
       ``s = gain_shift`` (0 to 31).
   * - Proportional term ``P``
     - signed
     - ``floor(kp * e / 2^s)``, an arithmetic right shift of the exact
       product (rounds toward minus infinity).
   * - Integral step ``D``
     - signed
     - ``floor(ki * e / 2^s)``, rounded the same way.
   * - Integrator ``I[p]``
     - unsigned Q1.16, 0 to 65536
     - 65536 stands for 1.0.
   * - Output ``u[p]``
     - unsigned Q1.16, 0 to 65536
     - 65536 stands for 1.0.

A gain pair of ``kp = 64``, ``s = 0`` therefore moves the output through its
full range for an error of 1 W (1,024 LSB).

Loop update
-----------

The update of partition ``p`` follows these steps in order. ``clamp(x)``
limits ``x`` to 0 to 65536.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operation
   * - 1
     - ``e = G[p] - part_avg_i[p]``
   * - 2
     - ``P = floor(kp * e / 2^s)``, ``D = floor(ki * e / 2^s)``
   * - 3
     - ``Ic = clamp(I[p] + D)``
   * - 4
     - ``v = P + Ic``. The loop is wound up if ``v > 65536`` and ``e > 0``.
   * - 5
     - ``hold = (H[p]`` or wound up``) and e > 0``. ``I[p]`` becomes ``I[p]``
       if ``hold``, else ``Ic``.
   * - 6
     - ``u[p] = clamp(P + I[p])`` with the value of ``I[p]`` from step 5.
   * - 7
     - ``ratio[p] = floor_ratio + floor((u[p] * span + 32768) / 65536)``,
       where ``span = ceil_ratio - floor_ratio`` if ``ceil_ratio`` is above
       ``floor_ratio`` and 0 otherwise. The rounding is half up, so
       ``u = 65536`` gives exactly ``ceil_ratio`` and ``u = 0`` gives
       ``floor_ratio``.

A partition is in use when its index is below ``parts_in_use``. A partition
not in use runs no loop. Its integrator is set to 0, its output to 0 and its
ratio to ``floor_ratio``, so it starts from 0 when it is taken into use.

Hold flags
----------

The integrator of a partition must not integrate power that a throttle holds
down, because that power is not spare budget. The unit therefore keeps three
sets of sticky flags over each control period. A hold stops only upward
steps. With a negative error the integrator always steps down, to 0 at the
lowest, so a partition whose cores are throttled and still over budget keeps
lowering its ratio until it runs within budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flag
     - Set in any cycle in which
   * - Domain held, domain ``d``
     - ``dom_held_i[d]`` is high
   * - Domain peak-throttled, domain ``d``
     - ``peak_thr_i[d]`` is high
   * - Core guarded, core ``c``
     - ``guard_cap_o[c]`` is below 15

The flags collect from the cycle after one ``tick_i.period`` through the cycle
of the next one, inclusive. In the strobe cycle they are copied into a
snapshot and cleared. The hold of partition ``p`` for the update that follows
is

``H[p]`` = OR, over every core ``c`` with ``core_map_i[c] == p``, of the
snapshot flags of core ``c`` and of its domain ``c / 4`` (held or
peak-throttled).

``core_map_i`` is read during the update, so the map active after the
boundary decides which domains belong to a partition.

Frequency map and domain request
--------------------------------

After the last partition, the unit forms one request per core and one per
domain.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Value
   * - Core ``c``
     - ``ratio[core_map_i[c]]`` if that partition is in use, else
       ``floor_ratio``
   * - Domain ``d``
     - The largest request of cores ``4d`` to ``4d + 3``

All domain requests and all partition ratios change together in the cycle of
``ratio_valid_o``, so the sequencer never sees a half-updated set.

Update timing
-------------

Partitions are updated one at a time through one shared multiplier. With
``alloc_done_i`` high in cycle ``t``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycles
     - Work
   * - ``t + 1`` to ``t + 32``
     - Granted budgets and partition holds, one core per cycle (core ``k`` in
       cycle ``t + 1 + k``)
   * - ``t + 33`` to ``t + 112``
     - Loop updates, 10 cycles per partition, partition 0 first
   * - ``t + 113``
     - Domain requests formed
   * - ``t + 114``
     - ``ratio_valid_o`` high, new ratios on the outputs, ``busy_o`` high
       for the last time

The latency is ``NumCores + 10 * NumParts + 2`` cycles in general. The
inputs ``core_budget_i``, ``part_avg_i`` and ``core_map_i`` must hold from
``alloc_done_i`` until ``ratio_valid_o``, which the timing contract of the
allocator and the estimator gives. The gains, ``gain_shift``,
``parts_in_use`` and the ratio limits are read during the update. An
``alloc_done_i`` that arrives while ``busy_o`` is high is ignored and flagged
by an assertion.

Capping disabled
----------------

With ``cap_en`` low in the cycle of ``tick_i.period`` (cycle ``t``), no loop
runs. In cycle ``t + 1`` the unit sets every integrator and output to 0 and
reads ``ceil_ratio``. In cycle ``t + 2`` ``ratio_valid_o`` is high with that
ceiling on every ``dom_ratio_o`` and ``part_ratio_o``. ``busy_o`` is high in
both cycles. The publish repeats at every period strobe while ``cap_en`` stays
low. A strobe with ``cap_en`` low while an update is still running starts
no publish, and an ``alloc_done_i`` in the same cycle as such a strobe starts
a normal update instead of the publish. The strobe still copies the hold
flags into the snapshot and clears them, as every strobe does (see Hold
flags).

Budget guard
------------

The guard protects a tenant whose cores share a domain with a tenant at a
higher ratio. It acts on the cycle of every ``tick_i.window``, on all cores
at once, and the new caps show on ``guard_cap_o`` in the following cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition (``E = core_est_i[c]``, ``B = core_budget_i[c]``,
       ``M = guard_margin``)
     - New cap
   * - ``guard_en`` low
     - 15 (applied in every cycle, not only on the window strobe)
   * - ``E > B + M`` (17-bit sum, no wrap)
     - cap minus 1, never below 1
   * - ``E < B``
     - cap plus 1, never above 15
   * - otherwise
     - unchanged

The lowest cap is 1 rather than 0, so a guarded core keeps running and its
estimate can fall below its budget again. The guard compares with the last
published budgets, also while capping is disabled.
