Formal verification
===================

Three properties of the controller are checked with SymbiYosys at reduced
sizes: the order of the voltage and clock handshakes in ``kpc_dvfs_seq``, the
paced release of the droop levels in ``kpc_droop_resp``, and the conservation
of budget in ``kpc_alloc``. The first two are proved for every depth. The
third is proved for the allocator's domain stage, and its proof for the whole
allocator is not closed (see Allocator conservation). Each proof has its own harness module, which
instantiates the unit with a small configuration struct, constrains the
inputs with immediate ``assume`` statements and checks the unit with
immediate ``assert`` statements. Yosys reads the harness and the RTL through
``read_slang``, which accepts only immediate assertions or a clocked
``assert property`` of one expression, so the harnesses keep to that form.
The same properties are also written as concurrent SVA in three Verilator
testbenches with random stimulus, described at the end.

Every harness holds reset low in its first cycle and leaves it free after
that, so a reset in the middle of a handshake, a droop or an allocation is
part of every proof. A check that depends on the cycle before is disabled
across a reset edge.

Running the proofs
------------------

``make formal`` runs ``dv/formal/run.sh`` and then the property simulations
(``dv/formal/sim/run.sh``). The first script runs the proof tasks
below, three at a time (``FORMAL_JOBS``), prints the result and run time of
each, and fails when any task ends in anything but a pass (a failed proof, an
unreached cover, an error or a timeout). Each task is stopped after
``FORMAL_TIMEOUT`` seconds (540 by default). The work directories and logs
are placed in ``build/formal``. A full run takes at least as long as the
allocator task, which runs to its limit.

The second builds the three property testbenches and runs each on seeds 1, 2
and 3 (``SEEDS``).

Results
-------

The run times below were measured on the shared 8-core build machine with
other jobs running. The sequencer tasks were run with ``sby`` directly. Their
wall times on the loaded machine exceed the 540 s default of
``FORMAL_TIMEOUT``, so raise it when you run them through ``make formal`` on
a busy machine.

.. list-table::
   :header-rows: 1
   :widths: 20 11 26 15 28

   * - Proof and task
     - Engine
     - Configuration
     - Run time
     - Result
   * - ``kpc_dvfs_seq`` ``prove``
     - smtbmc, bitwuzla
     - 1 domain, full 64-entry table
     - 1037 s (305 s of CPU)
     - proved (k-induction, k = 4)
   * - ``kpc_dvfs_seq`` ``prove2``
     - smtbmc, bitwuzla
     - 2 domains, full table
     - 1083 s (453 s of CPU)
     - proved (k-induction, k = 4)
   * - ``kpc_dvfs_seq`` ``cover``
     - smtbmc, bitwuzla
     - 1 domain
     - 87 s
     - every cover reached by step 11
   * - ``kpc_droop_resp`` ``level``
     - abc pdr
     - 1 domain of 4 cores
     - 7 s
     - proved (unbounded)
   * - ``kpc_droop_resp`` ``action``
     - abc pdr
     - 1 domain of 4 cores
     - 4 s
     - proved (unbounded)
   * - ``kpc_droop_resp`` ``cover``
     - smtbmc, yices
     - 1 domain of 4 cores
     - 1 s
     - every cover reached by step 8
   * - ``kpc_alloc`` ``prove``
     - smtbmc, bitwuzla
     - 2 partitions by 2 cores, 1 domain
     - 540 s (limit)
     - not closed, timeout
   * - ``kpc_alloc_dom`` ``prove``
     - smtbmc, bitwuzla
     - 1 domain of 2 cores
     - 51 s
     - proved (k-induction, k = 30)
   * - ``kpc_alloc_dom`` ``cover``
     - smtbmc, bitwuzla
     - 1 domain of 2 cores
     - 8 s
     - every cover reached by step 22

Sequencer ordering
------------------

The harness ``kpc_dvfs_seq_fv`` runs the sequencer with one domain (task
``prove``) or two (task ``prove2``). Every input is free in every cycle,
within these constraints:

* The regulator and the clock generator follow the four-phase protocol and
  nothing more: ``ack`` (``lock``) rises only while ``req`` is high and falls
  only while ``req`` is low, with no bound on the delay. They may start with
  the acknowledge high.
* The 64 entries of the programmed table are free and non-decreasing. The
  table may change in any cycle that follows a cycle with ``dvfs_en`` and
  ``active_o`` both low, as the register file allows, so writes between a
  disable and the next enable are free. ``vf_guard`` holds while the
  sequencer runs (``active_o`` high or a raise before a table switch).
* The PI requests, the thermal ceiling and floor, the warn, floor, stretch
  and peak levels, the period strobe, ``dvfs_en`` and ``hs_timeout`` are free.

The harness tracks the rail and the clock from the acknowledges alone. The
rail is the code of the last voltage request seen with ``ack`` high, and the
clock is the ratio of the last clock request seen with ``lock`` high. While a
voltage request is open, the lowest rail the harness allows is the lower of
the tracked rail and the requested code. A reset makes both unknown, because
a handshake cut by the reset may still complete.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_raise_after_voltage``
     - A clock request above the tracked clock starts only when the rail is
       known and at least ``need(ratio)`` (table minimum plus ``vf_guard``)
       as it was in the decision cycle.
   * - ``a_code_locked``, ``a_code_next``
     - A requested voltage code is never below the active table minimum of
       the tracked clock, nor of the requested ratio while a clock request is
       open.
   * - ``a_switch_volt_up``, ``a_switch_clock_down``
     - While ``active_o`` is low, a new voltage request only raises a known
       rail, and a new clock request only lowers the clock or starts from an
       unknown one.
   * - ``a_rail_active``, ``a_rail_active_next``, ``a_rail_active_unknown``
     - In every cycle, the lowest possible rail is at least the active table
       minimum of the clock (of both ratios during a clock handshake, of
       ratio 63 while the clock is unknown). The harness tracks the active
       table from the ports alone: all zero after reset, and the programmed
       table of the cycle before each rise of ``active_o``.
   * - ``a_rail_locked``, ``a_rail_next``, ``a_rail_unknown_clock``
     - While the table has not changed since reset, the lowest possible rail
       is at least the table minimum of the clock (of both ratios during a
       clock handshake, of ratio 63 while the clock is unknown).
   * - ``a_vr_held``, ``a_cg_held``
     - A request and its code or ratio hold until the acknowledge is seen.
   * - ``a_vr_drop``, ``a_cg_drop``
     - A request falls in the cycle after the acknowledge is seen.
   * - ``a_vr_launch_free``, ``a_cg_launch_free``
     - A request rises only after a cycle with the acknowledge low, and only
       while the sequencer runs.
   * - ``a_req_while_active``, ``a_no_req_in_reset``
     - No request is open while the sequencer is stopped or during reset.
   * - ``a_state_vcode``, ``a_state_ratio``, ``a_state_busy``, ``a_state_next``
     - ``dom_state_o`` shows the acknowledged code and ratio, ``f_busy``
       equals the clock request, and ``ratio_next`` follows the request.

Whether the sequencer runs is read from inside it, because ``active_o``
stays low during the raise before a table switch. The harness also holds
thirteen white-box invariants (``i_*``) that tie the
sequencer's handshake and resynchronization phases to the tracked rail and
clock, for example that the rail is known exactly when the domain has left
``VTOP``, that its active table equals the tracked one and is
non-decreasing, and that during the raise every open request raises the rail
or lowers the clock. They are proved like the assertions above and make the whole set
4-inductive, so the proof is complete for every depth.

Left out: the timeout output, ``dom_held_o``, the decision rules beyond the
ordering they guarantee, and the choice of target. ``vf_guard`` is held
while the sequencer is active. A guard change while active is allowed by the
specification, and with it the guard margin of a resynchronizing domain (not
the table minimum) can be lost.

Paced release
-------------

The harness ``kpc_droop_resp_fv`` runs one domain of four cores. The
requested levels, ``prop_ceil``, the action, ``droop_disp``, the baseline
table and the operating point are free in every cycle. ``hold_time`` is free
but at most 7 and held from reset on. The harness computes the target of
each core from the requested levels as the specification defines it and
keeps its own model of the level, hold count, action register and carry.

Task ``level`` holds the action at Stretch, so that ``stretch_o`` shows the
level, and checks:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_rise_to_target``, ``a_rise_at_once``
     - The level rises only to the target of the cycle before, and a higher
       target is taken in one step.
   * - ``a_fall_by_one``, ``a_fall_below_target``
     - The level falls by exactly one, and only when the target was below it.
   * - ``a_drop_spacing``
     - Two drops of one core are at least ``hold_time`` cycles apart (one
       cycle for a hold time of 0).
   * - ``a_level_model``
     - The level equals the model of the release table in every cycle.

Task ``action`` leaves the action free and checks that ``stretch_o``,
``droop_lim_o`` and ``droop_evt_o`` equal the model's values under the action
and carry rule (``a_stretch_action``, ``a_limit_action``, ``a_event``). Both
tasks check ``dom_stretch_o`` and the outputs during reset. PDR closes both
without help.

Left out: the count thresholds (``thr_o``), hold times above 7 and a hold
time that changes while a core is above level 0.

Allocator conservation
----------------------

The harness ``kpc_alloc_fv`` runs the allocator with two partitions, two
cores and one domain. The register fields it reads, the partition registers,
the core map, the platform limit, the averages and the domain cap are free,
with these constraints:

* The active copies change only on the edge after a period strobe.
* The averages change only with ``avg_valid_i``.
* No strobe comes while ``busy_o`` is high.
* A core maps to partition 0 or 1. At the full size every 3-bit map entry
  names a partition that exists, and the reduced build keeps that property
  (see Known issues).

Every multiplier output is replaced by a free value (``cutpoint``), so the
checks hold whatever the products are. This covers the search levels, the
claims and the residue shares at once, because the specification guarantees
conservation through the remaining-budget registers alone. At each
``done_o`` the harness checks, against the limit L and the domain cap it
recorded at the strobe:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_socket_sum``
     - The partition budgets sum to at most L.
   * - ``a_part_sum``
     - The budgets of the cores of each partition in use sum to at most its
       budget.
   * - ``a_unmapped_zero``
     - A core outside every partition in use has budget 0.
   * - ``a_dom_sum``
     - The domain's core budgets sum to at most its cap.
   * - ``a_done_after_start``
     - No publication without an allocation.

An allocation takes up to about 515 cycles at this size, which is out of
reach of a bounded check from reset, so the proof is attempted by
k-induction with k = 45. That depth covers the core grants and the domain
stage that end every allocation, and white-box invariants (``i_*``) carry
the sums over the long search phases: the limit and cap the harness recorded
equal the allocator's own copies, the search keeps its remaining budget
equal to the phase budget until its grant pass, the grant pass keeps the
remaining budget plus the grants so far equal to the phase budget, the floor
grants plus the floor remainder stay within L until the budgets are summed,
and the budgets stay within L through the core and domain stages. Further
invariants pin the search pipeline for two partitions, keep the core and
domain grant pipelines empty outside their grant states, tie ``busy_o`` and
the sub-unit phases to the allocator phase, and tie the core membership to
the map.

This proof is not closed. Each earlier run ended in an induction
counterexample that started from an unreachable state, and each was removed
by one of the invariants above. The run with the full set does not finish
within the task limit, so ``make formal`` reports the task as a timeout. The
allocator's conservation at the top level therefore rests on the property
simulation below and on the allocator's own testbench, and on the complete
proof of the domain stage.

The domain stage is also proved alone. The harness ``kpc_alloc_dom_fv``
gives ``kpc_alloc_dom`` free guaranteed and surplus parts and a free cap,
held from ``start_i`` to ``done_o``, and checks at ``done_o`` that the core
budgets of the domain sum to at most the cap and that no core receives more
than its guaranteed plus surplus part.

Left out: the accuracy of the search against exact water-filling, the
oversubscription and map-error flags, and the timing of ``done_o``. These
are covered by the allocator's own testbench.

Known issues
------------

The first run of the sequencer proof found a clock handshake started during
resynchronization on a rail below the current table's top code. A domain
that had acknowledged the top code and was disabled before its boot clock
step, with the table then raised while disabled, launched the boot or floor
clock request on the old rail when enabled again. The sequencer now repeats
the top-code voltage handshake in that state before any clock request, and
``a_resync_clock_on_rail`` is proved in tasks ``prove`` and ``prove2``. The
unit testbench replays the case as ``fboot_table_raise``.

A smaller point concerns reduced builds only. With two partitions, a map
entry of 2 to 7 and ``parts_in_use`` of 3 or more, the allocator counts the
core as a member of a partition that does not exist and publishes a non-zero
budget for it (seen in simulation with entry 2 and ``parts_in_use`` 3: both
cores received 16). At the full size of eight partitions every 3-bit entry
names a partition that exists, so this cannot occur there. The allocation
specification does not say how entries of ``NumParts`` or above are treated.
The power estimation specification puts such a core in no partition, and
the allocator could do the same. The harness and the testbench keep the map
below ``NumParts`` and the case is not part of any result.

Property simulation
-------------------

Each proof's properties are repeated as concurrent SVA in a Verilator
testbench in ``dv/formal/sim``, with the harness's trackers and models
rewritten as testbench logic. The testbenches drive random stimulus that
keeps to the proof constraints and count the events they exercise, and each
fails if too few occur.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Testbench
     - Configuration
     - Stimulus per seed
   * - ``tb_kpc_dvfs_seq_sva``
     - 2 domains
     - 200,000 cycles, responders with random delays, table changes while
       disabled, block resets
   * - ``tb_kpc_droop_resp_sva``
     - 1 domain of 4 cores
     - 40 segments of 5,000 cycles from reset, half with the action at
       Stretch, half with random actions
   * - ``tb_kpc_alloc_sva``
     - 2 partitions by 2 cores
     - 300 allocations in every policy, resets during allocations

All three pass on seeds 1, 2 and 3. The allocator testbench also checks that
every allocation publishes within 2,000 cycles.
