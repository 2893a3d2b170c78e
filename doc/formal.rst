Formal verification
===================

Six properties of the controller are checked with SymbiYosys at reduced
sizes: the order of the voltage and clock handshakes in ``kpc_dvfs_seq``, the
paced release of the droop levels in ``kpc_droop_resp``, the averages, release
masks and prediction level of ``kpc_droop_pred``, the conservation
of budget and the guarantees in ``kpc_alloc``, the split of the socket limit
between two dies in ``kpc_d2d_split`` and the reservation rules of the
exchange primary in ``kpc_d2d_pri``. All six are proved for every depth,
the sequencer, the allocator and the split in several tasks that compose
(see Sequencer ordering, Allocator conservation and Exchange split).
Each proof has its own harness module, which
instantiates the unit with a small configuration struct, constrains the
inputs with immediate ``assume`` statements and checks the unit with
immediate ``assert`` statements. Yosys reads the harness and the RTL through
``read_slang``, which accepts only immediate assertions or a clocked
``assert property`` of one expression, so the harnesses keep to that form.
The same properties are also written as concurrent SVA in six Verilator
testbenches with random stimulus, described at the end.

Every harness holds reset low in its first cycle and leaves it free after
that, so a reset in the middle of a handshake, a droop or an allocation is
part of every proof. A check that depends on the cycle before is disabled
across a reset edge.

Running the proofs
------------------

``make formal`` runs ``dv/formal/run.sh`` and then the property simulations
(``dv/formal/sim/run.sh``). The first script runs the proof tasks
below, three at a time (``FORMAL_JOBS``), prints the result, wall time and
CPU time of each, and fails when any task ends in anything but a pass (a
failed proof, an unreached cover, an error or a timeout). Each task is
stopped after ``FORMAL_TIMEOUT`` seconds (900 by default). The CPU time is
that of the task's whole process tree, solvers included, counted by
``dv/formal/cpu_time.py``. It is the time the task needs on one free core,
which the wall time on a shared machine overstates. The work directories and
logs are placed in ``build/formal``.

The second builds the six property testbenches, with ``SIM_BUILD_JOBS``
compiler jobs (4 by default), runs each on seeds 1, 2 and 3 (``SEEDS``), and
prints the CPU time of every build and run.

Results
-------

The CPU times below were measured on the shared 8-core build machine at a
load of 11 to 19, in two pairs of runs of ``dv/formal/run.sh``. In each pair
the tasks as they were before the run-time work ("before") and the present
tasks ("after") ran side by side with ``FORMAL_JOBS=1``, each pinned to a
core of its own (``taskset -c 4`` and ``taskset -c 5``, swapped for the
second pair), so that both saw the same load. The two figures of a cell are
the two pairs. The figures of the split sequencer proof are given task by
task in the order of the first column, with a semicolon between the pairs. A
name in parentheses is the engine a task had before, where it changed. Only
times measured side by side compare. The same task varies by up to a third
from one run to the next on this machine (``serial``, which did not change,
took 85 s and 117 s in the first pair), and under a heavy load a task takes
several times the CPU time it takes on a quiet machine. Every task passed in
all four runs, and every cover was reached at the same step before and
after.

The ``kpc_droop_resp`` tasks gained the release slot after these runs. Their
after figures come from one run of each task with ``FORMAL_TIMEOUT`` at 900 s,
``level`` and ``bound`` side by side and the others after them, at a load of
about 8 to 14, and are not side by side with the before figures.

The tasks took 697 s and 725 s of CPU together before and 496 s and 516 s
after, without the release slot. A run of the whole script with ``FORMAL_JOBS=2`` pinned to two cores
(``taskset -c 4,5``) took 588 s of CPU and 1,030 s of wall time before, at a
load of about 20, and 524 s and 531 s after, at a load of about 16.

.. list-table::
   :header-rows: 1
   :widths: 20 16 20 16 14 14

   * - Proof and task
     - Engine
     - Configuration
     - CPU before
     - CPU after
     - Result
   * - ``kpc_dvfs_seq`` ``order``, ``active``, ``kept``
     - smtbmc, bitwuzla, bit-vector state
     - 1 domain, full 64-entry table
     - 139 s, 140 s (one task ``prove``, smtbmc, bitwuzla, k = 3)
     - 7, 47, 13; 5, 51, 13 s
     - proved (k-induction, k = 1)
   * - ``kpc_dvfs_seq`` ``order2``, ``active2_0``, ``active2_1``,
       ``kept2_0``, ``kept2_1``
     - smtbmc, bitwuzla, bit-vector state
     - 2 domains, full table
     - 252 s, 275 s (one task ``prove2``, smtbmc, bitwuzla, k = 4)
     - 13, 46, 44, 15, 18; 13, 51, 52, 14, 17 s
     - proved (k-induction, k = 1)
   * - ``kpc_dvfs_seq`` ``cover``
     - smtbmc, yices
     - 1 domain
     - 16 s, 11 s (bitwuzla)
     - 3 s, 3 s
     - every cover reached by step 11
   * - ``kpc_droop_resp`` ``level``
     - abc pdr
     - 1 domain of 4 cores, hold time and stagger up to 7
     - 3 s, 3 s (without the release slot)
     - 21 s
     - proved (unbounded)
   * - ``kpc_droop_resp`` ``bound``
     - abc pdr
     - 1 domain of 4 cores, hold time up to 7, stagger up to 3
     - new
     - 119 s
     - proved (unbounded)
   * - ``kpc_droop_resp`` ``action``
     - abc pdr
     - 1 domain of 4 cores, hold time and stagger up to 7
     - 2 s, 3 s (without the release slot)
     - 12 s
     - proved (unbounded)
   * - ``kpc_droop_resp`` ``cover``
     - smtbmc, yices
     - 1 domain of 4 cores, hold time and stagger up to 7
     - 1 s, 1 s (without the release slot)
     - 1 s
     - every cover reached by step 8
   * - ``kpc_droop_pred`` ``prove``
     - abc pdr
     - 1 domain of 4 cores
     - 2 s, 2 s
     - 2 s, 2 s
     - proved (unbounded)
   * - ``kpc_droop_pred`` ``rules``
     - smtbmc, bitwuzla
     - 1 domain of 4 cores
     - 7 s, 9 s (yices)
     - 7 s, 8 s
     - proved (k-induction, k = 1)
   * - ``kpc_droop_pred`` ``cover``
     - smtbmc, yices
     - 1 domain of 4 cores
     - 2 s, 2 s
     - 2 s, 2 s
     - every cover reached by step 11
   * - ``kpc_alloc`` ``phases``
     - smtbmc, yices, bit-vector state
     - 2 partitions by 2 cores, 1 domain, stages as contracts
     - 42 s, 40 s (yices)
     - 32 s, 38 s
     - proved (k-induction, k = 1)
   * - ``kpc_alloc`` ``serial``
     - smtbmc, yices
     - as ``phases``, with its checks assumed
     - 85 s, 118 s
     - 117 s, 113 s
     - proved (k-induction, k = 1)
   * - ``kpc_alloc`` ``surplus``
     - smtbmc, yices
     - as ``phases``, with the checks of ``phases`` and ``serial``
       assumed
     - 107 s, 82 s
     - 95 s, 99 s
     - proved (k-induction, k = 1)
   * - ``kpc_alloc`` ``prove``
     - smtbmc, yices, bit-vector state
     - as ``phases``, with the checks of the three tasks above assumed
     - 10 s, 11 s (yices)
     - 6 s, 6 s
     - proved (k-induction, k = 1)
   * - ``kpc_alloc`` ``cover``
     - smtbmc, yices, bit-vector state
     - as ``phases``
     - 9 s, 6 s (yices)
     - 7 s, 7 s
     - every cover reached by step 22
   * - ``kpc_alloc_search`` ``prove``
     - smtbmc, yices
     - 2 partitions
     - 4 s, 3 s (bitwuzla)
     - 2 s, 2 s
     - proved (k-induction, k = 4)
   * - ``kpc_alloc_search`` ``cover``
     - smtbmc, yices
     - 2 partitions
     - 3 s, 2 s (bitwuzla)
     - 1 s, 1 s
     - every cover reached by step 16
   * - ``kpc_alloc_core`` ``prove``
     - smtbmc, bitwuzla
     - 2 partitions by 2 cores
     - 4 s, 5 s
     - 4 s, 5 s
     - proved (k-induction, k = 4)
   * - ``kpc_alloc_dom`` ``prove``
     - smtbmc, bitwuzla
     - 1 domain of 2 cores
     - 4 s, 4 s
     - 5 s, 4 s
     - proved (k-induction, k = 4)
   * - ``kpc_alloc_dom`` ``cover``
     - smtbmc, yices
     - 1 domain of 2 cores
     - 5 s, 8 s (bitwuzla)
     - 3 s, 3 s
     - every cover reached by step 22

Nearly all of the time of a proof task goes into one solver call, the
induction step, and the time of that call depends on the solver and on the
encoding of the model in ways that no rule predicts. Each task therefore
keeps the combination that was fastest side by side. The bit-vector state
encoding (``smtbmc --stbv``) with yices took 33 to 39 s on ``phases``
against 44 to 47 s with the default encoding, and 6 to 8 s on ``kpc_alloc``
``prove`` against 13 to 14 s, but 408 s on ``surplus`` against 102 s, and
``serial`` was stopped after more than 190 s. With bitwuzla it was faster on
every sequencer task that was compared (42 to 58 s against 55 to 68 s on
``active``, 45 to 50 s against 58 to 66 s on ``active2_1``). Yices took 3 to
4 s on the sequencer ``cover`` task against 14 to 17 s for bitwuzla, and 3 s
on the domain stage ``cover`` task against 7 to 8 s.

These were slower and were not kept, each measured once: boolector on
``phases`` (stopped after 336 s), abc pdr on ``phases`` (stopped after 185
s), bitwuzla on ``phases`` (100 s) and on ``kpc_alloc`` ``prove`` (117 s),
yices restarted for every check (``--noincr``, 40 s on ``phases``), the
model synthesized to gates (``--syn``, 113 s on ``phases``), yices without
unrolling (21 s on ``phases`` but stopped after 446 s on ``surplus``), and
yices on the sequencer tasks (21 s on ``order``, 100 s on ``order2``, and
stopped after 383 s on the one-domain proof as a single task on the
bit-vector encoding). Earlier runs had found abc pdr on the one-domain
sequencer proof and bitwuzla on ``serial`` slower as well.

Splitting the allocator tasks further would not pay. In ``serial`` and
``surplus`` nearly all of the time goes into one check each
(``i_serial_sum`` and ``i_surplus_sum``), and the other checks of these
tasks close in under a second once it is assumed. The cover tasks stop as
soon as every cover is reached, so a lower cover depth would not save time.

The longest task, ``serial``, needs about 85 to 120 s of CPU. The default
``FORMAL_TIMEOUT`` of 900 s leaves room for a loaded machine, on which the
wall time was up to three and a half times the CPU time in these runs.

The property simulations did not change. Their four builds took 44 s of CPU
without a compiler cache at a load of about 20 and 56 s at a load of about
16, and 22 s with an empty ``ccache`` (``OBJCACHE=ccache``), because the
Verilator runtime compiled for the first testbench is then taken from the
cache by the other three, which take about 3 s each. The twelve runs take
3.5 to 4 s. Sharing one build between the four testbenches would save little
more than these 3 s builds, so they stay apart.

A task cannot be split into property groups that each assume the others one
cycle late, as a way to run them in parallel. SymbiYosys moves every delayed
assumption to the current cycle (``chformal -assume -early``) before the
solver sees it, which turns such a split into a circular argument that
proves anything.

Sequencer ordering
------------------

The harness ``kpc_dvfs_seq_fv`` runs the sequencer with one domain (tasks
``order``, ``active`` and ``kept``) or two (tasks ``order2``, ``active2_0``,
``active2_1``, ``kept2_0`` and ``kept2_1``). Every input is free in every
cycle, within these constraints:

* The regulator and the clock generator follow the four-phase protocol and
  nothing more: ``ack`` (``lock``) rises only while ``req`` is high and falls
  only while ``req`` is low, with no bound on the delay. The acknowledge may
  rise in the first cycle with ``req`` high and fall in the first cycle with
  ``req`` low, and the cover task reaches both on each channel. They may
  start with the acknowledge high.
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
or lowers the clock. They are proved like the assertions above and make the
whole set 1-inductive, so every task runs k-induction at depth 1 and the
proof is complete for every depth.

The checks are proved in three groups, and each task assumes the groups
proved before it, in the same way as the allocator proof:

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Tasks
     - Prove
     - Assume
   * - ``order``, ``order2``
     - The white-box invariants, ``a_resync_clock_on_rail`` and every
       assertion of the table above except the six below
     - Nothing beyond the constraints
   * - ``active``, ``active2_0``, ``active2_1``
     - ``a_rail_active``, ``a_rail_active_next``, ``a_code_locked`` and
       ``a_code_next`` of one domain
     - The checks of ``order``
   * - ``kept``, ``kept2_0``, ``kept2_1``
     - ``a_rail_locked`` and ``a_rail_next`` of one domain
     - The checks of ``order`` and ``active`` for every domain

A two-domain task of the last two groups proves the checks of one domain
(the suffix, set through the parameter ``CheckDom``) and leaves out the
other domain's checks of its group, which its induction does not need. No
group assumes a group proved after it, so in the first cycle in which any
check failed, the failing check of the earliest group would contradict the
proof of its task. Every check is still proved under the same constraints.
The split pays because the solver spends nearly all of its time on the four
rail checks against the active table, and closes them faster one domain at
a time with the other checks assumed.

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
but at most 7 and held from reset on. ``release_stagger`` is free in every
cycle but at most 7, and once it is 0 it stays 0. The specification does not
say which position the release pointer loads when the stagger is off and
several cores step in one cycle, so the harness never turns the stagger on
after such a cycle. The harness computes the target of each core from the
requested levels as the specification defines it and keeps its own model of
the level, hold count, release count, release pointer, action register and
carry.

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
     - The level equals the model of the release table and the release slot
       in every cycle.
   * - ``a_slot_one``
     - With the stagger above 0 in the cycle before, at most one core of the
       domain drops at an edge.
   * - ``a_slot_spacing``
     - Two release steps of the domain are at least the stagger of the cycle
       before the second one apart.

Task ``bound`` holds the action at Stretch as well and checks
``a_release_bound``. After a release step of a core, while its target stays
below its level and the stagger does not change, the core steps again within
``max(H + 3 x S, 4 x S)`` cycles, with a hold time of 0 counted as 1. The
task sets the largest stagger to 3 (``StaggerMax``), so the bound is at most
16 cycles and both terms of it occur. The harness counts the cycles since
each core's last step in 6 bits. With staggers up to 7 the same check took
430 s of CPU once together with task ``level``, and alone it was stopped at
the 900 s time limit after 713 s of CPU, so it has its own task at the
smaller size.

Task ``action`` leaves the action free and checks that ``stretch_o``,
``droop_lim_o`` and ``droop_evt_o`` equal the model's values under the action
and carry rule (``a_stretch_action``, ``a_limit_action``, ``a_event``). All
three tasks check ``dom_stretch_o`` and the outputs during reset. PDR closes
them without help, so each proof holds for every depth.

Task ``cover`` reaches a paced drop, a release to 0, a carried action, two
cores waiting for the slot, a step of position 3 with position 0 due at a
stagger of 1, and a second step of a core at exactly its bound.

Left out: the count thresholds (``thr_o``), hold times and staggers above 7,
the bound for staggers above 3, a hold time that changes while a core is
above level 0, and a stagger turned on again after it was 0. The unit
testbench and the property simulation check these with larger values.

Droop prediction
----------------

The harness ``kpc_droop_pred_fv`` runs one domain of four cores. The slot
counts, the dispatch limits and stretch levels at the pins, the locked ratio,
the enable, both shifts (legal or not), ``pred_mask``, ``pred_disp``,
``pred_thr`` and ``pred_entry`` are free in every cycle. The harness has two
sets of checks. Task ``prove`` checks the level from the ports, and task
``rules`` checks every rule of the specification's averages, release mask,
rise and level table one cycle at a time. Task ``cover`` reaches the
interesting cases of both.

Prediction level
~~~~~~~~~~~~~~~~

In task ``prove``, ``pred_hold`` is free but at most 7 and held from reset
on, and the harness sees only the ports. It counts the cycles for which the
level has held its value and records whether the domain was quiet (disabled
or at entry level 0, so never over the threshold) in every one of them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_rise_to_entry``, ``a_rise_enabled``, ``a_rise_bound``
     - The level rises only to the entry level of the cycle before and only
       while enabled, and it is never above the larger of the level and the
       entry level of the cycle before.
   * - ``a_rise_reach``
     - The level never rises at a threshold of 960 or more in the cycle
       before. A domain rise is at most 15 whole slots per core, 60 for the
       four cores, so it cannot pass 16 * 60.
   * - ``a_fall_by_one``, ``a_fall_spacing``
     - The level falls by exactly one, and only after it has held for the
       hold time (one cycle for a hold time of 0).
   * - ``a_fall_on_time``
     - A level above 0 that has been quiet since it was reached falls after
       exactly the hold time.
   * - ``a_limit``, ``a_event``, ``a_reset_quiet``
     - ``pred_lim_o`` is 15 at level 0 and the ``pred_disp`` entry of the
       level above it, ``pred_evt_o`` marks the cycles in which the level
       leaves 0, and both read their reset values during reset.

PDR closes the task without help.

Prediction rules
~~~~~~~~~~~~~~~~

Task ``rules`` is read with ``KPC_FV_RULES`` defined, which swaps the level
checks above for the ones below and leaves ``pred_hold`` free in every
cycle. The harness reads the registers that the specification names from
the unit: the input register ``a``, the pin history of the mask rules, the
mask counts ``m``, the accumulators ``F`` and ``S``, the domain rise ``R``
and the hold count ``K``. In each cycle it computes their next values by the
formulas of the specification, in wide enough arithmetic that no sum wraps,
and checks them one edge later. The checks of the averages hold while the
shifts of the updating cycle are legal (``kf`` 0 to 4, ``ks`` 1 to 8 and
above ``kf``), because the register block refuses any other write. Every
other check holds for any shift.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_reset_state``, ``a_input_register``
     - ``F``, ``S``, ``m``, ``R`` and ``K`` read 0 during reset and in the
       cycle after it. The input register and the pin history hold the pins
       of the cycle before, and 0, 15, 0 and 0 after reset.
   * - ``a_mask_step``
     - ``m`` loads ``pred_mask`` on a start by the limit rise of a core that
       used every slot of the old limit, a stretch fall or a ratio rise, and
       otherwise counts down to 0.
   * - ``a_fast_step``, ``a_slow_step``
     - ``F' = F + a - (F >> kf)`` exactly. ``S'`` follows the same rule with
       ``ks``, or is ``min(F' << (ks - kf), 4095)`` after a masked update.
       Neither register wraps.
   * - ``a_fast_up``, ``a_fast_down``, ``a_fast_rest``
     - Below its rest band on ``a``, ``F`` rises and stops at ``a * 2^kf``
       at the most. Above the band it falls and stops at ``a * 2^kf`` at the
       least. In the band it does not change.
   * - ``a_slow_up``, ``a_slow_down``, ``a_slow_rest``
     - The same for an unmasked ``S`` with ``ks``.
   * - ``a_fast_bound``, ``a_fast_above``, ``a_slow_bound``,
       ``a_slow_above``, ``a_slow_load_bound``
     - An accumulator below ``16 * 2^k`` stays below it, and one above it
       falls. A masked ``S`` is below its bound whenever ``F'`` is below
       its own.
   * - ``a_masked_rise``
     - After a masked update the rise of the core is 0 while the shifts
       hold, so a masked core adds nothing to ``R``.
   * - ``a_dom_rise``
     - ``R`` is the sum over the cores of ``min(F >> kf, 15) - min(S >> ks,
       15)`` of the cycle before.
   * - ``a_level_step``, ``a_count_step``
     - The level and ``K`` follow the table of the specification, with
       ``over = pred_en and pred_entry != 0 and 16 * R > pred_thr`` and a
       hold time of 0 acting as 1.

The three settle checks are the review finding on averages that stall short
of a constant input (DR-14 in the design review) in the form of a proof. On
a constant slot count with constant shifts, each accumulator of an unmasked
core moves closer to the rest band in every cycle and never past its edge,
so it reaches the band and then stays there exactly. ``f`` and ``s`` are then both
the slot count, and ``a_dom_rise`` gives a rise of exactly 0. The checks
carry no bound on how many cycles the settling takes. An accumulator that
stops short of the band fails ``a_fast_up``. A copy of the unit with the
update of the finding (``F += ((a << kf) - F) >> kf``) fails it 4 cycles
after reset, with the step checks taken out.

Every check compares one edge of the unit with the rules applied to its
state, so the set is 1-inductive and k-induction at depth 1 proves it for
every depth. PDR had not closed the set after 5 minutes.

Covers
~~~~~~

The cover task reaches a rise from 0 to level 3, a rise from level 1 to 3,
a rise at a threshold of 959 (every core 15 slots up), a release while
disabled, a release on time from level 3 and a second drop with a hold time
of 3. It also reaches an ``F`` that settles from above, an ``F`` and an
unmasked ``S`` above the bound of a lowered shift, a masked load of ``S``
and a masked load saturated at 4095.

Left out: hold times above 7 and a hold time that changes while a level is
held in task ``prove`` (task ``rules`` checks the table for any hold time),
the averages under illegal shifts, and a bound on the settling time. Task
``rules`` reads the unit's registers by name, so a renamed register breaks
the harness rather than the proof.

Allocator conservation
----------------------

The allocator is proved in four parts at 2 partitions, 2 cores and 1
domain: one proof for each of its three pipelined stages (the partition
search, the core stage and the domain stage) and one for the allocator
around them, in which the stages are black boxes. Together they prove this
statement about every publication (``done_o``), where L is the limit, C the
domain cap and S the sustained-limit power recorded at the strobe, R_u the
power reserved for cores outside every partition, Q the sum of the
guaranteed parts from the core phase, d_p the effective demand, g_p the
guarantee and k_p the cap:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``a_socket_sum``
     - The partition budgets plus R_u sum to at most L.
   * - ``a_guarantee``
     - When the floor claims c_p fit in L, every partition budget is at
       least its claim, c_p = min(d_p, g_p) (also at most k_p in hard-cap
       mode).
   * - ``a_part_sum``
     - The budgets of the cores of each partition in use sum to at most its
       budget.
   * - ``a_unmapped_zero``
     - A core outside every partition in use has budget 0. This includes a
       core whose map entry names a partition that does not exist.
   * - ``a_dom_sum``
     - The domain's core budgets sum to at most max(C, min(Q, max(C, S))),
       the bound of the three cases of the domain cap rule.
   * - ``a_done_after_start``
     - No publication without an allocation.

The core map, ``core_leak_i``, ``core_avg_i`` and ``dom_sust_pwr_i`` are
free. Every product is free as well, so the proofs hold whatever the
multipliers return. The search and core stages take their products from the
multiplier that ``kpc_alloc`` shares between them, so their harnesses drive
the product input freely, and the allocator and domain harnesses replace
every multiplier output by a free value (``cutpoint``). This covers the
search levels, the claims, the residue shares and the domain water levels,
because each stage hands out budget through remaining-budget registers
alone. The domain stage indexes the cores of a domain with a shift, so the
cut leaves its operand selection intact.

Stage contracts
~~~~~~~~~~~~~~~

Each stage proof assumes what the allocator gives the stage and proves what
the stage returns. The allocator proof asserts the first and assumes the
second, on the same signals in the same cycle. The search contract is
stated on the grants as they stream out. Both harnesses record them in the
same way: the grant of each partition, which partitions have a grant, and
what the budget less the grants so far leaves, all cleared by a start.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Stage
     - Given (asserted by ``kpc_alloc_fv``)
     - Returned (assumed by ``kpc_alloc_fv``)
   * - Search
     - A start only while idle and never with ``clear_i``. Budget, shift,
       claims, weights, floor flag and claim shift held while running,
       shift at most 24.
     - A grant only while running, for a partition that exists and has no
       grant yet, and at most what the budget less the earlier grants
       leaves. At ``done_o`` every partition has its grant, ``remain_o`` is
       what is left, ``fit_o`` is high exactly when the claims sum to at
       most the budget, and then every grant equals its claim.
   * - Core
     - A start only while idle and never with ``clear_i``. Map, membership,
       partition budgets and floors held while running. Claims free.
     - At ``done_o``, for each partition, the guaranteed plus surplus parts
       of its member cores (by the stage's own index of the map) sum to at
       most its budget, and a non-member core has both parts 0. The parts
       hold in every cycle after one in which the stage was idle or done
       with no start and no clear.
   * - Domain
     - A start only while idle and never with ``clear_i``. Parts, cap and
       sustained limit held while running.
     - At ``done_o`` the core budgets sum to at most max(C, min(Q, max(C,
       S))) for the cap, sustained limit and guaranteed parts it was given,
       and no core budget exceeds its guaranteed plus surplus part.

The parts compose as follows. Within one cycle the checks depend on each
other in one direction only. The inputs of the search and core stages come
from allocator registers and harness trackers, the core stage's result then
gives the domain stage's start and held inputs, and the domain stage's
result gives the statement. No stage contract assumes anything about its
own outputs in the cycle it is checked. So in the first cycle in which any
of these checks failed in the complete allocator, the check that failed
first in this order would contradict the proof that contains it. Hence all
of them hold in every cycle, and the statement holds for the allocator with
its real stages.

Harnesses
~~~~~~~~~

``kpc_alloc_fv`` runs ``kpc_alloc`` with its claim unit and the stage stubs
of ``kpc_alloc_*_stub.sv``, which ``cutpoint -blackbox`` turns into free
outputs. The register fields it reads, the partition registers, the core
map, the platform limit, the averages, the domain cap, ``core_leak_i`` and
``dom_sust_pwr_i`` are free, with these constraints:

* The active copies change only on the edge after a period strobe.
* The averages change only with ``avg_valid_i``.
* No strobe comes while ``busy_o`` is high.

The map is free. An entry of 2 to 7 with two partitions names a partition
that does not exist, and the allocator must treat such a core as outside
every partition. White-box invariants (``i_*``) tie the phase to the stage
activity and carry the recorded limits and the specification's floor claims
through the setup steps. They keep the floor grants plus the remainder equal
to L from the floor phase on. Through the reservation, surplus and strict
phases they keep the partition budgets (or the floor of a partition not yet
reserved) plus R_u plus what remains to be handed out equal to L, bound each
budget plus that remainder by L, and keep every budget at or above its
floor. From the core phase on the budgets plus R_u stay within L, and the
core stage's result stays within the budgets through the domain stage.

The allocator proof runs as four tasks with the same harness, each proving
one group of checks and assuming the groups proved before it through a
define. Task ``phases`` proves the phase, stage, floor and reservation
invariants and the statement on the core budgets (``a_part_sum``,
``a_unmapped_zero``, ``a_dom_sum``). Task ``serial`` proves the sums of the
strict phase and of the step into the surplus phase, and task ``surplus`` the
sums of the surplus phase. Task ``prove`` proves ``a_socket_sum`` and
``a_guarantee`` with the sums after the partition phases. A property that one
task proves for every reachable state may be assumed by another, and no task
assumes a group that a later one proves. Each task is 1-inductive, so each
runs at depth 1. One task for the surplus sums and the statement together
needed more than 11 CPU minutes, and the split brings each task below 2.

``kpc_alloc_search_fv`` runs the search alone with free operands and a free
product that hold from start to done. Its invariants pin the four-stage
pipeline for two partitions, keep the claims in the pipeline equal to the
operands during the claim check, tie the recorded grants to the partitions
that have left the pipeline, and keep the remainder plus the grants so far
equal to the budget during the grant pass. They make the contract
4-inductive across the 26 sweeps of the bisection.

``kpc_alloc_core_fv`` runs the core stage alone with a free product. It
tracks which cores have been written since the remaining budgets were
loaded, and its invariants place every core of the grant pass in exactly one
pipeline stage or among the written cores, in order, and keep each
partition's remainder plus the totals taken by its cores equal to its
budget. They make the contract 4-inductive across the 16 sweeps of the level
search.

``kpc_alloc_dom_fv`` runs the domain stage alone with free parts, cap and
sustained limit that hold from start to done. Its invariants tie the first
three stages of the level pipeline to the operands, so that the remaining
cap is loaded with the bound of the case, and place each core of the grant
pass in one pipeline stage or among the written cores, with the written
budgets plus the remaining cap equal to the bound. They make the contract
4-inductive across the 12-stage level pipeline.

The search and allocator tasks also reach covers: a fitting grant and a
bisection step of the search, and publications with fitting guarantees,
with reserved power and with a capped domain. The core stage has no cover
task, because its first publication comes about 120 cycles after the start,
beyond a practical cover depth. The property simulation reaches it in every
allocation.

Left out: the accuracy of the search against exact water-filling, the
values of the reservations, the oversubscription and map-error flags, the
guaranteed parts of a domain kept whole below max(C, S), and the timing of
``done_o``. These are covered by the allocator's own testbench.

Exchange split
--------------

The harness ``kpc_d2d_split_fv`` runs ``kpc_d2d_split`` at reduced widths
through its ``Width`` and ``WeightWidth`` parameters (24 and 8 by default).
It records the operands as they stand in the cycle after the latest start,
which is when the split captures them, and checks every ``done_o`` against
the claims it was computed from. The inputs are free in every other cycle,
so a change of the claims during a split, a restart and an abort are part of
the proof. Below, G is the secondary's share, S - G the primary's, g and d a
die's guaranteed claim and demand, t = max(d, g) its top and w its die
weight. Both weights 0 count as 1 and 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``a_split_busy``, ``a_split_bounded``, ``a_split_done_after_start``
     - ``busy_o`` is high exactly while a split runs, a split ends within
       Width + 16 cycles, and ``done_o`` only ends a started split.
   * - ``a_split_within_socket``, ``a_split_oversub``
     - G is at most S, and ``oversub_o`` is set exactly when the guaranteed
       claims do not fit in S.
   * - ``a_split_guarantee``
     - When the guaranteed claims fit, each die receives at least its own.
   * - ``a_split_cut``, ``a_split_cut_fraction``
     - When they do not fit, neither die receives more than its claim, and
       G differs from S g_s / (g_p + g_s) by less than 1 LSB.
   * - ``a_split_max_min``
     - While the two tops do not fit, neither die receives more than its
       top.
   * - ``a_split_unmet_weights``, ``a_split_peer_met``, ``a_split_own_met``
     - Both dies below their tops share what is left after the guarantees by
       their weights, within 1 LSB. A die at its top has a weighted share
       that covers its unmet demand, within 1 LSB.
   * - ``a_split_demand_met``, ``a_split_rest_weights``
     - When both tops fit, each die receives at least its top, and the rest
       is shared by the weights within 1 LSB.
   * - ``a_split_band``
     - The band outside which a grant is needed is G less and plus
       D2D_GRANT_STEP, narrowed to the peer's claim and to S less the own
       claim (the cut claims when oversubscribed).

The proof is split by the operands the split captures: ``cut`` assumes that
the guaranteed claims do not fit, ``unmet`` that they fit but the tops do
not, and ``met`` that the tops fit. A task of all three cases at width 4
did not finish in 600 s. The weighted bounds are products, which the solver
handles badly above these widths, so the testbench below checks the same
properties at 24 bits.

Exchange primary
----------------

The harness ``kpc_d2d_pri_fv`` runs ``kpc_d2d_pri`` at full width. It drives
S, the link fall and the transfer as ``kpc_d2d`` does, and assumes only that
a report arrives with the link up in the primary role, that a boundary
allocation or a cut starts with none running (or in its publish cycle), that
a boundary publishes with ``alloc_done`` and a cut with ``cut_done`` only
while it runs, that the cut start conditions (``cut_ok``) are never met in a
boundary cycle, and that the role changes with no allocation running.
Reports and ``cut_ok`` are otherwise free, and reports carry any tag,
holding and claims. The split's state and results are cut (``cutpoint``), so
the primary is proved safe whenever and whatever the split returns.

The harness keeps the specification's state from the ports alone: the
peer-claims-valid flag, the tag counter, the latest report tag, the
outstanding grant (the grant last offered, dropped by its acknowledgement,
link-down or a role change), the largest grant offered since the last
acknowledgement (U), and the R read by the running and the published
allocation, whose least is the reservation in force. A primary cut counts as
an allocation there, because it records R when it starts and its publish
makes that R the published one. A grant counts from the first cycle it is
offered, whether or not the adapter takes it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``a_pri_limit_within_socket``, ``a_pri_limit_exact``
     - The limit is S - R, or 0 when R exceeds S.
   * - ``a_pri_reservation_covers``, ``a_pri_exposure``
     - R is at least U, so the limit plus U is at most S unless the limit
       is 0.
   * - ``a_pri_grant_in_force``
     - A new grant is at most the reservation in force.
   * - ``a_pri_offered_outstanding``, ``a_pri_outstanding_status``,
       ``a_pri_resend_same``, ``a_pri_new_tag``
     - At most one grant is outstanding. The grant offered is the
       outstanding one as D2D_GRANT shows it, a resend repeats it, and a new
       grant takes the tag counter plus 1, so a superseded or acknowledged
       grant is never offered again.
   * - ``a_pri_tag_window``
     - A new grant never takes the tag of the latest report.
   * - ``a_pri_peer_valid``, ``a_pri_no_grant_without_peer``,
       ``a_pri_no_split_without_peer``, ``a_pri_split_stopped``
     - No grant is offered or outstanding and no split starts while the
       flag is clear, and a running split is stopped when it clears.
   * - ``a_pri_cut_above_newest``, ``a_pri_cut_ok``
     - A primary cut starts only while the start conditions hold and R is
       above the R that the newest allocation read.
   * - ``a_pri_cut_taken``
     - When the start conditions hold and R is above that R, the cut
       starts in the same cycle, so no request is lost. The cycle in which
       the role becomes primary is excluded, because R is loaded then.

The reservation in force is not bounded by R. A report that lowers R leaves
the budgets counting on the higher R they read, which is safe, and the cover
``c_pri_in_force_above`` reaches that state. The unsafe direction, R above
the reservation in force, lasts until the next cut or boundary starts, and
``a_pri_cut_taken`` shows that the primary starts the cut in the first cycle
that the start conditions allow.

The ``l_pri_*`` assertions tie the primary's registers to the harness state,
so that induction over 12 cycles closes. ``abc pdr`` did not finish in
600 s.

.. list-table::
   :header-rows: 1
   :widths: 20 16 24 14 26

   * - Proof and task
     - Engine
     - Configuration
     - CPU
     - Result
   * - ``kpc_d2d_split`` ``cut``
     - smtbmc, yices
     - Width 5, weights 3 bits
     - 26 s
     - proved (k-induction, k = 19)
   * - ``kpc_d2d_split`` ``unmet``
     - smtbmc, yices
     - Width 4, weights 2 bits
     - 107 s
     - proved (k-induction, k = 18)
   * - ``kpc_d2d_split`` ``met``
     - smtbmc, yices
     - Width 4, weights 2 bits
     - 127 s
     - proved (k-induction, k = 18)
   * - ``kpc_d2d_split`` ``cover``
     - smtbmc, yices
     - Width 4, weights 2 bits
     - 2 s
     - every cover reached by step 17
   * - ``kpc_d2d_pri`` ``prove``
     - smtbmc, yices
     - full width, split cut
     - 10 s
     - proved (k-induction, k = 12)
   * - ``kpc_d2d_pri`` ``cover``
     - smtbmc, yices
     - full width, split cut
     - 1 s
     - every cover reached by step 7

The testbench ``tb_kpc_d2d_split_sva`` runs 20,000 splits at 24 bits with
restarts, aborts, input changes after the capture and resets in the middle
of a split, and requires every case to be reached. ``tb_kpc_d2d_pri_sva``
runs the primary with the real split for 2,000,000 cycles against a
secondary model behind lossy channels of fixed latency, with stray reports,
link-downs, role changes and resets. Its allocator model publishes a
boundary allocation 40 cycles after each 300-cycle boundary and runs a
primary cut of 25 cycles whenever the primary starts one, with the start
conditions withheld at random. It requires at least 10 cuts and cut
publishes, a request held by the start conditions and a reservation in force
above R.

Mutant equivalence
------------------

``make mutants`` tries to prove a mutant equivalent to the design when the
mutant survives its catching test and ``dv/mutants/equiv`` holds a script
for its row. Row M03 is proved by eqy on ``kpc_droop_resp`` alone. Row M15
drops the clear from the valid flag of the third stage of the core stage's
level sweep (``k3_valid_q``), so it can change the design only in a cycle in
which a period strobe meets a sweep in flight. The specification rules that
out: a period strobe never comes while ``busy_o`` is high, because the
register file refuses a period below 4,000 cycles and an allocation takes at
most 2,000 (interface specification, Budget allocation, Collisions and
special cases). ``dv/mutants/equiv/M15.sby``
proves the whole ``kpc_alloc`` with that rule as the only constraint, every
other input free in every cycle, reset low in the first cycle and free after
it. The harness ``kpc_alloc_equiv`` runs the allocator at 4 partitions by 4
cores and 1 domain with its real stages, and the proof has two tasks.

Task ``invariant`` proves these invariants on the original allocator:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``i_busy``
     - The allocator is busy in every phase but idle.
   * - ``i_core_phase``, ``i_core_start``
     - The core stage leaves idle only in the allocator's core phase, and
       its start comes in that phase while the stage is idle.
   * - ``i_issue_search``, ``i_issue_beat``
     - A sweep is issued only in the search state, at beat 0.
   * - ``i_read_search``, ``i_clip_search``
     - The first two stages of the sweep are valid only in the search, share
       or grant states.

So the second stage is valid only while the allocator is busy, and then no
strobe comes, which is the one case in which the mutated line differs.

Task ``step`` builds a miter of the original and the mutant in which every
register is cut. Both copies read the register values from the same free
inputs, which are assumed to meet the invariants above whenever reset is
high, and the miter asserts that the copies drive the same outputs and the
same next value of every register. Both tasks are 1-inductive. Together they
show, cycle by cycle from reset, that the two allocators hold the same
registers and drive the same outputs. Out-of-range reads of the reduced
build read 0 in both copies, as they do in Verilator. The runner reads the
original from its unmutated tree and the mutant from the mutant's tree.

Without the strobe rule, task ``step`` fails on a strobe in a cycle with the
second stage valid, and it also fails for a mutant that inverts the
first-beat flag of the same stage. The invariants hold for a sweep of one
beat, which covers up to 4 cores. With 8 cores the sweep takes two beats and
``i_issue_beat`` no longer holds, so the proof was not run at that size.

Known issues
------------

The first run of the sequencer proof found a clock handshake started during
resynchronization on a rail below the current table's top code. A domain
that had acknowledged the top code and was disabled before its boot clock
step, with the table then raised while disabled, launched the boot or floor
clock request on the old rail when enabled again. The sequencer now repeats
the top-code voltage handshake in that state before any clock request, and
``a_resync_clock_on_rail`` is proved in tasks ``order`` and ``order2``. The
unit testbench replays the case as ``fboot_table_raise``.

A core whose map entry names a partition that the build does not have (2 to
7 with two partitions) is now treated as outside every partition whatever
``parts_in_use`` holds, so ``i_member`` and ``a_unmapped_zero`` hold on the
allocator with the free map.

The first run of the domain stage proof against the cap with the sustained
limit failed at 1 domain of 2 cores: with C = 65448, S = 65518, guaranteed
parts 49092 and 16339 and surplus parts 65535, the stage granted 65455 and 0.
The trace came from the proof setup, not from the stage. The cut of every
multiplier output also freed the product in the index of the domain's
cores, so the first pipeline stages read parts of no domain and loaded the
remaining cap with their bound. In simulation the stage grants 49100 and
16347, the values of the cap rule. The stage now indexes the cores of a
domain with a shift, which is exact under the cut. The unit testbench case
``domain_top_range`` gives two cores of one domain these guaranteed parts,
totals of 65535 and the cap and sustained limit of the trace, and checks the
budgets in all three rows of the rule.

Property simulation
-------------------

Each proof's properties are repeated as concurrent SVA in a Verilator
testbench in ``dv/formal/sim``, with the harness's trackers and models
rewritten as testbench logic. The prediction testbench is the exception for
the rules model of task ``rules``: it includes the harness's own
``dv/formal/kpc_droop_pred_rules.svh``, so the proof and the simulation
check one model. The testbenches drive random stimulus that keeps to the
proof constraints and count the events they exercise, and each fails if too
few occur.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Testbench
     - Configuration
     - Stimulus per seed
   * - ``tb_kpc_dvfs_seq_sva``
     - 2 domains
     - 200,000 cycles, responders with random delays, one edge in four
       answered in the same cycle, table changes while disabled, block
       resets
   * - ``tb_kpc_droop_resp_sva``
     - 1 domain of 4 cores
     - 40 segments of 5,000 cycles from reset, half with the action at
       Stretch, half with random actions, each with its own stagger (0, 1,
       below, equal to or above the hold time, 64 or random up to 40),
       changed at random while it is on
   * - ``tb_kpc_droop_pred_sva``
     - 1 domain of 4 cores
     - 40 segments of 5,000 cycles from reset, each with its own hold time,
       random slot counts, pin values, enable, entry level, threshold
       (one draw in ten from 900 to 1023), mask length and legal shifts
   * - ``tb_kpc_alloc_sva``
     - 2 partitions by 2 cores
     - 300 allocations in every policy, resets during allocations, map
       entries and ``parts_in_use`` that name missing partitions

The allocator testbench checks the statement and the three stage contracts
(``a_search_*``, ``a_core_*``, ``a_dom_*``) on the real stages, and that
every allocation publishes within 2,000 cycles. It fails unless at least 15
publications have fitting guarantees, 15 are oversubscribed and one core is
mapped to a missing partition in use. It counts the publication period
from the strobe, so a long idle stretch with capping disabled does not count
against the next allocation. The allocator testbench passes on seeds 1, 2
and 3, with 74 to 86 fitting and 78 to 90 oversubscribed publications, 15
to 22 cores on missing partitions and at most 1,030 cycles from strobe to
publication per seed. The droop, prediction and sequencer testbenches pass
on seeds 1, 2 and 3. The sequencer testbench fails unless each seed sees at
least 100 acknowledges and locks that rise in the first request cycle and
100 that fall in the first cycle with the request low, and it saw 250 to
310 of each per seed. The droop testbench checks the release slot and the
bound with the same model and counters as the proof, with 16-bit counters
and no limit on the stagger. It fails unless at least 1,000 drops, 100
carried cycles, 1,000 slot steps, 1,000 waiting cycles and 100 release steps
under the bound occur, and it saw 33,300 to 34,026 drops, 106,793 to 116,398
carried cycles, 6,234 to 7,698 slot steps, 84,035 to 95,758 waiting cycles
and 5,964 to 6,513 steps under the bound per seed. The prediction testbench fails unless at least 1,000
rises, 1,000 drops, 200 releases on time and 2,000 enabled cycles at a
threshold of 960 or more occur, and it saw 1,454 to 1,518 rises, 2,653 to
2,761 drops, 384 to 431 releases on time and 3,970 to 4,134 such cycles per
seed. It also checks the rules of task ``rules``, and fails unless
at least 10,000 settles of ``F`` and 1,000 of ``S`` onto the input register,
100,000 masked updates and 1,000 core cycles with an accumulator above the
bound of a lowered shift occur. It saw 28,603 to 30,834 and 4,143 to 5,471
settles, 274,597 to 287,790 masked updates and 3,909 to 5,458 such cycles
per seed.
