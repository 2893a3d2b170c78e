Die-to-die budget exchange
==========================

Two Kaimai-PCC dies in one socket can share the primary's socket limit S.
Each die keeps its own partitions, allocator and PI loops. ``kpc_d2d`` sits
between the die-to-die sideband port and ``kpc_alloc``. On the primary it
splits S between the two dies and sends the secondary grants. On the secondary
it hands the grant to the allocator and reports back what the die holds and
claims. The exchange keeps one rule, the safety rule. The limits that the two
allocators may be using never sum to more than S. Each allocator already keeps
its published budgets within the limit it read at its boundary, so the
exchange only has to keep the two limits in force within S.

The primary keeps a reservation R, the most the secondary may be using, and
allocates from S - R (0 when R exceeds S). Budget moves to the secondary only
after the primary has taken it from itself, and back to the primary only after
the secondary has confirmed that it gave it up.

All power values are unsigned 24-bit values with 1 LSB = 2^-10 W. Tags are 2
bits. The rules below were checked with the Murphi model described in
Protocol model.

Roles
-----

The role is the D2D_ROLE register, a shadowed mode register with reset value
standalone. You can write it only while capping is disabled (SLVERR
otherwise), and it takes effect at the next period boundary.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Role
     - Behaviour
   * - Standalone
     - The block behaves exactly as release 1.0. kpc_alloc allocates from the
       socket limit. Nothing is sent and the receive port is ignored.
   * - Primary
     - S is the primary's socket limit as in release 1.0, the lesser of the
       socket-limit register and the platform power limit input. The primary
       computes the split, keeps R, allocates from S - R and sends grants.
   * - Secondary
     - The secondary allocates from the lesser of its own socket limit and the
       latest grant it has taken, and sends reports.

When a role becomes active, the primary sets R to D2D_PEER_RESERVE and clears
its peer-claims-valid flag, and the secondary sends a report. A die that
leaves the primary role drops its R, split, grant and tag counter. A die that
leaves the secondary role keeps its latest grant and tag, which only a reset
clears. A standalone die reads 0 in every exchange status field except
D2D_STATUS.ROLE and LINK_UP, and a secondary shows only its latest grant, its
tag and the holding it would report.

The split
---------

The primary splits S from the claims of the two dies. Each die's guaranteed
claim is the sum of the guarantees of its partitions in use plus the
reservations its allocator makes first (idle leakage and cores outside the
partitions in use), whatever the partitions demand. Each die's demand is its
allocator's total claim. The primary takes its own claims from kpc_alloc at
each of its publishes and the secondary's from the latest report. Until its
first publish after its role became active, its own claims count as 0.

#. Each die receives its guaranteed claim. If the two guaranteed claims do not
   fit in S, both are cut by a common fraction and the socket
   oversubscription status is set.
#. What is left of S is shared weighted max-min over each die's unmet demand,
   with the die weights in D2D_WEIGHTS.
#. What is left when both demands are met is split by the same weights.

A die with weight 0 receives in step 2 only what the other die's unmet demand
leaves, and nothing in step 3. Two weights of 0 count as 1 and 1. The
secondary's share of each division (its cut guaranteed claim in step 1 and its
weighted share in steps 2 and 3) is rounded down, so the primary receives the
remainder.

The split gives the secondary a share G and the primary S - G. A full
guarantee is reserved even when its partitions demand less, so a partition
returning to its guarantee finds it on its own die. The split uses a serial
divider and runs when a report arrives, when the primary's allocation
publishes and when S changes, so a current split is ready at every boundary.
A split that is running when one of these events occurs starts again, so its
result always comes from the newest claims, R and S.

No split runs and no grant is sent while the peer-claims-valid flag is clear.
The flag is cleared by the primary's reset, by its role becoming active and by
link-down, and it is set by a report.

Grants
------

A grant carries a tag and a value. The primary keeps at most one grant
outstanding, and the grant it sends is always the share G of the split that
has just finished. A split needs a grant when G differs by more than
D2D_GRANT_STEP from the outstanding grant, or from R when no grant is
outstanding, when either die's guaranteed claim needs it, or when a raise is
pending. The step never affects safety, since the primary allocates from
S - R and R covers every grant.

The primary records, for each of its allocations, the R it read at the
boundary. The reservation in force is the least of the R read by the
allocation whose budgets are published and the R read by the allocation that
is running, if one is. Budgets published before the role became active
reserved nothing for the peer, so the reservation in force is 0 until the
first allocation in the primary role publishes.

The grant decision is taken in the cycle after the split finishes, with R and
the reservation in force as they stand in that cycle. A grant that waits is
decided again in every later cycle, until it is sent or a report, a change of
S or a newer split result replaces it. A grant is sent under these rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Rule
   * - G above R
     - The primary sets R to G in the cycle after the split finishes and
       marks a raise pending. Nothing is sent yet.
   * - G at or below R and at or below the reservation in force
     - The grant is sent at once with a new tag. It replaces any outstanding
       grant, higher or lower, and clears a pending raise.
   * - G at or below R but above the reservation in force
     - The grant waits. It is sent after the first publish of an allocation
       that read R at or above G, if the split still gives G then.
   * - Next tag equal to the tag of the latest report received
     - The grant waits until a report with another tag arrives.

So a grant that raises the secondary leaves only after the primary has raised
R to it and published an allocation from S - R, and a grant that lowers the
secondary leaves at once. A grant at or below R may not replace an outstanding
grant while R is above the reservation in force, because the primary's
published budgets still count on the lower R.

The tag of a new grant is the primary's tag counter plus 1. The tag window
rule keeps every grant sent since the tag of the latest report distinct, so a
report can acknowledge only the grant it names. Without it, four grants that
supersede one another would reuse a tag, and a report sent before the fourth
could acknowledge it.

The outstanding grant is resent D2D_RESEND_INTERVAL cycles after it was sent
and again every D2D_RESEND_INTERVAL cycles until it is acknowledged. The
resend timer restarts whenever a new grant is sent, and it reads
D2D_RESEND_INTERVAL at each send and resend, so a write applies from the next
count. The primary counts resends
of one grant since the last report it received, and when the count reaches
D2D_SILENT_COUNT it raises the silent-peer interrupt cause once. A
D2D_SILENT_COUNT of 0 never raises it.

Reports
-------

A report carries the tag of the latest grant the secondary received (0 after
its reset), its holding, its guaranteed claim and its demand. The claims are
those of its latest publish. A report that leaves in the cycle of a publish
still carries the holding and claims from before that publish, and the
publish queues the next report.

The holding is the largest of the grant behind its published budgets, the
grant that its running allocation read and the latest grant received. While
the secondary is not bounded by its budgets, it reports the larger of its
holding and D2D_UNCAPPED_DRAW instead. It is not bounded while its capping is
disabled, and from its reset, its role activation or a capping enable until
an allocation or cut that started after that event publishes with capping
still enabled. Such a report never acknowledges a grant
below the uncapped-draw bound, so the primary keeps that bound reserved.

The secondary queues a report on each of these events.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Why
   * - Each of its allocations publishes, at a boundary or after a cut
     - Confirms what it took and carries the new claims
   * - A boundary while its capping is disabled
     - Repeats the uncapped-draw bound once per period, so a lost report
       is replaced
   * - A grant arrives, a repeated one included
     - Acknowledges the grant, or shows why it cannot yet
   * - Link-up
     - Gives the primary its first report
   * - Its role becomes active
     - Reports within one period of a role change
   * - Its capping is enabled or disabled
     - Reports the uncapped-draw bound at once

A waiting report is a flag, not a copy. The report is built from the
secondary's registers in the cycle it is sent, so it is always the newest.

Reservation
-----------

The primary changes R only in these cases. A change takes effect at the end
of the cycle of its event.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - New R
   * - Reset of the primary, its role becoming active
     - D2D_PEER_RESERVE
   * - Link-down
     - The larger of R and D2D_PEER_RESERVE
   * - First report after the flag was cleared
     - The reported holding. The tag counter takes the report's tag and the
       peer-claims-valid flag is set
   * - Report whose tag and holding both equal those of the outstanding grant
       (acknowledgement)
     - The reported holding. The grant is no longer outstanding, its resend
       stops and a copy waiting in the transmit buffer is removed
   * - Any other report while a grant is outstanding
     - The larger of R and the reported holding
   * - Any other report with no grant outstanding
     - The reported holding
   * - Split with G above R
     - G

A report that does not acknowledge the outstanding grant never lowers R while
a grant is outstanding, because an earlier grant that the outstanding one
superseded may still be in flight. Once a grant is acknowledged, every grant
sent before it has been delivered or lost. A report with no grant outstanding
may lower R below a pending raise. The next split raises R again, and the
raise waits for an allocation that read the raised R.

Primary cut
-----------

When R rises above the R that the newest allocation of the primary read (the
running one while one runs, otherwise the published one), the budgets in
force count on less than the secondary may now use. The primary then
requests a cut of its own, an extra allocator run on the claims of its last
boundary that reads the new S - R. It starts under the same conditions as a
cut of the secondary (see The secondary), and otherwise the next boundary
reads the new R. A primary cut counts as an allocation for the reservation in
force: it records the R it read when it starts, and its publish makes that R
the R of the published budgets. A request is dropped when a boundary or a cut
starts, because that run reads the newest R, and a later rise of R requests a
new cut. A request is also dropped when R falls back to or below the R of the
newest allocation before the cut starts, for example after a report that
lowers R. The publish of a cut changes no claims and starts no split, but a
grant that waits for a publish is decided again after it.

So a report that raises R (a secondary that disables its capping or resets),
a raise for a grant and a link-down that raises R to D2D_PEER_RESERVE all
reach the primary's budgets within about 3,000 cycles, not at the next
boundary.

The secondary
-------------

The secondary keeps the value and tag of the latest grant received, and takes
every grant it receives, a repeated one included. A standalone die ignores
grants.

* A grant is compared with the grant that its newest allocation read. That is
  the running allocation's grant while one runs, and otherwise the grant
  behind its published budgets. In the cycle in which a boundary or a cut
  starts, it is the grant that the new run reads.
* A grant at or above that value is taken at the next boundary, which reads
  the latest grant. It also cancels a cut that has not started.
* A lower grant requests a cut, an extra allocator run that reads the latest
  grant and the claims of the last boundary. The cut starts in the first
  cycle in which capping is enabled, the allocator is idle, no period strobe
  is high, a boundary allocation has published since the last period strobe
  and at least 2,048 cycles remain before the next period strobe (the
  cycle k cycles before the strobe has k cycles left). A period
  lasts WINDOW_CYCLES x PERIOD_WINDOWS cycles of the active copies. Otherwise
  the next boundary takes the grant, so no boundary meets a busy allocator.
  The cut of a grant that arrives while an allocation runs starts after the
  publish at the earliest.
* While capping is disabled no allocation or cut runs, and a capping enable
  or disable drops a cut that has not started. The first boundary after
  capping is enabled reads the latest grant.
* After its reset the secondary's grants are 0.

Link-down and resets
--------------------

The block sends nothing and ignores the receive port while link-up is low,
while it is in reset and in the first cycle after its reset. It treats that
first cycle as link-down, so link-up rises at the earliest in the second
cycle. A die reset takes the link down at both ends.

At link-down, each die clears its transmit buffer. The primary also freezes
the split, stops the resend timer, forgets the outstanding grant and any
pending raise, raises R to at least D2D_PEER_RESERVE and clears the
peer-claims-valid flag. Forgetting the grant is safe because no message sent
before the fall is delivered after it, and R already covers it. The first
report after link-up sets R to the holding that the secondary reports at that
time.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Reset of
     - The die itself
     - The other die
   * - Primary
     - Role standalone, capping disabled, R = D2D_PEER_RESERVE, flag clear,
       tag counter 0, no grant outstanding. After its role is active again it
       allocates from S - D2D_PEER_RESERVE until the first report
     - The secondary sees link-down, keeps its holding and budgets, and
       reports at link-up
   * - Secondary
     - Role standalone, capping disabled, grants 0, tag 0, not bounded. From
       its role activation it reports the uncapped-draw bound until its first
       capped allocation publishes
     - The primary sees link-down and raises R to at least
       D2D_PEER_RESERVE until the first report after link-up

Either die in reset or with capping disabled draws power that the exchange
does not bound. Only the platform's own limits and PROCHOT bound it. Write
D2D_PEER_RESERVE when you know a smaller bound, for example when no second die
is fitted.

Transmit buffer
---------------

Each die keeps at most one grant and one report waiting to be sent. A grant
is sent, and counted as sent, in the cycle the primary decides it. It waits
in the buffer from the next cycle. On the primary the waiting grant is always
the outstanding one, so a new grant replaces a waiting copy of the old one,
and a resend only sets the waiting flag again. On the secondary a new report
event sets the waiting flag, and the report is built when it leaves. A
waiting message leaves in the first cycle in which link-up is high and the
adapter's ready is high.

Message format
--------------

The sideband carries one 75-bit message per transfer in each direction. Fields
that a kind does not use are 0.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Contents
   * - [74]
     - KIND
     - 0 grant, 1 report
   * - [73:72]
     - TAG
     - Grant, the grant's tag. Report, the tag of the latest grant received
   * - [71:48]
     - VALUE
     - Grant, the granted value. Report, the holding
   * - [47:24]
     - GUAR
     - Report, the guaranteed claim. 0 in a grant
   * - [23:0]
     - DEMAND
     - Report, the demand (total claim). 0 in a grant

A primary takes only reports and a secondary only grants. A message of the
other kind is dropped and has no other effect, and the two-die testbench
counts it as an error, since a correct peer never sends one.

Timing within a cycle
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Rule
   * - Boundary on the primary
     - kpc_alloc reads S - R as R stands at the start of the strobe cycle
       and S stood in the cycle before. A report or raise in that cycle
       counts from the next boundary. A fall of S in the strobe cycle
       itself is a fall during the allocation (see below)
   * - Report received in cycle n
     - R and the peer claims change at the end of cycle n. A split running
       in cycle n starts again in cycle n+1
   * - Publish on the primary
     - The reservation in force changes at the end of the publish cycle. A
       grant waiting for that publish is sent in the next cycle and can
       leave in the cycle after
   * - Boundary on the secondary
     - The allocation reads the latest grant as it stands at the start of the
       strobe cycle
   * - S falls during the primary's allocation
     - The allocation publishes with the limit it read. The split runs again
       at once and the next boundary reads the new S
   * - Capping disabled during the secondary's allocation
     - The allocation publishes, but the secondary stays unbounded until its
       next allocation with capping enabled publishes

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A grant arrives in the cycle of a secondary boundary
     - The boundary reads the previous latest grant. The new grant is
       handled as one that arrives during the allocation. A lower grant is
       cut after the publish, a higher one is taken at the next boundary
   * - A grant arrives in the cycle of a secondary publish
     - The publish happens first and the grant is compared with the newly
       published limit. One report covers both
   * - A grant arrives in the cycle in which a cut starts
     - The cut reads the previous latest grant, and the new grant is
       compared with it
   * - A split finishes in the cycle of a primary publish
     - The grant decision is taken in the next cycle, after the reservation
       in force has changed, so a grant that this publish allows is sent
       then
   * - A report and a resend in one cycle
     - The report is taken first. If it acknowledges the grant, the resend is
       dropped. Otherwise the resend goes out
   * - A new grant and a resend in one cycle
     - The new grant is sent and the resend timer restarts
   * - A report arrives in the cycle in which a split finishes and its grant
       would be queued
     - The grant is not queued. The split starts again in the next cycle with
       the new claims and R
   * - A role or weight write in the cycle of a boundary
     - The write lands in the pending copy after the copy, so it takes effect
       at the next boundary
   * - Link-down in the middle of a transfer
     - A message is sent only in a cycle with link-up high. One that the
       adapter held at the fall is lost, and the buffers are cleared
   * - Link-down in the middle of a cut
     - The cut runs to its publish. Its report is not queued while the link
       is down, and the link-up report carries the result
   * - Link-down while a raise waits for a publish
     - The raise is forgotten and R stays at least D2D_PEER_RESERVE

Safety windows
--------------

The safety rule counts a secondary that is not bounded at D2D_UNCAPPED_DRAW,
and it holds in every cycle in which both dies have capped since their last
reset, outside two windows.

* After a fall of S, until the primary publishes an allocation that started
  after the fall and read an R at or below the new S and at least the most the
  secondary may use. The lower grant leaves at once, and the window ends after
  the secondary's cut has confirmed and the primary's next allocation has
  published. A lost message or a link-down lengthens it.
* After the secondary's capping is disabled, until the primary publishes an
  allocation or cut that read R at or above the uncapped-draw bound, after a
  report sent after the disable has arrived. A report sent before the disable
  may still lower R in the meantime. When no report is lost, the window is
  the report's latency plus at most 4,096 cycles: up to 1,024 cycles for an
  allocation or cut that is running to publish, up to 2,048 cycles more when
  too little room is left before the boundary, which then reads the new R,
  and one allocation time (1,024 cycles). That is well within one control
  period.

When D2D_UNCAPPED_DRAW exceeds S, the primary allocates from 0, which is all
that the exchange can do.
