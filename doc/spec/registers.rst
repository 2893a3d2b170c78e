Configuration registers
=======================

The block is configured through one AXI4-Lite slave port with 32-bit data and a
16-bit byte address. Every register is 32 bits wide and word aligned. Address
bits 1 and 0 are ignored. Reserved bits read as zero and ignore writes. The
same unit owns the firewall that decides which requester may reach which
register, the pending and active copies of the shadowed registers, and the
timebase that paces the slow control path.

AXI4-Lite behaviour
-------------------

The port accepts one write and one read at a time. The write and read channels
are independent, so a read can be in flight while a write is. AW and W are
accepted in either order or in the same cycle. Once a channel has taken its
beat, its ready stays low until the B handshake is complete, and AWREADY and
WREADY rise again in the cycle after it. ARREADY stays low from the AR
handshake until the R handshake is complete and rises in the cycle after it.
A response is held stable until the master takes it with BREADY or RREADY.
AWPROT and ARPROT are ignored.

WSTRB is honoured per byte. A byte whose strobe is 0 keeps its old value, and a
write with every strobe 0 changes nothing and returns OKAY if it is otherwise
allowed. The value checks listed under `Errors`_ are made on the merged value
(old bytes where the strobe is 0, new bytes where it is 1).

While reset is asserted and in the first cycle after reset is released,
AWREADY, WREADY and ARREADY are low and no response is valid. A reset drops
any transfer in progress and returns every register to its reset value.

The latencies are counted in clock cycles from the handshake that completes a
request (cycle 0).

.. list-table::
   :header-rows: 1

   * - Transfer
     - Cycle 0
     - Register state changes
     - Response valid
   * - Write
     - later of the AW and W handshakes
     - on the clock edge at the end of cycle 2
     - BVALID from cycle 3
   * - Read of a register
     - AR handshake
     - value sampled in cycle 1
     - RVALID from cycle 2
   * - Read of a telemetry counter
     - AR handshake
     - counter request sent in cycle 2
     - RVALID the cycle after the counter answers, cycle 5 to 7

A written value is seen by the other units from cycle 3 (the cycle in which
BVALID rises), except for the shadowed registers, which the units see from the
next period boundary (see `Shadowed registers`_). A counter read whose answer
has not arrived 15 cycles after the request (cycle 17) completes with SLVERR
and zero data, with RVALID in cycle 18.

Requesters and the firewall
---------------------------

AWUSER and ARUSER carry a 4-bit requester ID.

.. list-table::
   :header-rows: 1

   * - ID
     - Requester
     - Reads
     - Writes
   * - 0 to 7
     - partition 0 to 7
     - ID and every register of the partition's own page
     - DEMAND and WEIGHT of the partition's own page
   * - 8
     - management
     - every mapped register
     - every writable register
   * - 9 to 15
     - none
     - refused
     - refused

A partition whose index is not below the active MODE.PARTS (the copy in force
since the last period boundary) has no access at all. The firewall uses the
MODE.PARTS in force in cycle 2 of a write and in cycle 1 of a read. A
partition that comes into use therefore gains access from the cycle after
the boundary that activates the new MODE.PARTS, and a partition taken out of
use loses it at the same point. A refused access returns SLVERR, changes no state (it does not
load the energy high-word latch and sends no counter request) and reads as
zero.

Errors
------

A write or read is completed with SLVERR, zero read data and no change of
state in each of the following cases. Every other access returns OKAY.

.. list-table::
   :header-rows: 1

   * - Case
     - Applies to
   * - Address not in the register map, or the entry of a core, domain,
       partition, sensor or event that the configuration does not contain
       (a telemetry counter of an absent core or domain is not such an
       entry and reads 0 with OKAY)
     - reads and writes
   * - Requester refused by the firewall
     - reads and writes
   * - Write to a read-only register
     - writes
   * - WINDOW_CYCLES below 200
     - writes to WINDOW_CYCLES
   * - Pending WINDOW_CYCLES times pending PERIOD_WINDOWS below 4,000, using
       the merged value of the register written and the pending value of the
       other
     - writes to WINDOW_CYCLES and PERIOD_WINDOWS
   * - BUCKET_WINDOWS of 0
     - writes to BUCKET_WINDOWS
   * - MODE.POLICY of 3, MODE.ACTION of 3, MODE.PARTS of 0 or above
       Cfg.NumParts (8 at full size)
     - writes to MODE
   * - SUST_WINDOW of 0 or above 64
     - writes to SUST_WINDOW
   * - PRED_SHIFT.FAST above 4, PRED_SHIFT.SLOW of 0 or above 8, or SLOW not
       above FAST
     - writes to PRED_SHIFT
   * - DISPATCH_LEVELS.WAKE of 0
     - writes to DISPATCH_LEVELS
   * - CTRL.DVFS_EN written as 1 while the V/F table is not non-decreasing in
       ratio (STATUS.VF_OK is 0)
     - writes to CTRL
   * - CTRL.CAP_EN written as 1 while the pending D2D_ROLE differs from the
       role in force (D2D_STATUS.ROLE), that is between a role write and the
       boundary that activates it
     - writes to CTRL
   * - Any V/F table write while CTRL.DVFS_EN is 1 or the sequencer is still
       active (STATUS.DVFS_ACTIVE is 1)
     - writes to VF_MIN
   * - Any write while CTRL.CAP_EN is 1, or a role of 3
     - writes to D2D_ROLE
   * - Telemetry counter that does not answer within 15 cycles of the request
     - reads of COUNTER

The checks on the DVFS state, the V/F table and CTRL.CAP_EN use the values in
the cycle in which the write changes state (cycle 2). STATUS.VF_OK is recomputed every
cycle from the table and lags a table write by one cycle, which a following
write cannot observe because of the write latency.

Register map
------------

The map is split into blocks. Per-instance registers are placed at a base
address plus the instance index times a stride.

.. list-table::
   :header-rows: 1

   * - Block
     - Range
     - Instance address
   * - Global
     - 0x0000 to 0x00FF
     -
   * - Sensor s (0 to 31)
     - 0x0100 to 0x017F
     - 0x0100 + 4 * s
   * - Domain d (0 to 7)
     - 0x0200 to 0x03FF
     - 0x0200 + 0x40 * d + offset
   * - Core c (0 to 31), group g (0 to 3)
     - 0x0400 to 0x05FF
     - 0x0400 + 0x80 * g + 4 * c
   * - Event weights e (0 to 15)
     - 0x0600 to 0x063F
     - 0x0600 + 4 * e
   * - V/F table, ratio r (0 to 63)
     - 0x0700 to 0x07FF
     - 0x0700 + 4 * r
   * - Leakage table, voltage point v (0 to 15), temperature point t (0 to 7)
     - 0x0800 to 0x09FF
     - 0x0800 + 4 * (8 * v + t)
   * - Baseline tables, domain d, entry i (0 to 15)
     - 0x0A00 to 0x0BFF
     - 0x0A00 + 4 * (16 * d + i)
   * - Telemetry counters, index i (0 to 131)
     - 0x0C00 to 0x0FFF
     - 0x0C00 + 4 * i
   * - Partition page p (0 to 7)
     - 0x8000 to 0xFFFF
     - 0x8000 + 0x1000 * p + offset

Every address not listed in the tables below is unmapped. In the access
column RW is read and write, RO is read only, W1C is write one to clear, and
Sh marks a shadowed register. Power values are in units of 2^-10 W, currents
in units of 2^-6 A, and voltage codes in 5 mV steps.

Global block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 8 14 30

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - [31:0] ID
     - RO
     - 0x4B504301
     - Fixed identification value. Readable by every partition in use.
   * - 0x004
     - CTRL
     - [0] DROOP_EN, [1] CAP_EN, [2] DVFS_EN, [3] GUARD_EN
     - RW
     - 0x0
     - Enables of droop response, capping, DVFS and the per-core budget
       guard. Setting DVFS_EN needs STATUS.VF_OK.
   * - 0x008
     - MODE
     - [1:0] POLICY, [5:4] ACTION, [11:8] PARTS, [12] PRED_EN
     - RW Sh
     - 0x00000100
     - POLICY: 0 fair share, 1 strict priority, 2 hard cap. ACTION: 0 stretch,
       1 throttle, 2 both. PARTS: partitions in use, 1 to Cfg.NumParts. PRED_EN enables
       droop prediction (see Droop prediction).
   * - 0x00C
     - STATUS
     - [0] ALLOC_BUSY, [1] PI_BUSY, [2] DVFS_ACTIVE, [3] PROCHOT,
       [4] SOCKET_OVERSUB, [5] VF_OK, [6] TB_PENDING
     - RO
     - 0x20
     - Live unit status. VF_OK is 1 while the V/F table is non-decreasing in
       ratio. TB_PENDING is 1 while a written timebase waits for a boundary.
   * - 0x010
     - WINDOW_CYCLES
     - [15:0] WINDOW_CYCLES
     - RW Sh
     - 400
     - Cycles per window, at least 200.
   * - 0x014
     - PERIOD_WINDOWS
     - [15:0] PERIOD_WINDOWS
     - RW Sh
     - 100
     - Windows per control period.
   * - 0x018
     - BUCKET_WINDOWS
     - [15:0] BUCKET_WINDOWS
     - RW Sh
     - 1000
     - Windows per sustained-current bucket, at least 1.
   * - 0x01C
     - PERIOD_RECIP
     - [24:0] RECIP
     - RO
     - 167772
     - floor(2^24 / active PERIOD_WINDOWS).
   * - 0x020
     - SOCKET_LIMIT
     - [23:0] SOCKET_LIMIT
     - RW Sh
     - 0xFFFFFF
     - Socket power limit. The allocator uses the lesser of this and the
       platform power limit input.
   * - 0x024
     - KP
     - [15:0] KP
     - RW Sh
     - 0x0
     - Proportional gain of the PI loops.
   * - 0x028
     - KI
     - [15:0] KI
     - RW Sh
     - 0x0
     - Integral gain of the PI loops.
   * - 0x02C
     - GAIN_SHIFT
     - [4:0] GAIN_SHIFT
     - RW Sh
     - 0x0
     - Right shift applied to the gain products.
   * - 0x030
     - RATIO_LIMITS
     - [5:0] FLOOR, [13:8] CEIL
     - RW
     - 0x1408
     - Lowest and highest ratio of the frequency map (floor 8, ceiling 20).
   * - 0x034
     - GUARD_MARGIN
     - [15:0] GUARD_MARGIN
     - RW
     - 0x400
     - Budget guard margin (1 W).
   * - 0x038
     - VF_GUARD
     - [7:0] VF_GUARD
     - RW
     - 0x2
     - Voltage guardband added to the table minimum, in code steps.
   * - 0x03C
     - HS_TIMEOUT
     - [15:0] HS_TIMEOUT
     - RW
     - 4000
     - Regulator and clock handshake timeout in cycles.
   * - 0x040
     - DROOP_DISP
     - [3:0] LEVEL0, [7:4] LEVEL1, [11:8] LEVEL2, [15:12] LEVEL3
     - RW
     - 0x48CF
     - Droop dispatch limit per stretch level (15, 12, 8, 4).
   * - 0x044
     - RAMP_INTERVAL
     - [15:0] RAMP_INTERVAL
     - RW
     - 100
     - Cycles per dispatch ramp step.
   * - 0x048
     - STAGGER_INTERVAL
     - [15:0] STAGGER_INTERVAL
     - RW
     - 100
     - Cycles between wake ramps within a domain.
   * - 0x04C
     - DISPATCH_LEVELS
     - [3:0] WAKE, [11:8] THROTTLE
     - RW
     - 0x0404
     - Dispatch limit of an idle core (WAKE) and of a peak-throttled domain
       (THROTTLE). WAKE is 1 to 15. A write that would set WAKE to 0 is
       refused with SLVERR and changes neither field.
   * - 0x050
     - IDLE_THR
     - [15:0] IDLE_THR
     - RW
     - 0x100
     - A core is idle while its dynamic estimate is below this power.
   * - 0x054
     - WEIGHT_SHIFT
     - [4:0] WEIGHT_SHIFT
     - RW
     - 10
     - Right shift from the event product sum to power.
   * - 0x058
     - HEADROOM
     - [7:0] HEADROOM
     - RW
     - 32
     - Core demand headroom fraction, in units of 1/256.
   * - 0x05C
     - THERM_HYST
     - [11:0] THERM_HYST
     - RW
     - 16
     - Hysteresis of the sensor thresholds, in codes.
   * - 0x060
     - SENSOR_RANGE
     - [11:0] MIN, [27:16] MAX
     - RW
     - 0x0FFE0001
     - Valid sensor code range.
   * - 0x064
     - STUCK
     - [7:0] BUCKETS, [31:16] DELTA
     - RW
     - 0x08000010
     - Stuck-sensor rule: buckets without a code change (16) and the core
       dynamic power movement (2 W). BUCKETS = 0 turns the rule off and
       clears a stuck fault at the sensor's next screening.
   * - 0x068
     - PEAK_HYST
     - [15:0] PEAK_HYST
     - RW
     - 0x40
     - Peak-current throttle hysteresis (1 A).
   * - 0x06C
     - SUST_WINDOW
     - [6:0] SUST_WINDOW
     - RW
     - 16
     - Sustained-current window in buckets, 1 to 64.
   * - 0x070
     - IRQ_STATUS
     - [12:0] STATUS
     - W1C
     - 0x0
     - Interrupt status, see `Interrupt status bits`_.
   * - 0x074
     - IRQ_EN
     - [12:0] EN
     - RW
     - 0x0
     - Interrupt enable per status bit.
   * - 0x078
     - SOCKET_PWR
     - [23:0] SOCKET_PWR
     - RO
     - 0x0
     - Socket power of the last window.
   * - 0x07C
     - SENSOR_WARN
     - [31:0] WARN
     - RO
     - 0x0
     - Warn flag per sensor.
   * - 0x080
     - SENSOR_TRIP
     - [31:0] TRIP
     - RO
     - 0x0
     - Trip flag per sensor.
   * - 0x084
     - SENSOR_FAULT
     - [31:0] FAULT
     - RO
     - 0x0
     - Fault flag per sensor.
   * - 0x088
     - OVERRUN
     - [31:0] OVERRUN
     - RO
     - 0x0
     - Live estimate-overrun pulse per core. The pulse lasts one cycle, so use
       IRQ_STATUS bit 6 to see that one happened.
   * - 0x08C
     - PRED_SHIFT
     - [2:0] FAST, [11:8] SLOW
     - RW
     - 0x0502
     - Shifts of the fast (2) and slow (5) activity averages of droop
       prediction. FAST is 0 to 4 and SLOW is 1 to 8 and above FAST. A write
       that would break a rule is refused with SLVERR and changes neither
       field.
   * - 0x090
     - PRED_MASK
     - [7:0] PRED_MASK
     - RW
     - 16
     - Cycles for which a core's activity is masked from prediction after a
       release of its limits, 0 turns masking off.
   * - 0x094
     - PRED_DISP
     - [3:0] LEVEL1, [7:4] LEVEL2, [11:8] LEVEL3
     - RW
     - 0x8AC
     - Prediction dispatch limit per prediction level (12, 10, 8).
   * - 0x098
     - RELEASE_STAGGER
     - [15:0] RELEASE_STAGGER
     - RW
     - 64
     - Minimum cycles between droop release steps within a domain, 0 for
       no stagger (see Droop response, Release stagger).
   * - 0x0A0
     - D2D_ROLE
     - [1:0] D2D_ROLE
     - RW Sh
     - 0x0
     - Exchange role: 0 standalone, 1 primary, 2 secondary. Write it only
       while CTRL.CAP_EN is 0. A standalone die behaves as a die without the
       exchange (see Die-to-die budget exchange).
   * - 0x0A4
     - D2D_WEIGHTS
     - [7:0] PRIMARY, [15:8] SECONDARY
     - RW Sh
     - 0x0101
     - Die weights of the primary and the secondary in the split of the
       socket limit beyond the guaranteed claims. A weight of 0 gives that
       die only what the other die leaves, and two weights of 0 count as 1
       and 1.
   * - 0x0A8
     - D2D_PEER_RESERVE
     - [23:0] D2D_PEER_RESERVE
     - RW Sh
     - 0xFFFFFF
     - Peer reservation, the most the secondary may be using when the
       primary has no report from it. Write a smaller bound when you know
       one, for example when no second die is fitted.
   * - 0x0AC
     - D2D_UNCAPPED_DRAW
     - [23:0] D2D_UNCAPPED_DRAW
     - RW
     - 0xFFFFFF
     - Bound on the draw of this die while its capping is off, which a
       secondary reports in that time.
   * - 0x0B0
     - D2D_GRANT_STEP
     - [23:0] D2D_GRANT_STEP
     - RW Sh
     - 1024
     - Smallest change of the secondary's grant that the primary sends
       (1 W).
   * - 0x0B4
     - D2D_RESEND_INTERVAL
     - [15:0] D2D_RESEND_INTERVAL
     - RW
     - 4000
     - Cycles between resends of an unacknowledged grant (10 microseconds).
   * - 0x0B8
     - D2D_SILENT_COUNT
     - [7:0] D2D_SILENT_COUNT
     - RW
     - 8
     - Resends of one grant without a report after which the peer counts
       as silent (IRQ_STATUS bit 11).
   * - 0x0BC
     - D2D_RESERVATION
     - [23:0] D2D_RESERVATION
     - RO
     - 0x0
     - Reservation R of the primary, the most the secondary may be using.
   * - 0x0C0
     - D2D_HOLDING
     - [23:0] D2D_HOLDING
     - RO
     - 0x0
     - Holding of the secondary, the value it reports.
   * - 0x0C4
     - D2D_GRANT
     - [23:0] VALUE, [25:24] TAG, [31] OUTSTANDING
     - RO
     - 0x0
     - Last grant, sent by the primary or received by the secondary, and
       its tag. On the primary TAG is the tag of that grant, which can
       differ from the tag counter after a report has set it. OUTSTANDING is 1 while a grant of the primary waits for its
       acknowledge.
   * - 0x0C8
     - D2D_PEER_GUARANTEE
     - [23:0] D2D_PEER_GUARANTEE
     - RO
     - 0x0
     - Guaranteed claim of the secondary from its last report.
   * - 0x0CC
     - D2D_PEER_DEMAND
     - [23:0] D2D_PEER_DEMAND
     - RO
     - 0x0
     - Demand (total claim) of the secondary from its last report.
   * - 0x0D0
     - D2D_STATUS
     - [1:0] ROLE, [2] LINK_UP, [3] PEER_VALID, [4] GRANT_OUTSTANDING,
       [5] OVERSUB
     - RO
     - 0x0
     - Live exchange status. ROLE is the role in force, LINK_UP the
       sideband link-up input in every role (0 in the first cycle after
       reset), PEER_VALID the peer-claims-valid flag of the
       primary, and OVERSUB is 1 while the two dies' guaranteed claims do
       not fit in the socket limit.

Words 0x0A0 to 0x0D0 hold the registers of the die-to-die budget exchange.
Word 0x09C between them and the release stagger is unmapped. Like every
global register except ID they are reached by management only, so a
partition's read or write of any of them returns SLVERR. The read-only words
show the state of the exchange unit and read 0 after reset. The chapter
Die-to-die budget exchange describes how the exchange uses each value.

Domain block
~~~~~~~~~~~~

Domain d occupies 0x0200 + 0x40 * d to 0x023F + 0x40 * d.

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 8 14 30

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
     - Description
   * - 0x00
     - HOLD_TIME
     - [15:0] HOLD_TIME
     - RW
     - 64
     - Cycles per release step of the stretch level.
   * - 0x04
     - PROP_CEIL
     - [1:0] PROP_CEIL
     - RW
     - 1
     - Highest level propagated across the domain, 0 turns propagation off.
   * - 0x08
     - DROOP_THR
     - [5:0] THR1, [13:8] THR2, [21:16] THR3, [29:24] HYST
     - RW
     - 0x0204080C
     - Entry margin of levels 1 to 3 (12, 8, 4) and the exit hysteresis (2).
   * - 0x0C
     - THERM_RATIO
     - [5:0] CEIL, [13:8] FLOOR
     - RW
     - 0x0810
     - Ratio ceiling under thermal warn (16) and floor ratio (8).
   * - 0x10
     - PEAK_LIMIT
     - [15:0] PEAK_LIMIT
     - RW
     - 0xFFFF
     - Peak rail current limit.
   * - 0x14
     - SUST_LIMIT
     - [15:0] SUST_LIMIT
     - RW
     - 0xFFFF
     - Sustained rail current limit.
   * - 0x18
     - CAP_MIN
     - [23:0] CAP_MIN
     - RW
     - 0x0
     - Lower clamp of the domain budget cap.
   * - 0x1C
     - CAP_MAX
     - [23:0] CAP_MAX
     - RW
     - 0xFFFFFF
     - Upper clamp of the domain budget cap.
   * - 0x20
     - STATE
     - [5:0] RATIO, [13:8] RATIO_NEXT, [16] F_BUSY, [31:24] VCODE
     - RO
     - 0xFF001414
     - Sequencer operating point of the domain. After reset the ratios read
       as the boot ratio and VCODE as 255 (rail unknown).
   * - 0x24
     - REQ_RATIO
     - [5:0] RATIO
     - RO
     - 0x14
     - Ratio last requested by the PI loops for the domain.
   * - 0x28
     - FLAGS
     - [0] PEAK_THR, [1] SUST_ACTIVE, [2] TIMEOUT, [3] OVERSUB, [4] STRETCH
     - RO
     - 0x0
     - Live domain flags.
   * - 0x2C
     - CAP
     - [23:0] CAP
     - RO
     - CAP_MAX
     - Domain budget cap from the sustained-current limit. It reads as the
       domain's CAP_MAX until the first cap of the domain is computed.
   * - 0x30
     - CURRENT
     - [15:0] CURRENT
     - RO
     - 0x0
     - Rail current of the last window.
   * - 0x34
     - POWER
     - [23:0] POWER
     - RO
     - 0x0
     - Domain power of the last window (the window sum of its cores).
   * - 0x38
     - BOOT_VCODE
     - [7:0] BOOT_VCODE
     - RW
     - 60
     - Rail voltage code of the domain from reset until the sequencer takes
       its first voltage acknowledge. The current limits use it in that time
       (see Current limits, Rail check). Set it to the lowest code your
       rail can boot at. Like every domain register it is reached by
       management only, and a partition's access returns SLVERR.
   * - 0x3C
     - PRED
     - [15:0] HOLD, [25:16] THR, [29:28] ENTRY
     - RW
     - 0x204E0040
     - Droop prediction of the domain. HOLD is the number of cycles per
       release step of the prediction level (64, 0 acts as 1), THR the rise
       threshold in units of 1/16 slot (78), and ENTRY the level entered when
       the rise is above it (2). An ENTRY of 0 turns prediction off for the
       domain.

Sensor, core and table blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 30 8 14 30

   * - Address
     - Name
     - Fields
     - Access
     - Reset
     - Description
   * - 0x0100 + 4 * s
     - SENSOR
     - [11:0] WARN, [27:16] TRIP, [31] MASK
     - RW
     - 0x0E000C00
     - Warn and trip thresholds of sensor s, MASK ignores the sensor.
   * - 0x0400 + 4 * c
     - CORE_MAP
     - [2:0] PART
     - RW Sh
     - 0x0
     - Partition of core c.
   * - 0x0480 + 4 * c
     - CORE_EST
     - [15:0] EST
     - RO
     - 0x0
     - Latest total power estimate of core c.
   * - 0x0500 + 4 * c
     - CORE_BUDGET
     - [15:0] BUDGET
     - RO
     - 0x0
     - Budget of core c from the last allocation.
   * - 0x0580 + 4 * c
     - CORE_GUARD
     - [3:0] CAP
     - RO
     - 0xF
     - Budget guard dispatch cap of core c.
   * - 0x0600 + 4 * e
     - WEIGHT
     - [11:0] WEIGHT
     - RW
     - 0x0
     - Power weight of event e.
   * - 0x0700 + 4 * r
     - VF_MIN
     - [7:0] VCODE
     - RW
     - 60 + 3 * r
     - Minimum voltage code for ratio r, programmed copy. Writable only
       while DVFS is off. Takes effect at the next DVFS enable.
   * - 0x0800 + 4 * (8 * v + t)
     - LEAK
     - [15:0] LEAK
     - RW
     - 0x0
     - Leakage power at voltage point v and temperature point t.
   * - 0x0A00 + 4 * (16 * d + i)
     - BASELINE
     - [5:0] BASELINE
     - RW
     - 0x0
     - Baseline ones count of domain d for ratios 4 * i to 4 * i + 3.
   * - 0x0C00 + 4 * i
     - COUNTER
     - [31:0] COUNT
     - RO
     - 0x0
     - Telemetry counter i, read through the telemetry unit.

The V/F table resets to 60 + 3 * r (code 120 at ratio 20, 249 at ratio 63),
which is increasing. The VF_MIN registers hold the programmed copy of the
table. Writes change it and reads return it, and STATUS.VF_OK checks it. The
sequencer keeps its own active copy and takes the programmed copy into use
only at a DVFS enable, after every domain's rail has been raised to it. The
switching rule is given under Enable and disable in the DVFS sequencing
chapter. A read of VF_MIN therefore shows the table that the next enable
will use, not necessarily the one in use.

The telemetry counter indices are:

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
   * - c (0 to 31)
     - Cycles in which core c was stretched
   * - 32 + c
     - Cycles in which the dispatch limit of core c was below 15
   * - 64 + c
     - Droop events of core c
   * - 96 + d (d 0 to 7)
     - Cycles in which domain d was thermally limited
   * - 104 + d
     - Cycles in which domain d was peak-throttled
   * - 112 + d
     - Prediction events of domain d (its prediction level left 0)
   * - 120 + d
     - Cycles in which domain d was at a prediction level above 0
   * - 128
     - Grants sent by the exchange
   * - 129
     - Grants the exchange sent again after the resend interval
   * - 130
     - Reports the exchange received
   * - 131
     - Cycles with the sideband link down while the exchange role is active
   * - Indices of absent cores and domains
     - Read as zero

Indices 132 to 255 (0x0E10 to 0x0FFC) are unmapped.

Partition page
~~~~~~~~~~~~~~

Partition p occupies 0x8000 + 0x1000 * p to 0x8FFF + 0x1000 * p. Only the
offsets below are mapped. Partition p itself may write DEMAND and WEIGHT and
read every register of the page.

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 8 14 30

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
     - Description
   * - 0x000
     - DEMAND
     - [23:0] DEMAND
     - RW Sh
     - 0x0
     - Power demand, written by the partition or management.
   * - 0x004
     - WEIGHT
     - [7:0] WEIGHT
     - RW Sh
     - 1
     - Surplus weight, written by the partition or management. 0 takes no
       surplus.
   * - 0x008
     - GUARANTEE
     - [23:0] GUARANTEE
     - RW Sh
     - 0x0
     - Guaranteed power, management only.
   * - 0x00C
     - CAP
     - [23:0] CAP
     - RW Sh
     - 0xFFFFFF
     - Hard cap, management only.
   * - 0x010
     - RANK
     - [2:0] RANK
     - RW Sh
     - p
     - Strict-priority rank (0 first), management only. Resets to the
       partition index.
   * - 0x014
     - BUDGET
     - [23:0] BUDGET
     - RO
     - 0x0
     - Budget from the last allocation.
   * - 0x018
     - AVG_PWR
     - [23:0] AVG_PWR
     - RO
     - 0x0
     - Average power over the last period.
   * - 0x01C
     - RATIO
     - [5:0] RATIO
     - RO
     - 0x14
     - Ratio last requested by the partition's PI loop.
   * - 0x020
     - ENERGY_LO
     - [31:0] ENERGY[31:0]
     - RO
     - 0x0
     - Low word of the 48-bit energy. The read loads ENERGY[47:32] into the
       page's high-word latch.
   * - 0x024
     - ENERGY_HI
     - [15:0] ENERGY[47:32]
     - RO
     - 0x0
     - High-word latch of the page.

Read the energy low word first and the high word next. Each page has its own
latch, which changes only when that page's ENERGY_LO is read successfully, so
the pair is consistent even if the counter advances in between or another
page is read in between. A read of ENERGY_HI without a prior ENERGY_LO read
returns the latch as last loaded (0 after reset).

Interrupt status bits
---------------------

IRQ_STATUS holds one bit per cause. Each cause reaches the telemetry unit in
the cycle in which its own chapter gives the flag, with no register between,
and the telemetry unit sets the bit in every cycle its cause is present, so
the bit reads 1 from the cycle after the first cycle of the cause. Writing 1
to a bit of IRQ_STATUS (in a byte whose strobe is set) sends a one-cycle
clear for that bit in cycle 3 of the write, so the bit reads as 0 from cycle
4 unless its cause is still present. If a cause is present in the clear cycle
the bit stays set. Writing 0 has no effect. The interrupt output is the OR of
the status bits enabled in IRQ_EN.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - Thermal warn on any sensor
   * - 1
     - Thermal trip on any sensor
   * - 2
     - Faulted sensor
   * - 3
     - PROCHOT
   * - 4
     - Peak-current throttle on any domain
   * - 5
     - Sustained-current limit active on any domain
   * - 6
     - Estimate overrun on any core
   * - 7
     - Socket or domain oversubscription
   * - 8
     - Core mapped to a partition that is not in use
   * - 9
     - Regulator or clock handshake timeout
   * - 10
     - Link lost while the exchange role is active
   * - 11
     - Peer silent for D2D_SILENT_COUNT resends of one grant
   * - 12
     - Guaranteed claims of the two dies above the socket limit

Shadowed registers
------------------

MODE (PRED_EN included), WINDOW_CYCLES, PERIOD_WINDOWS, BUCKET_WINDOWS,
SOCKET_LIMIT, KP, KI, GAIN_SHIFT, CORE_MAP, the exchange registers D2D_ROLE,
D2D_WEIGHTS, D2D_PEER_RESERVE and D2D_GRANT_STEP, and the partition registers
DEMAND, WEIGHT, GUARANTEE, CAP and RANK have a pending and an active copy. A
write changes the pending copy, and a read returns the pending copy. The
active copy is the one the other units use.

The active copies load from the pending copies on the clock edge at the end of
the cycle in which the period strobe is high, so the units see the new values
from the cycle after the strobe. A write whose state change falls in the
cycle of the strobe (cycle 2 of the write) updates the pending copy after the
load, so it takes effect at the following boundary. Every register that is
not shadowed takes effect from cycle 3 of its write, when its consumer next
uses it, except VF_MIN, which takes effect at the next DVFS enable. So
D2D_UNCAPPED_DRAW applies to the next report, and D2D_RESEND_INTERVAL and
D2D_SILENT_COUNT to the next resend count.

The three timebase registers load as a group and may wait one extra period.
A write to any of them starts the computation of the reciprocal of the pending
PERIOD_WINDOWS, which PERIOD_RECIP shows once the group is active. The group
loads at the first period strobe that comes 28 or more cycles after cycle 2 of
the last timebase write. A strobe 27 cycles after it leaves the group pending,
and a strobe 28 cycles after it loads the group. At a boundary where the group
stays pending, the rest of the shadowed registers load as usual.
PERIOD_RECIP therefore always matches the active PERIOD_WINDOWS.
STATUS.TB_PENDING is 1 from cycle 3 of a timebase write until the group loads.
Every accepted timebase write counts, even one that leaves the value unchanged
(for example with every strobe 0).
To change the timebase at a known boundary, take the B response at least 32
cycles before its strobe.

Timebase
--------

The timebase counts windows, periods and buckets from the active timebase and
drives three one-cycle strobes to the other units.

.. list-table::
   :header-rows: 1

   * - Strobe
     - High for one cycle
   * - Window
     - every WINDOW_CYCLES cycles
   * - Period
     - with the window strobe that completes PERIOD_WINDOWS windows
   * - Bucket
     - with the window strobe that completes BUCKET_WINDOWS windows

Counting the first cycle after reset is released as cycle 0, the first window
strobe is in cycle WINDOW_CYCLES - 1 (399 at reset values), the first period
strobe comes with the 100th window strobe (cycle 39,999) and the first bucket
strobe with the 1,000th (cycle 399,999). Periods and buckets are counted
independently, so at reset values every tenth period strobe is also a bucket
strobe.

When the timebase group loads at a boundary, the window and period counts
restart with the new values, so the next window is WINDOW_CYCLES (new) cycles
long and the next period strobe comes after PERIOD_WINDOWS (new) windows. A
bucket in progress ends at the earlier of its old end and BUCKET_WINDOWS (new)
further windows.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read and write of one register in the same cycle (read sampled in
       cycle 2 of the write)
     - The read returns the value before the write. A read sees the write if
       its AR handshake is in cycle 2 of the write or later.
   * - Write in the cycle of a period boundary
     - The active copy loads the old pending value and the pending copy takes
       the written value after the load, which becomes active at the next
       boundary.
   * - Mode or allocator write while the allocator or PI loops run
     - Only the pending copy changes. The running allocation uses the active
       copy.
   * - Timebase write that would give a window below 200 cycles or a period
       below 4,000 cycles
     - SLVERR and no change.
   * - Timebase write whose cycle 2 is less than 28 cycles before the period
       strobe
     - The timebase group waits for the next boundary. The other shadowed
       registers load as usual.
   * - Write to DISPATCH_LEVELS that would set WAKE to 0, alone or together
       with THROTTLE
     - SLVERR, and neither WAKE nor THROTTLE changes. A write whose byte
       strobes leave out WAKE (bits 3 to 0) keeps the old WAKE and is judged
       on THROTTLE alone.
   * - Write to PRED_SHIFT with a byte strobe of 0 for FAST (bits 7 to 0) or
       SLOW (bits 15 to 8)
     - The write is judged on the written field and the old value of the
       other. Writing SLOW 3 while FAST is 4 is refused, and neither field
       changes.
   * - Status set and write-one-to-clear of the same bit in one cycle
     - The bit stays set.
   * - Write to D2D_ROLE or D2D_WEIGHTS in the cycle of a period boundary
     - As for every shadowed register, the new value becomes active at the
       following boundary.
   * - D2D_ROLE written while CTRL.CAP_EN is 0, then CTRL.CAP_EN set before
       the next boundary
     - The CTRL write is refused with SLVERR, so a role always comes into
       force with capping disabled. Set CAP_EN after the boundary. The check
       compares the pending role with the role in force in the cycle the
       CTRL write changes state, so a CTRL write in the boundary cycle itself
       is still refused.
   * - AW before W, W before AW, or both together
     - The same result. The write completes after the later of the two.
   * - Read and write in flight at the same time, to different registers
     - The two are independent and the order of their responses is free.
   * - Energy low-word read by one page while another page reads its high
       word
     - No effect on each other, each page has its own latch.
