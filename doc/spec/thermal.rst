Thermal protection
==================

``kpc_therm`` screens the 32 temperature sensors, keeps a warn and a trip
flag per sensor with a shared hysteresis, flags sensors that are out of range
or stuck, and filters the asynchronous PROCHOT input. Its domain outputs go
straight to ``kpc_dvfs_seq``. ``dom_warn_o[d]`` caps domain ``d`` at its
thermal ceiling ratio, and ``dom_floor_o[d]`` forces it to its floor ratio.
Neither passes through the allocator.

Sensor ``i`` belongs to core ``i`` and to domain ``i / 4``.

Every register of the unit is reset by the active-low asynchronous block
reset, and the unit has no other reset. After reset every flag, every
``temp_o`` value and ``prochot_o`` are 0, the screening pointer is at sensor
0, and the stuck-sensor state of every sensor is cleared (last code 0, age 0,
reference power 0, moved flag clear, no bucket pending).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``tick_i``
     - in
     - ``bucket`` ages the stuck-sensor counters. ``window`` and ``period``
       are not used.
   * - ``glob_i``
     - in
     - Fields read: ``therm_hyst``, ``sensor_min``, ``sensor_max``,
       ``stuck_buckets``, ``stuck_delta``.
   * - ``sensor_regs_i[i]``
     - in
     - ``warn`` and ``trip`` thresholds (12-bit codes) and ``mask``.
   * - ``sensor_i[i]``
     - in
     - 12-bit code, synchronous to the clock, rising with temperature.
   * - ``prochot_ni``
     - in
     - PROCHOT, asynchronous, active low.
   * - ``core_est_i[c]``
     - in
     - Latest total power estimate of core ``c`` (2^-10 W), used by the
       stuck-sensor rule.
   * - ``core_leak_i[c]``
     - in
     - Leakage part of ``core_est_i[c]`` (2^-10 W), used by the
       stuck-sensor rule.
   * - ``temp_o[i]``
     - out
     - Screened code of sensor ``i`` for the leakage table. Reset 0.
   * - ``warn_o[i]``, ``trip_o[i]``, ``fault_o[i]``
     - out
     - Per-sensor flags. Reset 0.
   * - ``prochot_o``
     - out
     - Synchronized and filtered PROCHOT, active high. Reset 0.
   * - ``dom_warn_o[d]``
     - out
     - OR of ``warn_o`` over the four sensors of domain ``d``.
   * - ``dom_floor_o[d]``
     - out
     - OR of ``trip_o`` and ``fault_o`` over the four sensors of ``d``, OR
       ``prochot_o``.

``dom_warn_o`` and ``dom_floor_o`` are combinational from the flag and
PROCHOT registers, so they change in the same cycle as the flags.

Screening
---------

One sensor is screened per cycle. A pointer steps through sensors 0 to 31
and wraps, one step per cycle from reset, so every sensor is screened once
every 32 cycles (12.5 times per 400-cycle window). When sensor ``i`` is
screened in cycle ``t``, the unit samples ``sensor_i[i]``, the sensor's
registers, its bucket-pending bit, ``core_est_i[i]`` and ``core_leak_i[i]`` in cycle ``t`` and
the global fields in cycle ``t+1``. The sensor's flags and ``temp_o[i]``
show the result from cycle ``t+2``. The pointer is at sensor 0 in the first
cycle after reset, so sensor ``i`` is screened in cycles ``t`` with
``t mod 32 = i``, counting the first cycle after reset as cycle 0. A code
that is stable on ``sensor_i[i]`` from cycle ``c`` on is therefore reflected
in the flags by cycle ``c+33`` at the latest.

Register changes (thresholds, mask, hysteresis, range) take effect at the
sensor's next screening. Between screenings every output of the sensor
holds.

Thresholds and hysteresis
-------------------------

With ``x`` the sampled code, ``W`` and ``T`` the sensor's warn and trip
thresholds and ``H`` the shared ``therm_hyst``, each screening of an
unmasked sensor that is not faulted updates the two flags as follows. The
sums are 13 bits wide and never wrap.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Flag
     - Set when
     - Cleared when
   * - Warn
     - ``x >= W``
     - ``x + H < W``
   * - Trip
     - ``x >= T``
     - ``x + H < T``

Otherwise the flag keeps its value. The two rules cannot both hold. A
threshold of 0 sets its flag at every screening. A threshold at or below
``H`` makes a set flag impossible to clear except by masking the sensor.
The flags are independent, so a trip threshold below the warn threshold is
allowed and gives a trip flag without a warn flag.

Faults
------

A sensor is faulted when it is out of range or stuck. ``fault_o[i]`` is
the OR of the two conditions, and each is evaluated at every screening.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Condition
     - Set when
     - Cleared when
   * - Out of range
     - ``x < sensor_min`` or ``x > sensor_max``
     - at the first screening with the code in range
   * - Stuck
     - stuck rule below
     - at the first screening with a code different from the last code, or
       with ``stuck_buckets`` at 0

A faulted sensor counts as above both thresholds. At a screening that finds
the sensor faulted, its warn and trip flags are set and ``temp_o[i]`` is
``12'hFFF``. When the fault clears, the flags are released by the normal
hysteresis rule from the code, so they stay set until the code falls below
the thresholds minus the hysteresis.

Stuck sensor rule
~~~~~~~~~~~~~~~~~

A flat code under flat power is a steady state and not a fault. A sensor is
stuck only if its code has stayed the same for ``stuck_buckets`` buckets
counted from the moment its core's dynamic power first moved by more than
``stuck_delta`` away from the power at the last code change. A code that
sat still through a long idle period is therefore not faulted at the first
load step, because the silicon gets the full count of buckets to warm. Each
sensor keeps a last code ``K``, a reference power ``Q``, a moved flag ``M``,
an 8-bit age ``A`` in buckets and a bucket-pending bit. A bucket strobe
(``tick_i.bucket``) in cycle ``b`` sets the pending bit of every sensor. A
screening in cycle ``t`` consumes the pending bit that was set before cycle
``t``. A strobe in the screening cycle itself stays pending for the next
screening. With ``x`` the code and ``p = core_est_i[i] - core_leak_i[i]``,
the dynamic power of the core, sampled at the screening:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Update
   * - ``x != K``
     - ``K = x``, ``Q = p``, ``M = 0``, ``A = 0``, stuck cleared
   * - ``x == K``, ``M = 0``
     - ``A = 0``. ``M`` is set if ``|p - Q| > stuck_delta``. The pending
       bit is consumed without counting
   * - ``x == K``, ``M = 1``
     - ``A = min(A + pending, 255)``. Stuck is set when ``stuck_buckets``
       is not 0 and the new ``A >= stuck_buckets``

A ``stuck_buckets`` value of 0 turns the stuck rule off. At each screening
with the rule off, ``K``, ``Q`` and ``M`` are updated as in the table, but
``A`` is set to 0 and stuck is cleared whatever the code. Writing
STUCK.BUCKETS to 0 therefore clears a stuck fault at the sensor's next
screening, and its domain leaves the floor ratio unless another flag holds
it there. When you turn the rule on again, the age starts from 0 at the
first screening after the write, so a sensor that is still frozen after a
power move is declared stuck after the full ``stuck_buckets`` buckets again.

The rule leaves the leakage out because the leakage estimate is taken from
this sensor's own screened code, and from ``12'hFFF`` while the sensor is
faulted. A total that included it would move whenever the sensor's own
fault began or ended, although the core's power did not, and after a short
out-of-range reading a healthy sensor in a thermal steady state would be
declared stuck and hold its domain at the floor ratio.

Once set, stuck holds until the code changes or the rule is turned off,
also when the power returns to ``Q``. The fault therefore comes at the
screening that consumes the ``stuck_buckets``-th bucket strobe after the
screening that saw the move, which is at least ``stuck_buckets - 1`` buckets
and at most ``stuck_buckets`` buckets and 64 cycles after the power moved.
The power is compared at the screenings only. The stuck state is tracked for
masked sensors too, but a masked sensor never reports it.

Masked sensors
--------------

A masked sensor is ignored. At each screening with ``mask`` set its warn,
trip and fault flags are cleared and ``temp_o[i]`` takes the raw sampled
code, so the leakage table still sees a temperature. When the mask is
cleared, the next screening starts from cleared flags.

Outputs per sensor
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - State at the screening
     - ``warn_o``, ``trip_o``
     - ``fault_o``
     - ``temp_o``
   * - Masked
     - 0
     - 0
     - raw code
   * - Faulted, unmasked
     - 1
     - 1
     - ``12'hFFF``
   * - Healthy, unmasked
     - hysteresis rule
     - 0
     - raw code

PROCHOT
-------

``prochot_ni`` passes through a two-flop synchronizer (reset to the
inactive level) and then a glitch filter of 4 samples. The filter output
``prochot_o`` changes only after 4 consecutive synchronized samples that
differ from it. A low level seen at the first synchronizer flop at 4
consecutive rising edges ``k`` to ``k+3`` raises ``prochot_o`` at edge
``k+5``, so it is visible 5 cycles after the first low sample. Release is
symmetric, after 4 consecutive high samples. A pulse (low or high) that
covers fewer than 4 sampling edges never changes ``prochot_o``, and the
count restarts at every sample that matches the output. Because the input
is asynchronous, the first sample edge of a change can land one cycle
later than the ideal one.

``prochot_o`` forces every domain to its floor ratio through
``dom_floor_o`` and is reported in the status register.

Latency summary
---------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycles
   * - Sensor sampled to flag, ``temp_o`` and domain outputs
     - 2
   * - Stable code to flags, worst case
     - 33
   * - First low PROCHOT sample to ``prochot_o`` and ``dom_floor_o``
     - 5
   * - Bucket strobe to its age count
     - at most 33

Assertions
----------

The unit asserts that the screening pointer stays below the sensor count,
that a masked sensor never reports a flag, that a faulted sensor reports
``12'hFFF`` with both flags set, and that ``prochot_o`` changes only after 4
equal synchronized samples.
