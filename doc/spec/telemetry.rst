Telemetry and interrupts
========================

kpc_telem keeps the figures that management firmware reads to bill and to
monitor the die: a 48-bit energy accumulator per partition, residency, droop and
prediction counters per core and per domain, counters of the die-to-die budget
exchange, and the interrupt status with its level interrupt line.

Cycle numbers follow the convention of the power estimation chapter. An input
in cycle t is sampled at the end of cycle t, and a registered result appears
in cycle t+1 at the earliest.

Ports
-----

============ ===== ========================= ===================================================
Port         Dir   Type                      Use
============ ===== ========================= ===================================================
clk_i        in    logic                     Clock
rst_ni       in    logic                     Active-low reset, synchronized
tick_i       in    tick_t                    Timebase strobes (window is used)
glob_i       in    glob_regs_t               irq_en is used
win_valid_i  in    logic                     Window sums valid, from kpc_pwr_est
part_pwr_i   in    pwr_t [NumParts]          Partition power of the last window
stretch_i    in    level_t [NumCores]        Stretch level at the core pins
dispatch_i   in    disp_t [NumCores]         Dispatch limit at the core pins
droop_evt_i  in    logic [NumCores]          Pulse when a core's droop level leaves 0
dom_therm_i  in    logic [NumDomains]        Domain under a thermal warn or floor
peak_thr_i   in    logic [NumDomains]        Domain peak-throttled
pred_evt_i   in    logic [NumDomains]        Pulse when a domain's prediction level leaves 0
pred_level_i in    level_t [NumDomains]      Prediction level of each domain
d2d_evt_i    in    d2d_evt_t                 Exchange events from kpc_d2d
irq_cause_i  in    irq_vec_t                 Interrupt causes, levels or pulses
irq_clear_i  in    irq_vec_t                 Write-one-to-clear pulses
cnt_req_i    in    cnt_req_t                 Counter read request (valid, index)
cnt_rsp_o    out   cnt_rsp_t                 Counter read response (valid, data)
energy_o     out   energy_t [NumParts]       Energy accumulators
irq_status_o out   irq_vec_t                 Interrupt status
irq_o        out   logic                     Level interrupt
============ ===== ========================= ===================================================

Every output is driven from a register.

Energy
------

When win_valid_i is high in cycle v, every accumulator adds its partition's
power:

.. code-block:: text

   energy[p] = (energy[p] + part_pwr_i[p]) mod 2^48

energy_o shows the new value from cycle v+1. 1 LSB is 2^-10 W times one
window. The accumulators wrap and are 0 after reset.

Residency and droop counters
----------------------------

The unit keeps 132 counters of 32 bits. They count cycles or events as listed
below and wrap at 2^32.

=============== ================================ ===========================================
Index           Counter                          Counts
=============== ================================ ===========================================
c               Core c stretched cycles          cycles with stretch_i[c] != 0
32 + c          Core c dispatch-limited cycles   cycles with dispatch_i[c] < 15
64 + c          Core c droop events              cycles with droop_evt_i[c] high
96 + d          Domain d thermal-limit cycles    cycles with dom_therm_i[d] high
104 + d         Domain d peak-throttle cycles    cycles with peak_thr_i[d] high
112 + d         Domain d prediction events       cycles with pred_evt_i[d] high
120 + d         Domain d prediction cycles       cycles with pred_level_i[d] != 0
128             Grants sent                      cycles with d2d_evt_i.grant_sent high
129             Grant resends                    cycles with d2d_evt_i.resend high
130             Reports received                 cycles with d2d_evt_i.report_rx high
131             Link-down cycles                 cycles with d2d_evt_i.link_down high
=============== ================================ ===========================================

kpc_d2d raises link_down in every cycle in which the link is down and its role
is primary or secondary, so a standalone die leaves counters 128 to 131 at 0.

Indices of cores and domains that the configuration does not have read 0.

Counting happens in two steps. Each counter has a 16-bit window counter that
counts input cycles, and at every window strobe the window counters are added
into the 32-bit counters through one shared adder. The 32-bit counters sit in a
64-word by 128-bit array, four counters to a word (index i is word i/4, lane
i mod 4), of which the lower 33 words hold counters. The array is placed as
two 128-word by 64-bit single-port RAM macros side by side, of which the lower
64 words are used. The macros have
no write mask and give valid read data only in the cycle after a read, so
the update reads a whole word, adds into a copy of it and writes the whole
word back, and a counter read takes its lane in the cycle after the array
is read.

The inputs are registered once before they count. The update that follows a
window strobe in cycle w empties counter i's window counter in cycle w+2+i, so
counter i receives exactly the input cycles t with w' + i < t <= w + i, where w'
is the previous window strobe. Every input cycle is counted exactly once. The
new value of word k (counters 4k to 4k+3) is written to the array in cycle
w+6+4k, and the update ends with word 32 in cycle w+134. The shortest allowed
window (200 cycles) leaves room for the update, because the next strobe comes
in cycle w+200 at the earliest.

Counter reads
-------------

kpc_cfg reads a counter by a one-cycle request with cnt_req_i.valid high and
the index in cnt_req_i.index. The unit answers with one cycle of cnt_rsp_o.valid
and the counter value in cnt_rsp_o.data.

================================ ==============================
Situation at the request cycle r Response cycle
================================ ==============================
No update running                r+2
Update running                   r+2 to r+4
Array clear after reset          r+2, data 0
================================ ==============================

Only one request may be outstanding, so a new request can be sent in the cycle
of the previous response at the earliest. Reads are served while the update
runs. A read of a word that the update is changing returns the whole counter
either before or after that window's addition, never a mix. Exactly, a request
for word k after the window strobe in cycle w returns the old value when it
arrives in or before cycle w+4+4k and the new value when it arrives in or after
cycle w+5+4k.

Interrupts
----------

Each bit i of the status register follows

.. code-block:: text

   status[i](t+1) = (status[i](t) and not irq_clear_i[i](t)) or irq_cause_i[i](t)

so a bit is set in every cycle its cause is high, and a set in the same cycle
as a clear wins. irq_status_o shows the status register.

.. code-block:: text

   irq_o(t+1) = OR over i of (status[i](t+1) and glob_i.irq_en[i](t))

irq_o therefore rises in the same cycle as the status bit that causes it and
follows a change of irq_en one cycle later.

============ ============================================
Bit          Cause
============ ============================================
0            Thermal warn
1            Thermal trip
2            Sensor fault
3            PROCHOT
4            Peak throttle
5            Sustained limit active
6            Estimate overrun
7            Allocation oversubscription
8            Core mapped to a partition not in use
9            Handshake timeout
10           Link lost while the exchange role is active
11           Peer silent for the programmed number of resends
12           Socket oversubscription of the guaranteed claims
============ ============================================

Causes 0 to 9 come from irq_cause_i. Causes 10 to 12 come from
d2d_evt_i.link_lost, d2d_evt_i.silent and d2d_evt_i.oversub, ORed with the
same bits of irq_cause_i, and follow the same rule. A standalone die never
raises them.

Collisions
----------

=============================================== =======================================================
Case                                            Outcome
=============================================== =======================================================
Cause high and clear of the same bit, one cycle Bit stays set
Counter read during the window update           Whole old or new value, by the cycle rule above
Counter read during the array clear             Response 0 in cycle r+2
Input condition in cycle w+i+1 or later for     Counted in the next update
counter i, window strobe in cycle w
Window strobe during the array clear            Update starts when the clear ends
=============================================== =======================================================

Reset
-----

Reset clears the energy accumulators, the window counters, the interrupt
status and irq_o. The counter array is cleared in the 64 cycles after reset
ends, one word per cycle, and reads in that time return 0. Requests while
reset is asserted get no response. The first window strobe comes at least 200
cycles after reset, so in normal operation no update meets the clear.
