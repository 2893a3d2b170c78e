Power estimation
================

kpc_pwr_est turns the event deltas that every core sends once per window into a
power estimate for that core. The estimate is the weighted event sum (dynamic
power) plus leakage interpolated from a voltage and temperature table. Four
shared 16 by 12 bit multiply-accumulate lanes and one leakage interpolator
serve all cores in turn, one core every 4 cycles. The unit also sums the latest
estimates into partition, domain and socket power at every window strobe, and
turns the per-core sums of a control period into averages at every period
strobe.

All power values are unsigned with 1 LSB = 2^-10 W. Per-core values are 16
bits and sums are 24 bits.

In this chapter cycle numbers count clock cycles. An input "in cycle t" is
high or valid during cycle t and sampled on the rising edge at the end of it.
An output "in cycle t" is the value seen during cycle t, so a registered
response to an input in cycle t appears at the earliest in cycle t+1.

Ports
-----

============== ===== ================================= =================================================
Port           Dir   Type                              Use
============== ===== ================================= =================================================
clk_i          in    logic                             Clock
rst_ni         in    logic                             Active-low reset, synchronized
tick_i         in    tick_t                            Timebase strobes (window and period are used)
period_recip_i in    recip_t (25 bits)                 floor(2^24 / active period_windows)
glob_i         in    glob_regs_t                       weight_shift and idle_thr are used
core_map_i     in    part_idx_t [NumCores]             Active core-to-partition map
weight_i       in    weight_t [NumEvents]              Event weights, 12-bit unsigned
leak_i         in    leak_table_t                      Leakage table, entry leak_i[v][t] is 16 bits
dom_state_i    in    dom_state_t [NumDomains]          vcode is the domain voltage code
temp_i         in    temp_t [NumSensors]               Screened temperature code of each core
evt_valid_i    in    logic [NumCores]                  Event strobe of each core
evt_delta_i    in    delta_t [NumCores][NumEvents]     Event deltas, 16-bit unsigned
dispatch_i     in    disp_t [NumCores]                 Dispatch limit at the core pins
est_o          out   est_rec_t                         One-cycle record per finished estimate
core_est_o     out   pwr_core_t [NumCores]             Latest total estimate of each core
core_leak_o    out   pwr_core_t [NumCores]             Latest leakage of each core (total less dyn)
idle_o         out   logic [NumCores]                  Core idle flags
overrun_o      out   logic [NumCores]                  One-cycle pulse per overwritten capture
win_valid_o    out   logic                             One-cycle pulse, window sums ready
part_pwr_o     out   pwr_t [NumParts]                  Partition power of the last window
dom_pwr_o      out   pwr_t [NumDomains]                Domain power of the last window
socket_pwr_o   out   pwr_t                             Socket power of the last window
avg_valid_o    out   logic                             One-cycle pulse, period averages ready
core_avg_o     out   pwr_core_t [NumCores]             Average power of each core over the last period
part_avg_o     out   pwr_t [NumParts]                  Average power of each partition over the last period
============== ===== ================================= =================================================

Every output is driven from a register.

Event capture and scheduling
----------------------------

When evt_valid_i[c] is high in cycle t, the 16 deltas of core c are copied into
the core's capture register and the core is marked pending from cycle t+1.

A scheduler grants one pending core at a time. A grant can be made in any cycle
in which at least one core is pending and no grant was made in the three cycles
before, so two grants are always at least 4 cycles apart. The scheduler is
round-robin. It grants the lowest-numbered pending core above the core granted
last, wrapping around from the highest core to core 0. After reset the first
grant goes to the lowest-numbered pending core.

In the grant cycle g the core's deltas are copied out of the capture register,
the core's pending mark is cleared, and the voltage code and temperature are
sampled. The voltage code is dom_state_i[c / CoresPerDomain].vcode and the
temperature is temp_i[c], both as seen in cycle g. The finished estimate appears
on est_o in cycle g+11.

A core that strobes while no other core is pending, with no grant made in
cycles t-2 to t, is granted in cycle t+1, and its estimate appears in cycle
t+12. When all 32 cores strobe in the same cycle
t, core c is granted in cycle t+1+4c and its estimate appears in cycle t+12+4c,
so the last one appears in cycle t+136. A pending core waits at most 128 cycles
for its grant, so a core that strobes every 160 cycles or slower never
overruns.

Overrun
~~~~~~~

A strobe for core c in cycle t while core c is pending and is not granted in
cycle t overwrites the capture register. The older deltas are lost, the newer
deltas are used by the next grant, and overrun_o[c] is high in cycle t+1.

A strobe in the same cycle as the grant of its own core is not an overrun. The
grant takes the older deltas, and the newer deltas become pending.

Dynamic power
-------------

For a core with deltas d[e] and weights w[e] (weight_i[e]), e = 0 to 15:

.. code-block:: text

   D   = sum over e of d[e] * w[e]                 exact, below 2^32
   dyn = min(floor(D / 2^s), 65535)                s = glob_i.weight_shift

With fewer than 16 events configured, the missing terms are zero. The weights
are read in cycles g+1 to g+4 and weight_shift in cycle g+9.

Leakage
-------

The leakage table has 16 voltage points and 8 temperature points. With voltage
code V (8 bits) and temperature code T (12 bits):

=========== =============== ======================= ===============================
Axis        Index           Fraction                Upper neighbour
=========== =============== ======================= ===============================
Voltage     vi = V[7:4]     vf = V[3:0], in 1/16    vj = vi + 1, or 15 when vi = 15
Temperature ti = T[11:9]    tf = T[8:0], in 1/512   tj = ti + 1, or 7 when ti = 7
=========== =============== ======================= ===============================

At the top segment of an axis the upper neighbour is the same point, so the
value is flat across that segment. The interpolator reads one temperature
row of the table per cycle and interpolates a and b through one voltage
multiplier in consecutive cycles, then b - a through the temperature
multiplier. Every step rounds toward minus infinity (floor, an arithmetic
right shift of a signed product):

.. code-block:: text

   a    = L[vi][ti] + floor((L[vj][ti] - L[vi][ti]) * vf / 16)
   b    = L[vi][tj] + floor((L[vj][tj] - L[vi][tj]) * vf / 16)
   leak = a + floor((b - a) * tf / 512)

L[v][t] is leak_i[v][t]. The differences are signed 17-bit values. Each of a, b
and leak lies between the smallest and largest of the points it is built from,
so leak always fits 16 bits and needs no saturation. Row ti of the table is
read in cycle g+1 and row tj in cycle g+2.

Total and published record
--------------------------

.. code-block:: text

   total = min(dyn + leak, 65535)

In cycle g+11 the unit drives est_o.valid high for one cycle with est_o.core =
c, est_o.dyn = dyn and est_o.total = total. In the same cycle core_est_o[c]
changes to total, core_leak_o[c] changes to total - dyn and idle_o[c] takes
the new idle value. est_o.valid is low in every other cycle, and at most one
record is valid in any cycle.

core_leak_o[c] is the leakage part of the core's latest total. It equals leak
unless the total saturated, and the allocator reserves it for the core.

Idle
~~~~

A core is idle when its dynamic power per permitted dispatch slot is below
the idle threshold. Activity is measured with the limit the core ran under,
so a core held at the wake level is judged by what it does with the slots it
has, and a core that wants to run leaves idle.

The unit tracks the lowest dispatch limit at the core pins (dispatch_i[c])
over each core's measured window. The window of a strobe in cycle t runs from
the core's previous strobe cycle to cycle t, both included, or from the first
cycle after reset for the first strobe. The lowest limit Lw is captured with
the deltas and follows them. A strobe that overwrites a pending capture
replaces Lw too, and a grant takes the Lw of the deltas it takes. In cycle
g+11, when the record appears, idle_o[c] changes to

.. code-block:: text

   idle = (dyn * 15 < idle_thr * Lw)          idle_thr = glob_i.idle_thr in cycle g+9

Both products are exact 20-bit values. At a limit of 15 for the whole window
this is dyn < idle_thr, and at a lower limit the threshold is scaled down by
Lw/15. idle_o[c] holds between records, so a new idle_thr takes effect at the
core's next record. idle_o is 0 during reset and until the core's first
record.

The lowest limit of the window is used, not the last or the average, because
it gives the smallest threshold of any limit in force. A window that was
partly spent at a low limit (a wake ramp, a droop throttle) can therefore only
make the core look busier. If the core's activity is in proportion to its
limit, and its dynamic power at a limit of 15 is at least idle_thr, it is not
idle after any record, whatever limits it ran under.

A limit of 0 anywhere in the window makes Lw = 0, and the core is not idle
whatever its activity, because such a window carries no information about
demand. The core is released and its next window decides again. For the same
reason a wake level of 0 is refused by the configuration unit. An idle_thr of
0 turns idle detection off.

============================================ ========= ==================== ========
Case (idle_thr = 512, 0.5 W)                 dyn       Lw                   idle
============================================ ========= ==================== ========
Thread at full limit, 3 W                    3072      15                   0
Same thread held at wake level 2, 0.4 W      410       2 (6150 vs 1024)     0
Memory-stalled core, 0.3 W at full limit     307       15 (4605 vs 7680)    1
No events                                    0         2                    1
Any activity, limit 0 seen in the window     any       0                    0
============================================ ========= ==================== ========

Accuracy
~~~~~~~~

The floor steps lose less than 1 LSB in dyn and less than 2 LSB in leak, so an
unsaturated total is below the exact double-precision value by less than 3 LSB
(0.005% of the 16-bit full scale). The exact value uses the same clamped
neighbours and the fractions vf/16 and tf/512.

Window sums
-----------

At every window strobe (tick_i.window high in cycle w) the unit takes a
snapshot E[c] of core_est_o as seen in cycle w, and of core_map_i as seen in
cycle w. An estimate that appears in cycle w is part of the snapshot, and one
that appears in cycle w+1 is not. Because the map active copy changes at the
end of a period strobe cycle, the window that ends at a period boundary is
summed with the map that was in force during that window.

.. code-block:: text

   part_pwr[p]  = sum of E[c] over cores c with map[c] = p
   dom_pwr[d]   = sum of E[c] over cores c with c / CoresPerDomain = d
   socket_pwr   = sum of E[c] over every core

Every core counts in the partition its map entry names, whether or not that
partition is in use, so the partition sums add up to the socket sum. A map
entry of NumParts or above puts the core in no partition (it still counts in
its domain and the socket). The sums are exact, and the largest (32 cores of
65535) fits 24 bits.

win_valid_o is high in cycle w+NumCores+3 (w+35 with 32 cores), and
part_pwr_o, dom_pwr_o and socket_pwr_o change in that cycle and hold until the next win_valid_o. All three are 0
after reset until the first pulse.

Period averages
---------------

Each core has a 32-bit period sum S[c] that is 0 after reset and after every
average. At every window strobe the snapshot E[c] is added to S[c]. When the
window strobe is also a period strobe (tick_i.period high in cycle w), the
snapshot of cycle w is added first and the sum is then turned into the
average:

.. code-block:: text

   R         = period_recip_i as seen in cycle w
   avg[c]    = min(floor(S[c] * R / 2^24), 65535)
   part_avg[p] = sum of avg[c] over cores c with map'[c] = p

R is the reciprocal of the period that ends in cycle w. It changes together
with the active period_windows at the end of cycle w, so the value of cycle w
is the right one. S[c] cannot overflow, because a period has at most 65535
windows. Because R and the product are rounded down, avg[c] is below the exact
mean S[c]/N of the N windows by less than 1 + S[c]/2^24 LSB, which is under 1.4
LSB at the default 100 windows.

map' is core_map_i as seen from cycle w+1 on, which is the map that becomes
active at this boundary. A core that moves to another partition at a boundary
therefore takes its measured power with it, together with its new budget. Map
entries of NumParts or above count in no partition, and partitions that are not
in use are summed like the others.

avg_valid_o is high in cycle w+NumCores+6 (w+38 with 32 cores), and
core_avg_o and part_avg_o change in that cycle and hold until the next pulse.
They are 0 after reset until the first pulse. S[c] starts again from 0 with
the next window strobe.

The first period after reset averages every window strobe since reset with the
reciprocal of cycle w, so it is exact only when the timebase was not changed
during that period.

Timing summary
--------------

==================================================== =====================
Event                                                Cycle
==================================================== =====================
Strobe of core c, no other core pending              t
Grant, voltage and temperature sampled               g = t+1
Record on est_o, core_est_o, core_leak_o, idle_o     g+11
Overrun pulse for a strobe in cycle t                t+1
Window strobe, snapshot of core_est_o and map        w
win_valid_o, window sums change                      w+NumCores+3
avg_valid_o, averages change (period strobe in w)    w+NumCores+6
==================================================== =====================

Collisions
----------

======================================================== =======================================================
Case                                                     Outcome
======================================================== =======================================================
Strobe while the core is pending                         Newer deltas win, overrun_o[c] pulses one cycle later
Strobe in the grant cycle of the same core               Older deltas are estimated, newer deltas become pending
Estimate on est_o in the window strobe cycle             Included in that window's sums and period sums
Estimate on est_o one cycle after the window strobe      Counted at the next window strobe
Period strobe                                            Last window added before the average, reciprocal of
                                                         the ending period, partition averages with the new map
Weights, weight_shift or leakage table changed while     The estimate in flight may use old and new values
an estimate is in flight                                 (register writes take effect on the next use)
======================================================== =======================================================

Window strobes are at least 200 cycles apart, so the window sweep and the
average sweep always finish before the next strobe.

Reset
-----

Reset clears every pending mark, estimate, idle flag, period sum, window sum and
average to 0, sets the lowest-limit trackers to 15, and the next grant goes to
the lowest-numbered pending core.
Strobes while reset is asserted are ignored. All outputs are 0 during reset.
