Current limits
==============

``kpc_cur_lim`` keeps every rail and the socket inside their current limits.
It runs two checks on the estimate stream of ``kpc_pwr_est``. The rail check
recomputes a domain's power whenever an estimate record of one of its cores
arrives, compares it with the domain's peak current limit at the domain
voltage, and forms the domain's current with one multiply by a reciprocal.
The socket check keeps the latest current of every domain and compares
their sum, and the window's socket current projected from the records seen
so far, with the platform current limit at every rail evaluation, in the
same cycle as the rail compare. It releases its flag only when a window
closes at or below the release limit. Either check raises the domain's
peak-throttle flag ``peak_thr_o[d]``, which
``kpc_ramp_lim``, ``kpc_pi``, ``kpc_dvfs_seq`` and ``kpc_telem`` use as a
level.

The sustained limit sums each window's domain currents into 1 ms buckets,
keeps the last 64 buckets of all eight domains in one single-port RAM, and
once per bucket sets each domain's allowed current from the headroom left
in a moving window of 1 to 64 buckets, never above the sustained limit
itself. The allowance and the sustained limit are converted to power at the
present voltage every eight cycles from reset on, and give the allocator
each domain's budget cap ``dom_cap_o[d]`` and sustained-limit power.

Every register of the unit is reset by the active-low asynchronous block
reset, and the unit has no other reset. After reset every flag is 0, every
latest core total, domain power, bucket sum and running sum is 0, the ring
is empty, no domain has an allowance, every domain current and
``dom_cur_o`` is 0, the allowance divider is idle and every rail is
unknown (``k[d]`` is 0, see Voltage code). A record on
``est_i`` in the first cycle after reset is accepted normally.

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
     - ``window`` ends a window for the window currents. ``bucket`` closes
       the sustained-current bucket. ``period`` is not used.
   * - ``glob_i``
     - in
     - Fields read: ``peak_hyst``, ``sust_window``, ``bucket_windows``.
   * - ``dom_i[d]``
     - in
     - Fields read: ``peak_limit``, ``sust_limit``, ``cap_min``,
       ``cap_max``.
   * - ``boot_vcode_i[d]``
     - in
     - BOOT_VCODE of domain ``d``, 8 bits.
   * - ``dom_state_i[d]``
     - in
     - Field read: ``vcode`` (8 bits, 5 mV per code).
   * - ``vr_req_i[d]``
     - in
     - Regulator request of domain ``d`` as ``kpc_dvfs_seq`` drives it
       (``req``, ``code``). Type parameter ``vr_req_t``.
   * - ``vr_rsp_i[d]``
     - in
     - Regulator acknowledge of domain ``d`` as ``kpc_dvfs_seq`` receives it
       (``ack``). Type parameter ``vr_rsp_t``.
   * - ``est_i``
     - in
     - One-cycle estimate record (``valid``, ``core``, ``total``).
   * - ``plat_cur_limit_i``
     - in
     - Platform current limit, 16 bits, 2^-6 A, synchronous to the clock.
   * - ``peak_thr_o[d]``
     - out
     - Peak-throttle level of domain ``d``, the OR of the rail flag of ``d``
       and the socket flag. Reset 0.
   * - ``sust_active_o[d]``
     - out
     - Sustained limit active in domain ``d``, the flag ``A`` of its stored
       allowance, moving with ``dom_cap_o[d]`` (see Cap and limit power).
       Reset 0.
   * - ``dom_cap_o[d]``
     - out
     - Domain budget cap, 24 bits, 2^-10 W. The stored allowance of domain
       ``d`` as power at the present domain voltage, clamped, refreshed
       every ``Cfg.NumDomains`` cycles (see Cap and limit power).
       ``dom_i[d].cap_max``, combinationally, until the domain's first
       allowance is converted after reset.
   * - ``dom_sust_pwr_o[d]``
     - out
     - Sustained current limit of domain ``d`` as power at the present
       domain voltage, 24 bits, 2^-10 W, rounded down. Refreshed every
       ``Cfg.NumDomains`` cycles from reset on (see Cap and limit power).
       Reset 0.
   * - ``dom_cur_o[d]``
     - out
     - Window current of domain ``d`` in the last window, 16 bits, 2^-6 A
       (see Socket check). Reset 0.

Units
-----

Power is in units of 2^-10 W, current in units of 2^-6 A, and a voltage code
``v`` stands for ``0.005 * v`` V. A current ``I`` at code ``v`` therefore
corresponds to the power ``I * v * 0.08`` in power units, because
``2^-6 * 0.005 * 2^10 = 0.08 = 2/25``. The checks never round this factor.
The rail compare multiplies the power side by 25 and the current side by 2
and compares the integers exactly. The domain current is the floor of
``25 * P / (2 * v)``, formed as ``floor(25 * P * ceil(2^31 / v) / 2^32)``
from a 256-entry constant table, which is exact for every 23-bit ``25 * P``
and every code. Only the sustained cap converts a current back to power,
with the rounded factor given there.

Core ``c`` belongs to domain ``d = c / 4``. ``T[c]`` is the ``total`` field
of the latest record of core ``c`` (0 after reset), and the domain power is
``P[d] = T[4d] + T[4d+1] + T[4d+2] + T[4d+3]`` (18 bits, never saturates).

Rail check
----------

The unit evaluates domain ``d`` for every record on ``est_i`` whose core is
in ``d``. Cycle 0 below is the cycle in which ``est_i.valid`` is high.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Latest total
     - ``T[c]`` takes ``est_i.total`` at the end of cycle 0
   * - Domain power ``P``
     - ``P[d]`` including the record of cycle 0 and every earlier record
   * - Effective limit ``I``
     - ``min(dom_i[d].peak_limit, plat_cur_limit_i)`` in cycle 0
   * - Release limit ``M``
     - ``I - glob_i.peak_hyst`` if ``I > peak_hyst``, otherwise 0
       (``peak_hyst`` read in cycle 0)
   * - Voltage code ``v``
     - The check code ``u[d]`` in cycle 0 (see Voltage code)
   * - Set
     - ``v > 0`` and ``25 * P > 2 * I * v``
   * - Clear
     - ``v = 0``, or ``25 * P <= 2 * M * v``
   * - Flag, in cycle 4
     - 1 if set, 0 if clear, otherwise unchanged
   * - Domain current ``C[d]``
     - ``min(floor(25 * P / (2 * v)), 65535)``, and 0 when ``v = 0``. It
       replaces the domain's current for the socket check in cycle 3

The flag is therefore raised exactly when the domain power exceeds the
effective limit times the domain voltage, and it is released by an
evaluation at or below the release limit times the voltage, or by an
evaluation at code 0. Between the two it holds. The rail flag of ``d`` changes only at evaluations of ``d``. A
change of a limit, of ``peak_hyst``, of BOOT_VCODE or of the check code
takes effect at the next record of the domain.

Code 0 stands for no voltage, so the domain carries no current. An
evaluation at code 0 clears the rail flag and gives ``C = 0``. A flag that is
1 when the check code reaches 0 is therefore cleared by the domain's next
record. At a code above 0 with a release limit of 0, only an evaluation with
``P = 0`` clears the flag.

The result of the evaluation started in cycle 0 is visible on
``peak_thr_o[d]`` from cycle 4 on (4 register stages). Records can arrive
in every cycle. Each record gets its own evaluation in order, and an
evaluation includes every record that arrived in an earlier cycle, so two
records of one domain in consecutive cycles give two evaluations and the
second sees both totals.

Because the cores estimate once per 1 µs window, a rail that exceeds its
limit in a window is throttled within 4 cycles of the record that pushed it
over, which is inside one window plus 4 cycles of the end of that window.

Voltage code
~~~~~~~~~~~~

Every current check of the unit (rail set and clear, domain current, and
with it the socket check, and the sustained conversions) takes the voltage
of domain ``d`` as the check code ``u[d]``. It is formed in every cycle from
the regulator handshake that ``kpc_dvfs_seq`` runs on the domain's
``vr_req_o`` and ``vr_rsp_i`` pins.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Known ``k[d]``
     - 0 after reset. Set on the clock edge at the end of the first cycle
       with ``vr_req_i[d].req`` and ``vr_rsp_i[d].ack`` both high, the edge
       on which the sequencer takes the acknowledge and loads
       ``dom_state_i[d].vcode`` with the requested code. It stays 1 until
       the next reset
   * - Base code ``b[d]``
     - ``dom_state_i[d].vcode`` if ``k[d]`` is 1, otherwise
       ``boot_vcode_i[d]``
   * - Check code ``u[d]``
     - ``min(b[d], vr_req_i[d].code)`` while ``vr_req_i[d].req`` is high,
       otherwise ``b[d]``

The request is open while ``req`` is high. The sequencer lowers ``req`` on
the edge that takes the acknowledge, so a record in the cycle of the
acknowledge still sees the lower of the two codes, and a record in the
next cycle sees the acknowledged code.

During a voltage handshake the checks use the lower of the present code and
the requested code, because a rail that is lowered slews down before the
acknowledge and a rail that is raised has not yet risen. During the reset
resynchronization the checks use BOOT_VCODE until the first acknowledge is
taken, and the lower of BOOT_VCODE and the requested code while that first
request is open. The lower code is the safe choice in both cases, because a
lower code gives a higher current for the same power and a lower power for
the same current, so the rail check throttles no later than at the rail's
true voltage and the sustained powers never lie above their values at it.

The state code reads 255 from reset until the first acknowledge, and for as
long as DVFS stays off, and it does not stand for a measured voltage.
Program BOOT_VCODE with the lowest code at which your rail can come out of
reset. At its reset value, the lowest code of the reset V/F table, the check
is the strictest that the reset table allows. A check code of 0, from
BOOT_VCODE or from a request, stands for no voltage like a state code of 0,
and every evaluation at it clears the domain's rail flag.

Socket check
------------

The platform current limit also bounds the socket, the sum of the eight
rail currents. The unit keeps the current ``C[d]`` of each domain's latest
rail evaluation (0 after reset, and 0 while the domain has had no record).
Every rail evaluation of a record in cycle 0 also evaluates the socket, in
cycle 3. Let ``s`` be the latest window-strobe cycle before cycle 0, and
``s'`` the window strobe before ``s`` (see below for the window currents).

The socket check registers ``plat_cur_limit_i`` and ``glob_i.peak_hyst`` in
every cycle, and every socket decision uses the values registered at the end
of the cycle before. The evaluation in cycle 3 therefore reads them in cycle
2. The rail check still reads ``plat_cur_limit_i`` in cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Socket current ``S``
     - ``C[0] + ... + C[7]`` with the ``C`` of this evaluation and of every
       earlier one (19 bits, never saturates)
   * - Window base ``B``
     - The socket current ``Sw`` of the window that ends at ``s``, and 0
       if no window has ended since reset
   * - Domain base ``B[d]``
     - The window current ``Cw[d]`` of the window that ends at ``s``, and 0
       if no window has ended since reset
   * - Record count ``n``
     - The number of records on ``est_i`` in cycles ``s+1`` to 0, this
       record included, but at most 32 (the number of cores)
   * - Domain record count ``m[d]``
     - The number of records of the cores of domain ``d`` in cycles ``s+1``
       to 0, this record included, but at most 4
   * - Throttled window ``A``
     - 1 if the socket flag was 1 in at least one cycle from ``s'+4`` to
       ``s+4``, both included. When ``s`` is the first window strobe after
       reset the cycles start at the first cycle after reset, and when no
       window has ended since reset ``A`` is 0
   * - Record floor ``f``
     - 1 if ``A`` is 1, otherwise 2
   * - Domain projection ``P[d]``
     - ``max(0, B[d] + (C[d] - B[d]) * 4 / max(m[d], f))``, exact
   * - Projection ``D``
     - ``P[0] + ... + P[7]``
   * - Socket projection ``E``
     - ``B + (S - B) * 32 / max(n, 8)``, exact and signed
   * - Limit ``L``
     - ``plat_cur_limit_i`` in cycle 2
   * - Set
     - ``S > L``, or ``D > L``, or ``A`` is 1 and ``E > L``
   * - Socket flag, in cycle 4
     - 1 if set, otherwise unchanged until a release at a window close (see
       Release at the window close)

In a reduced configuration 32 is ``Cfg.NumCores``, 4 is
``Cfg.CoresPerDomain``, the 8 of ``max(n, 8)`` is
``min(2 * CoresPerDomain, NumCores)``, the record floor 2 is
``min(2, CoresPerDomain)``, and the sums run over ``Cfg.NumDomains``
domains.

The socket flag drives ``peak_thr_o`` of every domain. It rises only at
evaluations, so a record that pushes the socket or a projection over the
limit throttles every domain in cycle 4, the same cycle in which a rail that
it pushes over its own limit is throttled. No evaluation clears it. The
socket flag of a cycle is the value that drives ``peak_thr_o`` in that
cycle, so the evaluation of a record in cycle ``s`` counts in ``A`` through
the flag of cycle ``s+4``. Evaluations of a domain with code 0 give
``C = 0`` and still evaluate the socket.

The projections are needed because the records of a window arrive one by
one over up to 140 cycles after the core strobes, and ``S`` replaces one
domain's current at a time. A window that ends just over the limit would
cross it by ``S`` only at one of its last records, and by then the cores
have run for a good part of the next window, which can end over the limit
as well.

``D`` extends the change that each domain's records have made so far to
all four of its cores, and counts every domain without a record in the
window at its current, which is then ``B[d]``. Outside a throttle episode
(``A`` is 0) a domain is projected from no fewer than two of its records,
so ``P[d]`` is at most twice ``C[d]``, and a rise in the first domains of a
window is never extended to the domains that have not reported. ``D`` is
then at most ``2 * S``, so at a limit of 65535, the value a platform uses
for no limit, the projection alone throttles only when ``S`` is at least
32,768 units (512 A).

After a window in which the socket flag was high (``A`` is 1), the
domains that have not reported yet hold currents that the throttle kept
low, and they rise once the flag is released. For such a window ``P[d]``
counts from the domain's first record, and ``E`` also extends the change of
the window's first ``n`` records to all 32 records of the window. Until
eight records have come in, ``E`` counts the missing ones among the first
eight as unchanged, so a record moves ``E`` by at most 4 times its change
of ``S``. ``A`` and ``f`` hold for every evaluation of the window, from its
first record in cycle ``s+1`` to its last one in the next window-strobe
cycle.

No divider is needed. The unit compares ``12 * D`` with ``12 * L``, and
forms each ``12 * P[d]`` as ``max(0, 12 * B[d] + w * (C[d] - B[d]))`` with
the whole number ``w = 48 / max(m[d], f)``. It compares ``32 * (S - B)``
with ``max(n, 8) * (L - B)``.

A domain with four records in the window projects to its own current, so
``D`` equals ``S`` once every domain has reported all its cores, and ``E``
equals ``S`` when ``n`` reaches 32. Because the projections only add
reasons to set, every evaluation with ``S > L`` sets the flag. The price is
throttling that ``S`` alone would not cause, when the first records of a
domain, or after a throttled window the first records of the socket, rise
more than the later ones. Such a flag holds to the window's close, and the
close releases it if the window ends at or below ``M``.

Let cycle ``s`` be a cycle in which ``tick_i.window`` is high. The window
current ``Cw[d]`` of the window that ends at ``s`` is ``C[d]`` after every
record on ``est_i`` in cycles up to and including ``s``, and no later record.
Each record's power is taken with the code of that record's own cycle. The
socket current of the window is ``Sw = Cw[0] + ... + Cw[7]``, the ``S`` of
the window's last evaluation (or of an earlier window, if the window has no
record). A window with ``Sw > L`` therefore has its flag set by cycle
``s + 4`` at the latest, with ``L`` of the last evaluation's cycle 2.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Cycle
   * - Release limit ``M`` formed from ``plat_cur_limit_i`` and
       ``peak_hyst``
     - ``s + 3``
   * - ``Sw`` compared with ``M``, window currents added to the open bucket
     - ``s + 4``
   * - Socket flag 0 after a release
     - from ``s + 5``
   * - ``dom_cur_o[d]`` shows ``Cw[d]``
     - from ``s + 5`` until the next window's ``s + 5``

Window strobes may come in any cycles. The register file keeps windows at
least 200 cycles long.

Release at the window close
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The socket flag falls only when a window closes. Let ``s`` be a cycle in
which ``tick_i.window`` is high. In cycle ``s + 4`` every record up to cycle
``s`` has been evaluated, and the unit's socket sum is ``Sw``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Release limit ``M``
     - ``L - peak_hyst`` if ``L > peak_hyst``, otherwise 0, with ``L`` and
       ``peak_hyst`` read in cycle ``s + 3``
   * - Release
     - ``Sw <= M`` in cycle ``s + 4``
   * - Socket flag, from cycle ``s + 5``
     - 1 if an evaluation in cycle ``s + 4`` sets it, otherwise 0 after a
       release, otherwise unchanged

A set in the close cycle wins over the release. The flag therefore rises
only between closes, and once high it stays high at least through the next
close. A window whose ``Sw`` is above ``L``, and so above ``M``, keeps the
flag high through the whole next window, until a later close at or below
``M``. A flag released in cycle ``s + 4`` is still 1 in that cycle, so the
two windows after a release have ``A`` at 1 and use the socket projection
``E``.

Windows over the limit
~~~~~~~~~~~~~~~~~~~~~~

The records of a core window arrive in the next socket window, so the
activity behind the records of window ``j + 1`` ran during window ``j``.
If window ``j`` closes with ``Sw`` above ``L``, the evaluation of its last
record had ``S`` above ``L`` (at a steady ``L``). The flag was therefore set
no later than at that record, and it stays high to the close of window
``j + 1``. The activity of window ``j`` runs throttled from the point where
the throttle takes effect to its end.

Window ``j + 1`` can then be over ``L`` as well only if the flag was low when
window ``j`` began, so that window ``j`` is the first window of an episode,
and the flag rose late in window ``j``. The projections ``D`` and ``E`` are
there to prevent this, by catching window ``j`` from its first records.

This needs a throttle of enough depth. Let ``W`` be the window length in
cycles, ``Iu`` the socket current of the load without a throttle, and ``It``
its socket current with every core at the peak-throttle dispatch level, both
averaged over the activity that the records of window ``j + 1`` report.
``It`` must be at or below ``M``. Otherwise no throttled window releases
the flag, which is safe but holds the throttle. Let ``k`` be the number of
cycles of that activity, counted from the core strobes that start it, until
the cores run at the peak-throttle level. That is the time to the record
that sets the flag, 4 cycles more to ``peak_thr_o``, and the time the cores
take to follow it. Window ``j + 1`` stays at or below ``L`` if

``k * Iu + (W - k) * It <= W * L``

Sustained limit
---------------

Each bucket holds, per domain, the sum of the window currents ``Cw[d]`` of
its windows (32 bits, saturating at ``2^32 - 1``). A bucket
contains the windows whose strobes come after the previous bucket strobe, up
to and including its own bucket strobe. The first bucket after reset starts
at reset.

Let ``s`` be the window strobe that carries ``tick_i.bucket``. The bucket is
closed in cycle ``c = s + 5``, the cycle after the currents of that window
were added. The close writes the bucket into the ring and
updates a running sum per domain.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Window ``W``
     - ``glob_i.sust_window`` in cycle ``c``, read as 1 when 0 and as 64
       when above 64
   * - Restart
     - If ``W`` differs from the window of the previous close, the ring is
       emptied before the new bucket is added. The first close after reset
       is a restart
   * - Buckets present ``n``
     - Buckets added since the last restart, including the new one, at most
       64
   * - Running sum ``R[d]``
     - Sum of the newest ``min(n, W-1)`` buckets of domain ``d``, the new
       one included (0 when ``W`` is 1)
   * - Averaging length ``w``
     - ``min(W, n+1)`` buckets, the present ones plus the next

The ring is a 64-word by 256-bit single-port RAM, one 32-bit bucket per
domain in each word. The close writes the new word in cycle ``c`` and reads
the word that leaves the running sum in cycle ``c + 1``. Because the RAM
gives valid read data only in the cycle after a read, the same word is read
again in each of the ``ND`` update cycles that follow, from ``c + 2`` to
``c + ND + 1``. These are the only RAM accesses, and no word is read that
was not written since the last restart.

The unit then computes the allowances of the domains in index order. The
computation of domain ``d`` starts in cycle ``a = c + ND + 4 + 37*d`` and reads
``L = dom_i[d].sust_limit``, ``N = glob_i.bucket_windows``, the running
sum ``R[d]`` and the averaging length ``w`` in cycle ``a``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Value
   * - Headroom ``H``
     - ``w * L * N - R[d]``, 0 if negative, then at most ``2^32 - 1``
   * - Allowed current ``Q``
     - ``min(floor(H / N), L)``, and ``L`` when ``N`` is 0
   * - Active flag ``A``
     - ``Q < L``
   * - Stored
     - ``Q`` and ``A`` replace the domain's stored allowance ``Q[d]`` and
       flag ``A[d]`` at the end of cycle ``a + 36``. Conversions read in
       cycle ``a + 37`` or later use them

``Q`` is the average current per window that the domain may draw in the
next bucket. It is the headroom that keeps the average over that bucket and
the newest ``w - 1`` buckets at the sustained limit, but never more than the
limit itself, so a domain that was idle cannot borrow from later buckets. If
every bucket draws at most its ``Q``, the average over any ``W`` consecutive
buckets stays at or below the limit. Until ``W`` buckets exist the average
is taken over the buckets present. Note that ``cap_min`` can let a domain
draw more than a ``Q`` of 0, and the later allowances do not pay this back.
The allowance is computed from the ring's headroom and is never stepped, so
it cannot wind up. ``A`` is 1 when the newest
``w - 1`` buckets left less headroom than the limit, so that the next bucket
is held below it.

The allowance is a current and does not depend on the voltage. It is held
as a current until the next computation of the domain replaces it, and the
pipeline below converts it at the voltage of every cycle. The current drawn
under the resulting caps enters the ring like any other and lowers the next
allowances.

One restoring divider with a 32-bit dividend serves the allowances (33
cycles per domain), so the last allowance is stored in cycle ``c + 307``.
This schedule holds when buckets are at least 296 cycles apart. With
shorter buckets every bucket still enters the ring. A close whose ring
update ends before the current pass stores its last allowance starts
another pass, which starts with domain 0 in the cycle after that store, or
after a ring update as stated below, so allowances may skip buckets. The
ring update of a close ``c'`` changes
``w`` and the running sums from cycle ``c'`` to cycle ``c' + ND + 2``. A
computation due to start in one of those cycles waits and starts in cycle
``c' + ND + 3``, so every allowance is formed from the ``R[d]`` and ``w`` of
one close, the latest whose ring update has ended. The computations after
it move by the same number of cycles.

Cap and limit power
~~~~~~~~~~~~~~~~~~~

A two-stage pipeline beside the ring converts one domain per cycle, in index
order and without a pause, starting with domain 0 in cycle 0, the first
cycle after reset. Domain ``d`` is therefore read in every cycle ``t`` with
``t mod ND = d``, where ``ND`` is ``Cfg.NumDomains`` (8 at full size). The
pipeline does not wait for a bucket, so both outputs follow the voltage,
the sustained limit and the clamps between buckets.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Value
   * - Read in cycle ``t``
     - ``L = dom_i[d].sust_limit``, ``dom_i[d].cap_min``,
       ``dom_i[d].cap_max``, the voltage code ``u`` that the rail check
       uses for domain ``d`` in cycle ``t`` (``u[d]``, see Voltage code), and the
       stored ``Q[d]`` and ``A[d]``
   * - Limit power ``PL``
     - ``floor(L * u * 5242 / 65536)``
   * - Allowance power ``PQ``
     - ``floor(Q[d] * u * 5242 / 65536)``
   * - Cap
     - ``PQ`` raised to ``cap_min``, then lowered to ``cap_max`` and then to
       ``PL``. ``cap_max`` wins when ``cap_min > cap_max``, and ``PL`` wins
       over both
   * - Visible on ``dom_sust_pwr_o[d]``
     - ``PL``, from cycle ``t + 2`` to cycle ``t + ND + 1``
   * - Visible on ``dom_cap_o[d]`` and ``sust_active_o[d]``
     - The cap and ``A[d]``, from cycle ``t + 2`` to cycle ``t + ND + 1``,
       if the domain has a stored allowance in cycle ``t``
   * - Before the first conversion
     - ``dom_sust_pwr_o[d]`` is 0 in cycles 0 to ``d + 1``

Let ``t1`` be the first read of domain ``d`` at or after cycle ``a + 37``
of its first computation after reset. Up to cycle ``t1 + 1``,
``dom_cap_o[d]`` follows ``dom_i[d].cap_max`` combinationally and
``sust_active_o[d]`` is 0. At full size a new allowance therefore reaches ``dom_cap_o[d]`` between
cycles ``a + 39`` and ``a + 46``.

Every domain carries its limit power from cycle ``ND + 1`` on, long before
the first period strobe and therefore before the first allocation. A value
seen on ``dom_sust_pwr_o[d]``, ``dom_cap_o[d]`` or ``sust_active_o[d]`` in
cycle ``k`` comes from the inputs of one read cycle between ``k - ND - 1``
and ``k - 2``, so it is exact whenever they have been steady over those
cycles. A change of the voltage code, of SUST_LIMIT, of CAP_MIN or CAP_MAX,
or of the stored allowance in cycle ``x`` is visible on every output of the
domain from cycle ``x + ND + 1`` at the latest. A fall of the voltage code
in the middle of a bucket therefore lowers the cap within ``ND + 1`` cycles
of the cycle in which the new code appears, and the cap that the allocator
samples always belongs to a voltage of the last ``ND + 1`` cycles.
The limit power and the cap follow the check code ``u[d]``, so they use
BOOT_VCODE until the first acknowledge and the lower code during a
voltage handshake.

Because the cap and ``PL`` are formed from the same ``L`` and ``u`` and
shown together, ``dom_cap_o[d]`` never exceeds ``dom_sust_pwr_o[d]`` once
the domain has an allowance. A SUST_LIMIT write between two computations
moves ``PL`` at once, but ``Q[d]`` and ``A[d]`` only at the next
computation. The factor ``5242 / 65536`` is 0.08 rounded down, so
``PQ`` and ``PL`` are at most 0.017 % plus one unit below the exact power.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Record on ``est_i`` in the window-strobe cycle ``s``
     - Counted in the window that ends at ``s``, in its window currents, in
       its record counts ``n`` and ``m[d]`` and in its own rail and socket
       evaluation
   * - Record in cycle ``s+1`` or later
     - Counted in the next window only
   * - Two records of one core in a window
     - Both count in ``n`` and ``m[d]``, each count up to its cap
   * - Socket flag in cycle ``s+4``
     - Counted in ``A`` of the window that follows ``s`` and in ``A`` of the
       window after it
   * - Evaluation that sets the socket flag in a close cycle ``s+4`` with
       ``Sw <= M``
     - The set wins, and the flag stays 1 from cycle ``s+5``
   * - ``plat_cur_limit_i`` or ``peak_hyst`` changed between cycles 2 and 3
       of a record
     - The socket evaluation in cycle 3 uses the values of cycle 2. The
       rail evaluation uses those of cycle 0
   * - Records in consecutive cycles
     - Evaluated in order, one per cycle. Each evaluation sees the totals
       and currents of every earlier record
   * - Rail flag and socket flag of one domain
     - Independent. ``peak_thr_o[d]`` is high while either is 1, and each
       clears by its own rule
   * - Voltage code change between records
     - Each evaluation uses the code of its record's cycle. A window
       current keeps the code of the domain's latest record, even if the
       code changed before the strobe
   * - Bucket close and the next window's currents
     - Never overlap. The close ends 11 cycles after the close cycle ``c``,
       and the next window's currents are added at least 200 cycles later
   * - ``sust_window`` written between closes
     - Takes effect at the next close, which restarts the ring
   * - Voltage code, ``sust_limit``, ``cap_min`` or ``cap_max`` changed
       between two buckets
     - ``dom_sust_pwr_o`` and ``dom_cap_o`` follow within ``ND + 1``
       cycles. ``Q[d]`` and ``A[d]`` keep the values of the last
       computation, so ``sust_active_o`` does not move
   * - Allowance stored in a cycle in which its domain is read
     - The read in cycle ``a + 36`` converts the previous ``Q[d]``, and
       the new one appears at the next read, ``ND`` cycles later
   * - Voltage code changed while an allowance is computed
     - No effect on ``Q`` and ``A``. Each conversion uses the code of its
       own read cycle

Assertions
----------

The unit asserts that each domain current is the exact quotient (or 65535
when it saturates), that the socket sum equals the sum of the latest domain
currents and the running sum of the domain projections the sum of its
parts, that a socket sum or projection above the limit sets the flag,
that a full window's socket projection compares like its sum, that a
domain with four records projects to its own current, that no domain
projection is below 0, that the operands of each socket evaluation formed a
cycle ahead equal those formed from the state and its compares equal the
specified ones, that the socket flag rises only at an evaluation that sets
it, falls only in a close cycle with ``Sw`` at or below ``M`` and is
released there unless an evaluation sets it, that an evaluation at code 0
clears the rail flag, that the cap
divider is never started while busy, that no window current arrives while a
bucket is being closed, that the bucket leaving the
running sum is never larger than the sum, that ``Q`` never exceeds ``L``,
that every cap lies between ``cap_min`` and the lower of ``cap_max`` and
``PL`` of its read cycle, that no domain shows a cap or an active flag
before its first allowance, that a shown cap never exceeds the shown limit
power, that ``dom_sust_pwr_o[d]`` is the exact limit
power once ``L`` and ``u`` of the domain have been steady for ``ND + 2``
cycles, that ``dom_cap_o[d]`` and ``sust_active_o[d]`` are the exact
converted allowance and its flag once ``L``, ``u``, ``cap_min``,
``cap_max`` and the stored allowance have been steady for ``ND + 2``
cycles, and that ``peak_thr_o`` is the OR of the rail and socket flags.

For the check code it asserts that ``u[d]`` is never above ``b[d]``, equals
``b[d]`` while no request is open and ``boot_vcode_i[d]`` while the rail is
unknown and no request is open, and is never above the requested code while
a request is open. It also asserts that ``k[d]`` never falls, rises only
after a cycle with ``req`` and ``ack`` high, and that such a cycle is
followed by ``k[d]`` at 1 and the acknowledged code on
``dom_state_i[d].vcode``.
