Budget allocation
=================

``kpc_alloc`` splits the socket power limit over the partitions once per
control period and then splits each partition's budget over its cores. It
starts on the period strobe when capping is enabled, runs a floor phase over
the partitions, waits for the period's core averages, reserves the power of
leaking idle cores and unmapped cores, runs a surplus phase over the
partitions and then the core phase, and publishes every budget in one cycle
with a ``done_o`` pulse. The worst case is 1,024 cycles from the strobe to
``done_o`` at the full size when the averages arrive within 64 cycles of the
strobe, as the power estimator guarantees, against the 2,000 cycles allowed by
the specification.

On a die that shares the socket with a second die, the exchange unit gives
the allocator a die limit, which bounds the socket limit like the platform
power limit, and can ask for a cut. A cut is an extra allocation between two
strobes on the claims of the last boundary allocation with a new limit. It
lets the die give up budget within the period. After every allocation the
allocator gives the exchange unit the die's guaranteed claim and total claim.
With the die limit at all ones and no cut, which is how a standalone die is
connected, the allocator behaves in every cycle as described here without
them.

Every phase hands out budget through a remaining-budget register that starts
at the phase's budget and is reduced by each grant, and a grant is never
larger than what remains. The sum of the partition budgets plus the power
reserved for unmapped cores therefore never exceeds the socket limit, a
partition's core budgets never exceed its budget, and a domain's core budgets
never exceed the bound that its cap and sustained limit set (see Domain caps),
whatever the search found.

All power values are unsigned with 1 LSB = 2^-10 W. Partition values are 24
bits and core values are 16 bits.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``tick_i``
     - in
     - ``tick_t``
     - Timebase strobes. Only ``period`` is used.
   * - ``glob_i``
     - in
     - ``glob_regs_t``
     - Global registers. Fields used: ``cap_en``, ``policy``,
       ``parts_in_use``, ``socket_limit``, ``headroom``.
   * - ``part_i[p]``
     - in
     - ``part_regs_t``
     - Active partition registers: demand, weight, guarantee, cap, rank.
   * - ``core_map_i[c]``
     - in
     - ``part_idx_t``
     - Active core-to-partition map.
   * - ``plat_pwr_limit_i``
     - in
     - ``pwr_t``
     - Platform power limit, sampled in the strobe cycle.
   * - ``die_limit_i``
     - in
     - ``pwr_t``
     - Die limit from the exchange unit, sampled in the strobe cycle and in
       the cycle of ``cut_i``. All ones on a standalone die.
   * - ``cut_i``
     - in
     - ``logic``
     - One-cycle request for a cut (see Cuts). Only while ``busy_o`` is low.
   * - ``avg_valid_i``
     - in
     - ``logic``
     - One-cycle pulse when ``core_avg_i`` holds the new period averages.
   * - ``core_avg_i[c]``
     - in
     - ``pwr_core_t``
     - Average power of core c over the last period.
   * - ``core_leak_i[c]``
     - in
     - ``pwr_core_t``
     - Latest leakage estimate of core c from the power estimator.
   * - ``dom_cap_i[d]``
     - in
     - ``pwr_t``
     - Budget cap of domain d from the current limiter.
   * - ``dom_sust_pwr_i[d]``
     - in
     - ``pwr_t``
     - Sustained current limit of domain d converted to power at its present
       voltage, from the current limiter. Valid from a few cycles after
       reset, independent of the buckets.
   * - ``busy_o``
     - out
     - ``logic``
     - High while an allocation or a cut runs.
   * - ``done_o``
     - out
     - ``logic``
     - One-cycle pulse when every output below takes the new value of a
       boundary allocation.
   * - ``cut_done_o``
     - out
     - ``logic``
     - One-cycle pulse when every output below takes the new value of a cut.
   * - ``part_budget_o[p]``
     - out
     - ``pwr_t``
     - Budget of partition p. Reset value 0.
   * - ``core_budget_o[c]``
     - out
     - ``pwr_core_t``
     - Budget of core c. Reset value 0.
   * - ``socket_oversub_o``
     - out
     - ``logic``
     - The floor claims exceeded the socket limit. Level, reset value 0.
   * - ``dom_oversub_o[d]``
     - out
     - ``logic``
     - The guaranteed parts of domain d exceeded its cap and its sustained
       limit. Level, reset value 0.
   * - ``map_error_o``
     - out
     - ``logic``
     - A core is mapped to a partition that is not in use. Level, reset
       value 0.
   * - ``claim_guar_o``
     - out
     - ``pwr_t``
     - Guaranteed claim of the die (see Die claims). Reset value 0.
   * - ``claim_total_o``
     - out
     - ``pwr_t``
     - Total claim of the die (see Die claims). Reset value 0.

Inputs of one allocation
------------------------

Call the cycle in which ``tick_i.period`` is high with ``glob_i.cap_en`` set
cycle S. The allocator reads its inputs as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Read
   * - ``plat_pwr_limit_i``, ``die_limit_i``
     - In cycle S.
   * - ``glob_i.socket_limit``, ``policy``, ``parts_in_use``, ``part_i``,
       ``core_map_i``
     - Active copies, from cycle S+1 on. They change only at the next
       strobe.
   * - ``dom_cap_i``, ``dom_sust_pwr_i``
     - In cycle S+1, held for the whole allocation.
   * - ``core_avg_i``, ``glob_i.headroom``
     - In the NumCores cycles after the first ``avg_valid_i`` pulse seen in
       cycle S or later, core c in the (c+1)th.
   * - ``core_leak_i[c]``
     - In cycle S+1+c.

The socket limit is L = min(``socket_limit``, ``plat_pwr_limit_i``,
``die_limit_i``).

Partition p is in use when p < ``parts_in_use``. A core belongs to partition p
when ``core_map_i[c]`` = p and p is in use. A build with fewer than eight
partitions (``Cfg.NumParts`` < 8) has no partition at or above
``Cfg.NumParts``, so a core whose map entry names one belongs to no partition,
whatever ``parts_in_use`` holds. It is treated like a core mapped to a
partition not in use. The effective demand of partition p is its DEMAND
register if p is in use and at least one core belongs to it, and 0 otherwise.
Below, d_p is the effective demand, g_p the guarantee, k_p the cap and w_p the
8-bit weight.

Partition phases
----------------

The partition budget is P_p = F_p + R_p + U_p, the floor allocation, the
leakage reservation and the surplus allocation. P_p is the budget that the PI
loop of partition p sees and that the core phase splits.

An idle partition still leaks, and a core outside every partition in use still
draws power, yet neither takes part in the floor or surplus claims. Their power
is therefore set aside between the floor and surplus phases, so that the
partitions that do claim surplus cannot integrate up to a share that the idle
cores are already burning. Let l_p be the sum of ``core_leak_i[c]`` over the
cores that belong to partition p, and a_u the sum of ``core_avg_i[c]`` over the
cores that belong to no partition. Starting from what the floor phase left,
L - sum F, the reservation phase grants

* the unmapped reservation R_u = min(a_u, L - sum F) first, and then
* R_p = min(max(0, l_p - F_p), what remains), one partition per cycle in
  ascending index.

R_p counts towards the share of partition p, so its surplus claim below is
reduced by R_p. R_u belongs to no partition and is not published. The surplus
phase shares B = L - sum F - R_u - sum R.

.. list-table::
   :header-rows: 1
   :widths: 18 28 24 30

   * - Phase
     - Claim x_p
     - Weight
     - Budget
   * - Floor, fair share and strict priority
     - c_p = min(d_p, g_p)
     - the claims (common fraction)
     - L
   * - Floor, hard cap
     - c_p = min(d_p, g_p, k_p)
     - the claims (common fraction)
     - L
   * - Reservation, every policy
     - max(0, l_p - F_p), after R_u
     - in index order
     - L - sum F
   * - Surplus, fair share
     - max(0, d_p - F_p - R_p)
     - w_p
     - B
   * - Surplus, hard cap
     - max(0, min(d_p, k_p) - F_p - R_p)
     - w_p
     - B
   * - Surplus, strict priority
     - max(0, d_p - F_p - R_p)
     - in rank order
     - B

The exact allocation that the hardware approximates is the following.

* Floor. If sum c_p <= L, then F_p = c_p. Otherwise F_p = c_p * L / sum c,
  and ``socket_oversub_o`` is set.
* Weighted surplus (fair share, hard cap). U_p = min(x_p, w_p * theta) with
  the largest theta >= 0 for which sum U_p <= B. A partition of weight 0
  receives no surplus. If the claims of the partitions of non-zero weight fit
  in B together, each of them receives its claim.
* Strict priority. The partitions are served in ascending RANK, ties in
  ascending index. Each receives U_p = min(x_p, R), where R is what the
  partitions before it left of B.

A hard cap bounds a partition from above (P_p <= max(min(d_p, k_p), l_p), the
leakage being power the partition draws whatever its budget) and the guarantee
from below (P_p >= min(d_p, g_p) whenever the floor claims fit in L). A
partition's leakage is never reserved twice, since the part below F_p is
already covered by its floor allocation.

Search engine
~~~~~~~~~~~~~

The floor and weighted surplus phases use one search engine. For a trial
level lambda (24-bit unsigned) it forms, one partition per cycle,

    v_p = min(x_p, floor(W_p * lambda / 2^sh))

and the sum of v_p over the partitions. It first checks the sum of the claims
against the budget. If it fits, every partition receives its claim. Otherwise
it sets lambda by bisection from bit 23 to bit 0, keeping a bit when the sum
stays within the budget, so lambda is the largest 24-bit value whose sum fits.
A final pass grants v_p in ascending partition order through the
remaining-budget register.

.. list-table::
   :header-rows: 1
   :widths: 20 30 20 30

   * - Phase
     - Engine weight W_p
     - sh
     - Grid step of the level
   * - Floor
     - floor(c_p / 2^s), s = max(0, bitlen(max c) - 16)
     - 24 - s
     - a fraction 2^-24 of each claim
   * - Weighted surplus
     - w_p
     - 24 - bitlen(B)
     - 2^-sh LSB per unit of weight

Here bitlen(v) is the number of bits up to the highest one bit of v (0 for
v = 0). In the floor phase lambda / 2^24 is the common fraction, and W_p is
the claim truncated to 16 significant bits. In the surplus phase the grid is
chosen so that lambda = 2^24 - 1 grants at least B to any partition of weight
1, so the largest useful level is always on the grid. The claim of a
partition of weight 0 is replaced by 0 before the surplus search.

Error against exact water-filling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budget left over at the end of a phase (below one grid step per
partition) is not handed out again. The differences to the exact allocation
are bounded as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Bound on abs(P_p - exact P_p), every partition
   * - Floor claims fit in L
     - F_p and R_p are exact. The surplus error is below
       8 * (w_max * 2^-sh + 1), which is at most L/4096 + 8 LSB.
   * - Floor claims exceed L
     - L/2048 + 32 LSB. The 16-bit engine weights change each share by at
       most 9 * 2^-15 of L, and the floor and grant rounding by a few LSB.

Both are well inside the specification's 1% of L for L above 4 W. The sum of
the partition budgets plus R_u is at most L in every case.

Strict priority
~~~~~~~~~~~~~~~

The rank order is formed from the RANK registers of all partitions, including
those not in use, which have a zero claim. The grants are exact: U_p =
min(x_p, R) and R is reduced by U_p, one partition per cycle.

Core phase
----------

The core phase starts when the partition phases are done and the claims of
the cores are ready. The claim of core c is

    x_c = min(65535, a_c + floor(a_c * H / 256))

where a_c is ``core_avg_i[c]`` and H is ``glob_i.headroom``. A core that does
not belong to a partition has claim 0 and budget 0.

For each partition p with n_p cores, the allocator finds two integer levels in
0 to 65535 by 16-bit bisection, both for all partitions in the same sweeps:

* total level: the largest lt_p with sum over the cores of min(x_c, lt_p) <= P_p
* guaranteed level: the largest lg_p with sum over the cores of
  min(x_c, lg_p) <= F_p

The residues Et_p = P_p - sum min(x_c, lt_p) and Eg_p = F_p - sum min(x_c,
lg_p) are spread evenly. The share of each core is

    e = E                                  if n_p = 1
    e = floor(E * floor(65536 / n_p) / 65536)   if n_p >= 2

computed from a constant table of floor(65536 / n) for n = 2 to 32. Note that
the residue is below n_p unless every core of the partition is at its claim,
so the share is 0 except in that case. Then, per core,

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Formula
   * - total t_c
     - min(65535, min(x_c, lt_p) + et_p)
   * - guaranteed part q_c
     - min(t_c, 65535, min(x_c, lg_p) + eg_p)
   * - surplus part s_c
     - t_c - q_c

The cores are granted in ascending index through two remaining-budget
registers per partition, starting at P_p for t_c and at F_p for q_c, so the
grants never exceed them. With the formulas above the registers never clip,
and they serve as the conservation guarantee. Each core budget saturates at
65535 (about 64 W). A partition budget larger than 65535 * n_p is therefore
not handed out in full, and the part above that stays unused.

Domain caps
~~~~~~~~~~~

Each domain d contains the cores d*4 to d*4+3. Let Q be the sum of their
guaranteed parts, T the sum of their totals, C = ``dom_cap_i[d]`` and
S = ``dom_sust_pwr_i[d]``. The cap C is the sustained-current allowance of
the present bucket at the present voltage and can fall well below S after a
burst. The guaranteed
parts give way only to the larger of the two, G = max(C, S), so one tenant's
burst never takes another tenant's guarantee while the guarantees fit the
rail's sustained limit. The surplus parts get what C leaves after the
guaranteed parts.

The rule is the same in every allocation, the first after reset included.
The current limiter converts S from the SUST_LIMIT register and the present
voltage code a few cycles after reset and keeps it current, while C stays at
the domain's CAP_MAX until the first bucket's allowance is converted (see
Current limits, Cap and limit power). The first allocations after reset
therefore keep guarantees whole up to max(CAP_MAX, S). From then on C never
exceeds S. A change of the voltage code between two buckets moves both S and
C within ``Cfg.NumDomains`` + 1 cycles (9 at full size). A change of
SUST_LIMIT moves S within the same time and C only where S now clamps it,
and the allowance behind C changes at the next bucket. Each allocation uses
both inputs as they are in the cycle after its strobe.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Core budget
     - ``dom_oversub_o[d]``
   * - T <= C
     - t_c
     - 0
   * - T > C, Q <= G
     - q_c + min(s_c, mu), mu the integer water level of the s_c with
       budget max(0, C - Q)
     - 0
   * - Q > G
     - min(q_c, mu), mu the integer water level of the q_c with budget G
     - 1

The domain's core budgets therefore add up to at most C, or to Q when the
guarantees alone exceed C but fit G, or to G when they exceed G. When C >= Q
the first two rows are the cap rule without S. The integer water level of
values v_i with budget R is the largest integer mu with sum min(v_i, mu) <= R.
It is computed in closed form: with the four values sorted ascending and
prefix sums S_k of the k smallest, mu is the largest of floor((R - S_k) /
(4 - k)) over k = 0 to 3 with S_k <= R. The division by 3 is a multiply by
349526 and a shift by 20, exact for the clamped operand range (below 2^18).
Budget removed by a cap is not offered to any other core in that period. The
final grants also pass through a remaining-budget register per domain that
starts at the bound of its case (C, max(C, Q) or G).

Die claims
----------

The exchange unit splits the socket between two dies from two figures of
each die, which the allocator computes in every allocation. Both depend only
on the registers, the leakage and the averages, never on L, so a die's claims
do not shrink with the limit it was given.

A partition takes part when it is in use and at least one core belongs to it.
A partition in use with no core cannot draw power, and its guarantee counts
again once a core is mapped to it. For a partition p that takes part, let
g'_p be its guarantee, or min(g_p, k_p) in hard-cap mode, since a hard cap
bounds the floor allocation too. Let a_u be the sum of ``core_avg_i[c]`` over
the cores that belong to no partition, as for R_u.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Value
   * - ``claim_guar_o``
     - a_u plus the sum over the partitions that take part of max(g'_p,
       l_p)
   * - ``claim_total_o``
     - a_u plus the sum over the partitions that take part of max(t_p,
       l_p)

The guaranteed claim counts the full guarantee whatever the partition
demands, plus the reservation that the allocator makes first when the
partition demands its guarantee, g'_p + max(0, l_p - g'_p). An idle
partition's leakage is therefore not counted on top of its own guarantee,
because the partition never needs both at once.

In the total claim t_p is the partition's top claim, d_p or, in hard-cap
mode, min(d_p, k_p). In fair-share and hard-cap mode a partition of weight 0
takes no surplus, and t_p is its floor claim c_p instead. The total claim is
thus the sum of the floor claims, the reservation claims (a_u and max(0, l_p
- c_p)) and the surplus claims with every floor claim met. It is exactly what
the allocator hands out when L is not below it, and then the partition
budgets plus R_u add up to ``claim_total_o``. The total claim can be below
the guaranteed claim when partitions demand less than their guarantees.

Each sum saturates at the largest 24-bit value, 0xFFFFFF. The allocator adds
one partition per cycle beside the reservation phase, from the same
registers, and publishes both claims with the budgets.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Meaning and update
   * - ``socket_oversub_o``
     - Sum of the floor claims > L in the last allocation or cut. Changes
       with ``done_o`` and ``cut_done_o``.
   * - ``dom_oversub_o[d]``
     - Sum of the guaranteed parts of domain d > max(C, S) in the last
       allocation or cut. Changes with ``done_o`` and ``cut_done_o``.
   * - ``map_error_o``
     - A core is mapped to a partition >= ``parts_in_use`` or >=
       ``Cfg.NumParts`` in the last allocation. Changes with ``done_o``, and
       a cut publishes the same value again. Such a core gets budget 0 and
       adds nothing to any partition.

All three hold their value until the next ``done_o`` or ``cut_done_o``. They
are 0 after reset.

Timing
------

``busy_o`` is high from cycle S+1 to the cycle before ``done_o``. In the cycle
in which ``done_o`` is high, ``busy_o`` is low and every output shows the new
values, the die claims included. They stay valid until the next ``done_o`` or
``cut_done_o``. When ``glob_i.cap_en`` is 0 in cycle S, nothing starts and
every output keeps its value.

The schedule below is the worst case at 8 partitions and 32 cores, with the
averages arriving by cycle S+310.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Step
     - Cycles
     - Cycles after S
     - Notes
   * - Setup (limit and demands, floor claims, weights)
     - 3
     - 1 to 3
     -
   * - Floor phase
     - 340
     - 4 to 343
     - 26 sweeps of NumParts + 5 cycles
   * - Reservation phase
     - 11
     - 344 to 354
     - one check cycle, NumParts grants and two to drain
   * - Surplus setup
     - 1
     - 355
     -
   * - Surplus phase, fair share or hard cap
     - 340
     - 356 to 695
     - as the floor phase
   * - Core phase start
     - 2
     - 696 to 697
     -
   * - Core levels
     - 208
     - 698 to 905
     - 16 sweeps of NumCores/4 + 5 cycles
   * - Residue shares
     - 20
     - 906 to 925
     - 16 products, one per cycle
   * - Core grants
     - 40
     - 926 to 965
     - one core per cycle
   * - Domain levels
     - 21
     - 966 to 986
     - one domain per cycle, 12-stage pipeline
   * - Domain grants
     - 37
     - 987 to 1023
     - one core per cycle
   * - ``done_o``
     -
     - 1024
     -

``done_o`` therefore comes at most 1,024 cycles after the strobe. In general
the check cycle of the reservation phase waits until three things are done:
the floor phase, the leakage sums l_p (complete in cycle S+NumCores+1) and the
claims of the cores with the sum a_u (complete NumCores+2 cycles after the
``avg_valid_i`` pulse). If W is the last check cycle, ``done_o`` comes in
cycle W + Ls + 340 at the full size, where Ls is the length of the surplus
phase. A search takes 340 cycles, a search whose claims all fit only its claim
check and grant pass (28 cycles), and the strict-priority phase 10 cycles. A
floor phase whose claims fit likewise ends after 28 cycles.

With the averages in cycle A, the claims are complete in cycle A+34, so a
pulse later than S+310 delays the reservation phase and ``done_o`` comes in
cycle A+714, within the specification's 2,000 cycles for any A up to S+1,286.

Cuts
----

A cut lets the exchange unit lower the die's limit within a period. The
exchange unit lowers ``die_limit_i`` and raises ``cut_i`` for one cycle, call
it cycle C. The allocator then runs every phase again, floor, reservations,
surplus, core phase and domain caps, on the claims of the last boundary
allocation and a new L. It publishes every budget, the status outputs and the
die claims together with a one-cycle ``cut_done_o``. ``done_o`` does not
pulse for a cut, so the PI loops, which update only after ``done_o``, run
once per period after the boundary allocation.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Input
     - In a cut
   * - ``plat_pwr_limit_i``, ``die_limit_i``
     - Read in cycle C.
   * - ``glob_i.socket_limit``, ``policy``, ``parts_in_use``, ``part_i``,
       ``core_map_i``
     - The active copies, which are those of the last boundary allocation,
       since they change only at a strobe. The effective demands and the core
       membership are kept from that allocation.
   * - ``dom_cap_i``, ``dom_sust_pwr_i``
     - Not read. The cut uses the caps of the last boundary allocation.
   * - Core claims, the sum a_u and the leakage sums l_p
     - Kept from the last boundary allocation. ``avg_valid_i``,
       ``core_avg_i``, ``core_leak_i`` and ``glob_i.headroom`` are not read.

The new L is min(``socket_limit``, ``plat_pwr_limit_i``, ``die_limit_i``)
with the last two from cycle C. A cut therefore publishes what the last
boundary allocation would have published with that L, and the same die
claims. L may be higher or lower than before.

A cut starts only when all of the following hold in cycle C. Otherwise
``cut_i`` is ignored, nothing runs, ``busy_o`` stays low and no
``cut_done_o`` follows.

* ``glob_i.cap_en`` is 1.
* ``tick_i.period`` is 0.
* ``busy_o`` is 0. An assertion flags ``cut_i`` while busy.
* A boundary allocation has published since reset, and no period strobe has
  come since it started. A strobe with capping disabled loads new active
  copies without an allocation, so the claims of the last allocation no
  longer match them. The last published budgets then stand until the next
  boundary allocation, which takes the new limit.

A cut in the cycle of ``done_o`` is accepted. ``busy_o`` is high from cycle
C+1 to the cycle before ``cut_done_o``. A cut runs the schedule of a boundary
allocation whose averages come early, because its claims and leakage sums are
ready at once. ``cut_done_o`` therefore comes at most 1,024 cycles after
cycle C at the full size, and at most 694 cycles after it in strict-priority
mode. The exchange unit raises ``cut_i`` only when at least 2,048 cycles
remain before the next strobe, so a cut ends at least 1,024 cycles before
that strobe and no strobe meets a busy allocator.

Collisions and special cases
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Mode or partition register write while the allocator runs
     - Only the pending copy changes. The running allocation uses the active
       copies loaded at its strobe.
   * - ``avg_valid_i`` in cycle S
     - Used by this allocation.
   * - ``avg_valid_i`` after cycle S, before the floor phase ends
     - The claims are computed at once, and the reservation phase starts when
       the floor phase ends.
   * - ``avg_valid_i`` after the floor phase ends
     - The allocator waits for it before the reservation phase, with
       ``busy_o`` high.
   * - A second ``avg_valid_i`` pulse during one allocation
     - Ignored. The first pulse in or after cycle S is used.
   * - ``avg_valid_i`` while idle
     - Ignored.
   * - ``glob_i.cap_en`` cleared during an allocation
     - The allocation completes and publishes. The next strobe starts none.
   * - ``glob_i.cap_en`` cleared during a cut
     - The cut completes and publishes with ``cut_done_o``. A later cut is
       ignored while capping stays disabled.
   * - ``glob_i.cap_en`` set between strobes
     - The first allocation starts at the next strobe.
   * - Period strobe while busy (the timebase minimum prevents it)
     - The running allocation is abandoned without ``done_o`` and a new one
       starts. An assertion flags it.
   * - Period strobe while a cut runs (the exchange unit's guard of 2,048
       cycles prevents it)
     - The cut is abandoned without ``cut_done_o`` and a boundary allocation
       starts. The same assertion flags it.
   * - ``cut_i`` in the cycle of a period strobe (the guard prevents it too)
     - The cut is ignored and the boundary allocation starts. It samples
       ``die_limit_i`` in that cycle, so it takes the new limit.
   * - ``cut_i`` while busy
     - Ignored. An assertion flags it.
   * - ``cut_i`` with capping disabled, or before any boundary allocation
       has published
     - Ignored (see Cuts).
   * - ``die_limit_i`` changes between strobes without ``cut_i``
     - No effect until the next allocation or cut.
   * - ``plat_pwr_limit_i``, ``die_limit_i``, ``dom_cap_i`` or
       ``dom_sust_pwr_i`` change during an allocation or a cut
     - No effect until the next allocation. The first two also take effect
       at the next cut.
   * - Partition not in use, or with no core
     - Budget 0, and every core mapped to it gets budget 0. The average
       power of such a core is reserved in R_u.
   * - Idle partition (demand 0) in use with leaking cores
     - Budget R_p = its leakage, so that its PI loop sees no error and the
       other partitions share only what the leakage leaves.
   * - Weight 0
     - No surplus in fair-share and hard-cap modes.
   * - POLICY value 3
     - Treated as fair share.
   * - Guarantees summing to exactly L, every partition demanding at least
       its guarantee (and, in hard-cap mode, capped at or above it)
     - Every partition receives exactly its guarantee, and no surplus
       remains.

A reset abandons a running allocation or cut. ``busy_o``, ``done_o`` and
``cut_done_o`` are 0 from the reset on, and the budgets, status outputs and
die claims are 0 until the first ``done_o``. A cut before that is ignored,
because nothing has been published to cut.
