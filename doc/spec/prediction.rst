Droop prediction
================

Droop prediction throttles a domain's dispatch as a load step starts, before
the step's current has pulled the rail down far enough for the droop
detectors to see it. Each core reports the dispatch slots it used in every
cycle. ``kpc_droop_pred`` keeps a fast and a slow average of that activity per
core, sums the difference of the two over the cores of a domain, and raises
the domain's prediction level when the sum is above the domain's threshold.
The prediction limit of the domain joins the slow limits of
``kpc_ramp_lim``, which take a lower limit at once and ramp a release. The
reactive droop path is not changed and stays the backstop.

Prediction acts on dispatch alone, in every droop action. Stretching the
clock ahead of a step that may not come would cost every core of the domain
its clock.

Cycle numbers follow the convention of the other chapters. An input in cycle
t is sampled at the end of cycle t, and a registered result appears in cycle
t+1 at the earliest.

Ports of kpc_droop_pred
-----------------------

============== ===== ========================= ===================================================
Port           Dir   Type                      Use
============== ===== ========================= ===================================================
clk_i          in    logic                     Clock
rst_ni         in    logic                     Active-low reset, synchronized
glob_i         in    glob_regs_t               pred_en, pred_fast_shift, pred_slow_shift,
                                               pred_mask, pred_disp
dom_i          in    dom_regs_t [NumDomains]   pred_thr, pred_entry, pred_hold
dom_state_i    in    dom_state_t [NumDomains]  Locked ratio of each domain
slots_i        in    disp_t [NumCores]         Dispatch slots used, from the core pins
dispatch_i     in    disp_t [NumCores]         Dispatch limit at the core pins
stretch_i      in    level_t [NumCores]        Stretch level at the core pins
pred_lim_o     out   disp_t [NumDomains]       Prediction dispatch limit
pred_level_o   out   level_t [NumDomains]      Prediction level
pred_evt_o     out   logic [NumDomains]        Pulse when a prediction level leaves 0
============== ===== ========================= ===================================================

``pred_lim_o`` is combinational from the level register and ``pred_disp``.
Every other output is driven from a register.

Pipeline and latency
--------------------

Edges are counted from the edge that samples a core's slot count into the
input register (edge 0).

============================================== ===========================
Step                                           Loaded at edge
============================================== ===========================
Slot count sampled (input register ``a``)      0
Fast and slow averages updated                 1
Domain rise ``R`` registered                   2
Prediction level registered                    3
Dispatch limit at the core pins                4
============================================== ===========================

The dispatch pins therefore show the prediction limit 4 edges after the edge
that samples the slot count which takes ``R`` over the threshold, within the
bound of 5. The pin value is the prediction limit provided no other limit of
``kpc_ramp_lim`` is lower. If PRED_DISP is written while the level rises,
the pins take the table entry that the ramp limiter sees in the cycle
before, which may be the new one.

Averages
--------

Each core has a fast accumulator ``F`` (8 bits) and a slow accumulator ``S``
(12 bits). With ``kf`` and ``ks`` the fast and slow shifts and ``a`` the
input register of the core, at every edge

.. code-block:: text

   F' = F + a - (F >> kf)
   S' = masked ? min(F' << (ks - kf), 4095) : S + a - (S >> ks)

While the shifts are in their legal ranges, ``F`` stays below
``16 * 2^kf`` and ``S`` below ``16 * 2^ks``, so neither can overflow. After a
shift is lowered an accumulator can stand above that bound, and it then falls
in every cycle until it is back inside, except that a masked ``S`` is loaded
from ``F'``. The accumulators run whether prediction is enabled or not.

The averages are the whole slots of the registered accumulators:

.. code-block:: text

   f[c] = min(F >> kf, 15)
   s[c] = min(S >> ks, 15)
   rise[c] = f[c] - s[c]

An accumulator is at rest on a constant slot count ``n`` when ``F >> kf``
equals ``n``, that is anywhere from ``n * 2^kf`` to ``n * 2^kf + 2^kf - 1``,
whichever side it came from. A steady core therefore has ``f = s = n`` and a
rise of exactly 0. A fraction of the accumulator is not used, because an
accumulator that falls to ``n`` stops up to ``2^k - 1`` above ``n * 2^k``, and
the standing fractional rise of up to a slot per core could hold a low
threshold for ever.

The domain rise ``R`` (signed, whole slots, -60 to 60 for 4 cores) is
registered as the sum of ``rise`` over the cores of the domain. A masked core
loads ``S`` from ``F'``, so that ``s = f`` and its rise is 0 from the cycle
after each masked update.

Release mask
------------

When the block lets a core run faster, the core's activity rises behind the
release. Without a guard the predictor would take its own release for a load
step and throttle again at every release step. Each core therefore has a mask
count ``m`` (8 bits), and a core with ``m`` above 0 is masked. With ``P`` the
dispatch limit at the core pin, ``L`` the stretch level at the core pin and
``r`` the locked ratio of the core's domain, a mask starts in cycle t when any
of these holds:

* ``P(t) > P(t-1)`` and ``a(t) = P(t-1)``, that is the limit rose and the core
  used every slot of the old limit in the cycle before (``a(t)`` is the slot
  count of cycle t-1);
* ``L(t) < L(t-1)``;
* ``r(t) > r(t-1)``.

A start loads ``m`` with ``pred_mask`` (M) at the end of cycle t, and
otherwise ``m`` counts down to 0. The updates at the ends of cycles t+1 to
t+M are then masked, which covers the slot count of cycle t, the first that
can use the new limit. An M of 0 turns masking off.

A core that ran below its limit is not masked when the limit rises, and a
core held at a steady limit still counts. A real load step under a guard cap,
a peak throttle or another core's release is therefore predicted like any
other. Note that a rise from any source qualifies (a paced droop release, a
prediction release, the end of a peak throttle, a guard cap step or a wake),
because the rule looks only at the pin.

Prediction level
----------------

Each domain ``d`` has a level ``Q`` (0 to 3) and a 16-bit hold count ``K``.
The domain is over its threshold in a cycle when

.. code-block:: text

   over = pred_en and pred_entry != 0 and 16 * R > pred_thr

with ``R`` the registered rise, ``pred_thr`` in units of 1/16 slot and
``pred_entry`` and ``pred_thr`` of the domain in that cycle. At every edge the
first matching row applies, ``E`` being ``pred_entry`` and ``H`` being
``pred_hold`` (0 acts as 1).

============================== ============== ===========
Condition                      Next ``Q``     Next ``K``
============================== ============== ===========
over                           ``max(Q, E)``  0
not over, ``Q = 0``            0              0
not over, ``K + 1 >= H``       ``Q - 1``      0
otherwise                      ``Q``          ``K + 1``
============================== ============== ===========

A level therefore rises only to the entry level and falls by exactly one level
per hold time, counted from the last cycle over the threshold. A domain above
level 0 when prediction is disabled, or when its entry level is written to 0,
releases through its hold count, so no limit is dropped without pacing.
``pred_evt_o[d]`` is 1 for the one cycle in which ``Q`` is above 0 and was 0
in the cycle before.

The prediction limit is

.. code-block:: text

   pred_lim[d] = 15 if Q = 0, otherwise pred_disp[Q - 1]

and ``kpc_ramp_lim`` takes it into the slow target of each core of the
domain (see Droop response, Dispatch ramp limiter). A lower prediction limit
reaches the dispatch pins at the same edge as a droop limit, and a higher one
is approached one slot per ``ramp_interval``. Every such step is a rise of the
dispatch pin, so a core that uses every slot starts its mask again.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Register
     - Reset
     - Rule
   * - pred_en
     - MODE.PRED_EN (Sh)
     - 0
     - Active from a period boundary
   * - kf
     - PRED_SHIFT.FAST
     - 2
     - 0 to 4
   * - ks
     - PRED_SHIFT.SLOW
     - 5
     - 1 to 8, above FAST
   * - M
     - PRED_MASK
     - 16
     - 0 to 255 cycles
   * - pred_disp
     - PRED_DISP
     - 12, 10, 8
     - Limits at levels 1, 2 and 3
   * - pred_thr
     - PRED.THR of the domain
     - 78
     - 1/16 slot, so 78 needs a rise of 5 slots
   * - pred_entry
     - PRED.ENTRY of the domain
     - 2
     - 0 turns the domain off
   * - pred_hold
     - PRED.HOLD of the domain
     - 64
     - Cycles per release step, 0 acts as 1

A write to PRED_SHIFT with FAST above 4, SLOW of 0 or above 8, or SLOW not
above FAST is refused with SLVERR and changes neither field. Every setting
except the enable takes effect in the cycle the units see the written value
(see Configuration registers), and a changed shift rescales nothing, so a
shift written while prediction is enabled can trigger once.

The reset values are the settings at which the targets of the feature are
measured, with the droop action at its reset value (stretch).

The averages start from 0 after reset, so the first 16 * 2^ks cycles of
activity look like a rise. Enable prediction after they have passed.

Measured figures
----------------

The figures of prediction are measured at the reset settings above, with the
droop action at stretch. The droop depth of a load step is the largest fall
of the domain's voltage below the level at which it settles at the step's
final load. The static drop of the rail at that load is the same with and
without prediction and is not counted. Slots lost to prediction are the slots
dispatched with prediction off less those dispatched with it on, over the
same demand.

Collisions
----------

============================================== =========================================
Case                                           Outcome
============================================== =========================================
Over the threshold and a hold expiry, one      Over wins, the count restarts
cycle
Mask start while masked                        ``m`` reloads M
Limit rise and stretch fall in one cycle       One start, ``m`` loads M
Entry level written below the present level    Level holds, releases by the hold count
Table written while a level is held            New limit at the pins two edges later
Disable at a period boundary while over        No new trigger, release by the hold count
============================================== =========================================

Reset
-----

Reset clears the accumulators, the input registers, the rises, the levels,
the hold counts and the masks. The registered pin values that the mask rules
compare with reset to the reset dispatch limit (15), stretch level 0 and
ratio 0. The locked ratio reads the boot ratio from reset, so the first
cycle after reset starts a mask on every core. ``pred_lim_o`` reads 15
and ``pred_level_o`` 0 during reset and until a level rises.
