Protocol model
==============

The die-to-die budget exchange is model-checked in Murphi with rumur before
its RTL is written. The model is ``dv/model/kpc_d2d.m`` and ``make model``
runs it through ``dv/model/run.sh``, outside CI. The script needs ``rumur``
and ``cc`` on the PATH and fails when either is missing. It compiles the
verifier with ``-O2 -mcx16``, gives both runs five minutes in all, and fails
on an error, a deadlock, a time-out, a missing summary or a cover that is
never reached.

What the model covers
---------------------

The model holds one primary, one secondary and a sideband of two messages per
direction that delivers in order, may lose any message and is flushed by
link-down. Its environment changes S and the split at any time (a fall opens
a window), takes the link down and up, loses messages, resets either die,
activates either role, and enables and disables capping on the secondary. The
primary allocates, raises R, sends, replaces and resends grants and takes
reports. The secondary runs boundary allocations and cuts, takes grants and
sends reports on every event that the specification lists. Tags are 2 bits.
A message of the wrong kind at either die is an error.

The model runs twice with different constants.

.. list-table::
   :header-rows: 1
   :widths: 16 36 16 16 16

   * - Run
     - Sizes
     - States
     - Time
     - Result
   * - safety
     - S, R, grants and holdings 0 to 2, D2D_PEER_RESERVE 2,
       D2D_UNCAPPED_DRAW 1
     - 19,077,545
     - 175 s
     - pass
   * - settling
     - values 0 to 1, both reservations 1, environment allowed to settle
     - 2,182,842
     - 29 s
     - pass

The times are for three verifier threads. The whole script took 209 s with
generation and compilation.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - Limits in force within the socket limit
     - The primary's limit in force plus the most the secondary may use is
       at most S, with a secondary that is not bounded counted at the
       uncapped-draw bound (or the primary at 0 when that bound exceeds S).
       Checked while both dies have capped since their last reset, outside
       the two windows of the specification's Safety windows section
   * - Reservation covers every grant
     - R is at least the secondary's holding, the outstanding grant and every
       grant in flight
   * - One grant outstanding
     - The primary's only waiting grant is the outstanding one, and every grant
       in flight with its tag carries its value
   * - No grant without peer claims
     - With the peer-claims-valid flag clear, no grant is outstanding, waiting
       or in flight, and queueing one is an assertion failure
   * - Message kinds
     - A grant at the primary or a report at the secondary is an error
   * - Deadlock
     - rumur's stuttering check, meaningful in the settling run
   * - Exchange settles (liveness)
     - Settling run only. Once the environment stops changing S, losing
       messages, taking the link down, resetting and disabling capping, every
       state can reach one in which nothing is in flight or outstanding and
       R equals both the split and the secondary's holding. If capping stays
       disabled, it can reach one in which R is at least the uncapped-draw
       bound

Six covers show that the runs reach a cut, a grant replaced in flight, a grant
held back by the tag window, a raise waiting for a publish, a fall window
during a cut and a primary at 0 under the peer reservation.

The safety run compares the primary's limit as S - R, with S as it is now and
R as the allocation read it. That is at least the limit it read when S has
risen, so the check is at least as strict as the rule.

What the model leaves out
-------------------------

* Values 0 to 3. At that size the safety run had explored more than 36
  million states after 280 s without finishing, so both runs were cut to the
  sizes above. The tags stay at 2 bits.
* The primary's allocation in progress. Its boundary and publish are one step,
  so the rule that a raise waits for an allocation that read the raised R is
  stated in the specification but not exercised between boundary and publish.
  The secondary's allocations and cuts run in two steps.
* The split's arithmetic. The environment picks the secondary's share, at
  most S, and the claims in reports are not modelled. The grant step is 0.
* Time. Windows end on events, not after control periods, and the resend
  interval, the 2,048-cycle deadline of a cut and the stated convergence times
  are not checked. A resend is made only when no copy of the grant is in
  flight, and a waiting message enters the channel as soon as it has room.
  Loss is taken at the head of the channel, which gives the receiver the same
  sequences as loss anywhere.
* The secondary's own socket limit (taken as above every grant), writes of
  D2D_PEER_RESERVE and D2D_UNCAPPED_DRAW, capping disable on the primary, a
  die returned to standalone without a reset, two dies with the same role,
  telemetry and interrupts.

The model keeps tags relative to the primary's tag counter, which removes a
factor of four from the state count without removing a behaviour.

Counterexamples
---------------

Each counterexample below was found while the model was written. The first
column is the test that should come from it.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - No.
     - Failing case
     - Rule it led to
   * - 1
     - S fell while the primary's allocation ran. Its publish, from the old
       S, was taken as the end of the fall window
     - A fall window ends only with an allocation that started after the
       fall (Safety windows). The allocation publishes with the limit it
       read and the next boundary reads the new S
   * - 2
     - Capping was disabled on the secondary while the primary's allocation
       ran, and its publish was taken as the end of the uncapped window
     - The same for the uncapped window
   * - 3
     - A report with holding 0, sent while the secondary was capped, reached
       the primary after the secondary disabled capping. R fell to 0 and the
       primary allocated all of S = 2 while the secondary could draw 2
     - The uncapped window ends only after a report sent after the disable.
       Its length is one period plus the report's latency and the primary's
       allocation time
   * - 4
     - A grant of 1 was replaced by a grant of 0 while the first was in
       flight. A report of holding 0 set R to the larger of 0 and the
       outstanding grant, 0, and the grant of 1 then arrived
     - A report that does not acknowledge the outstanding grant only raises
       R while a grant is outstanding
   * - 5
     - R was raised from 2 to 3 for a raising grant and the boundary read 3.
       A report then set R back to 2, and the publish sent the grant of 3
     - A grant is sent only at or below R and the reservation in force
   * - 6
     - A raise decided at S = 3 waited for a publish. S fell to 0, and the
       publish sent the grant of 3
     - The grant sent is always the share of the split that has just
       finished
   * - 7
     - After a fall of S, the fall window closed while a grant above the new
       S still waited to be sent
     - A fall window ends only with an allocation that read R at or below the
       new S
   * - 8
     - After a report with tag 0 and holding 0, four grants with tags 1, 2,
       3 and 0 replaced one another. A report with tag 0 and holding 0, sent
       before the fourth grant, acknowledged it while the grant of 2 with tag
       3 was in flight, and R fell to 0
     - No new grant takes the tag of the latest report received
   * - 9
     - The secondary's only report after its role became active was lost
       while its capping was disabled. No further report came and the primary
       never had peer claims (deadlock in the settling run)
     - The secondary reports at each boundary while its capping is disabled
   * - 10
     - The primary raised R to the split, and its test that the split
       differed from R then found no grant to send, so the raise never left
       (settling run)
     - A raise stays pending until its grant is sent
   * - 11
     - With every grant at or below R sent at once, as the architecture
       (Die-to-die budget exchange) allows for a grant that replaces an
       outstanding lower one, a grant of 1 left as soon as R was raised from
       0 to 1 at S = 1, before the primary had published from S - R, and
       the two limits summed to 2
     - A grant above the reservation in force waits for a publish, even when
       it is at or below R

Reverting the rules of cases 4, 8, 9 and 11 one at a time makes the settling
run fail again, so each of them is still needed.
