Sign-off run records
====================

This document keeps the layout, gate-level and full-size synthesis runs of
each change, with the netlists they were made from. The README gives the
present figures of every unit. Each layout was made by ``make pnr`` (or
``make pnr-full``) from the unit netlist whose SHA-256 ``make pnr-netlists``
gave on the commit of its change, and read by ``syn/pnr_check.py``.

Release 1.0
-----------

The table gives the layouts of release 1.0, each laid out from its
unit's netlist of the release (the SHA-256 in each unit's check log equals
that of ``make pnr-netlists`` on the release commit). The units were laid out
in several batches of separate ``make pnr`` runs with ``KPC_PNR_UNITS``, 2 or 3
threads each. A detailed route of one of the four largest units takes 6 to
12 GB (``kpc_pwr_est`` peaked at 12.6 GB), so at most three of them can route
at once on this 24 GB machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells synthesized
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - kpc_droop_fe
     - reduced
     - 819
     - 1,105
     - +989.80 / +22.94
     - +1240.26 / +25.13
     - pass
   * - kpc_droop_resp
     - reduced
     - 1,165
     - 1,566
     - +811.10 / +38.30
     - +1376.75 / +18.39
     - pass
   * - kpc_ramp_lim
     - reduced
     - 919
     - 1,146
     - +1017.54 / +43.86
     - +1518.22 / +28.16
     - pass
   * - kpc_therm
     - reduced
     - 1,603
     - 2,123
     - +1171.80 / +21.98
     - +1593.05 / +9.30
     - pass
   * - kpc_dvfs_seq
     - reduced
     - 6,660
     - 7,809
     - +371.50 / +22.36
     - +1057.14 / +18.50
     - pass
   * - kpc_cur_lim_sock
     - reduced
     - 2,847
     - 3,337
     - +495.78 / +21.32
     - +1262.98 / +7.95
     - pass
   * - kpc_cur_lim_rail
     - reduced
     - 8,208
     - 8,706
     - +789.51 / +51.77
     - +1172.93 / +17.98
     - pass
   * - kpc_cur_lim_sust
     - reduced
     - 20,363
     - 21,142
     - +430.60 / +33.77
     - +1249.18 / +12.67
     - pass
   * - kpc_cur_lim_sust
     - full, ring macro
     - 18,137
     - 21,033 and the macro
     - +348.40 / +20.78
     - +1213.24 / +6.19
     - pass (RTL unchanged since, not repeated)
   * - kpc_pi
     - reduced
     - 5,881
     - 6,457
     - +356.82 / +36.39
     - +1221.61 / +24.33
     - pass
   * - kpc_alloc
     - reduced
     - 18,283
     - 22,158
     - +359.63 / +21.59
     - +1242.07 / +3.43
     - pass
   * - kpc_pwr_est
     - reduced
     - 25,276
     - 29,966
     - +786.55 / +48.03
     - +1591.57 / +10.70
     - pass
   * - kpc_telem
     - reduced
     - 23,444
     - 23,705
     - +564.55 / +15.98
     - +1328.85 / +18.45
     - pass
   * - kpc_cfg_axi
     - reduced
     - 536
     - 976
     - +1120.32 / +24.24
     - +1275.60 / +18.32
     - pass
   * - kpc_cfg_decode
     - reduced
     - 137
     - 208
     - +1084.86 / +120.26
     - +1283.93 / +72.78
     - pass
   * - kpc_cfg_regs
     - reduced
     - 5,280
     - 7,403
     - +872.59 / +22.74
     - +1183.20 / +12.85
     - pass
   * - kpc_cfg_tables
     - reduced
     - 17,857
     - 23,539
     - +486.66 / +74.33
     - +976.75 / +27.02
     - pass
   * - kpc_cfg_read
     - reduced
     - 1,864
     - 3,218
     - +574.68 / +39.87
     - +1024.08 / +27.28
     - pass

In the full-size layout of the sustained-limit unit the worst paths of the
macro are +834.02 ps of setup from its read port and +92.17 ps of hold into
it at WC, and +1584.28 ps and +6.19 ps at BC. These macro figures were read
again from the routed design after the report script's macro query was
corrected; the layout itself was not repeated.

The reduced top's synthesized netlist of release 1.0 (142,104 cells)
passed ``make gate`` (0 cycles with an unknown control output in the 200
cycles after a reset from X), ``make gate-smoke`` (identification and register
reads, stretch level 3 within 3 cycles of the droop code, dispatch held at
15 in the reset stretch action) and ``make gate-throttle`` (the throttle
action written to MODE in force at the first period boundary with a level 0
limit of 14 at every dispatch port at edge 40,004, a droop on core 0
limiting its dispatch to 3 and that of core 1 to 11 by propagation within 4
edges, and the paced release at edges 67, 131 and 195 as expected, 0 cycles
with an unknown control output in 40,330), in 68 s, 83 s and 5,112 s of
simulation.

``make synth`` at full size on the release's RTL gave +464.2 ps of worst
setup slack, 0 of 86,722 endpoints violating, and 401,956 cells. An earlier
RTL of the release work, before the socket check registered the platform
limit, had -274.8 ps. The table gives the cells of each unit before the area
work and the review fixes, and at the release (ASAP7 cells, before
placement); the units that are not listed did not exist then.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before the area work and the review fixes
     - Cells at release 1.0
   * - alloc
     - 79,650
     - 74,907
   * - cfg
     - 59,007
     - 54,813
   * - cur_lim
     - 24,070
     - 39,310
   * - droop_fe
     - 23,616
     - 25,376
   * - droop_resp
     - 12,428
     - 12,780
   * - dvfs_seq
     - 24,465
     - 35,965
   * - pi
     - 19,231
     - 19,179
   * - pwr_est
     - 88,081
     - 78,859
   * - ramp_lim
     - 12,242
     - 10,616
   * - telem
     - 14,273
     - 14,733
   * - therm
     - 12,212
     - 13,867
   * - kpc_ram_sp (wrapper)
     - 20,882
     - 21,470
   * - kpc_rst_sync (wrapper)
     - 2
     - 2
   * - kpc_sync (wrapper)
     - 2
     - 2
   * - kpc_top (glue)
     - 72
     - 77
   * - Total
     - 390,233
     - 401,956

The area cuts took 4,700 cells out of the allocator (a streamed search and one
shared multiplier), 4,400 out of the configuration unit (byte strobes on the
flop enables, no period multiplier) and 9,200 out of the estimator (one
leakage row read per cycle, one period-sum write port, the idle test on the
captured limit). The review fixes added about the same back: the active V/F
table and its checks at enable in the sequencer (11,500) and the exact rail
currents with their reciprocal table in the current limiter (6,500). The
release's total also includes the check voltage, the per-domain socket
projection, its operands formed a cycle ahead and the sustained cap at the
present voltage.

Droop prediction and the counters on macros
-------------------------------------------

Droop prediction changed the netlists of most units: the predictor is new,
the ramp limiter and the configuration parts gained its limit and registers,
the telemetry unit its counters, and the wider global register struct
renumbers the port bits of every unit that takes it. The telemetry counters
then moved to two macros and the sustained ring reads its leaving word in
every update cycle. The table below gives the layouts of that RTL,
each from the netlist that ``make pnr-netlists`` gave on its commit (the
SHA-256 compared unit by unit). The telemetry counter array is 4,096 bits at
every size, so the reduced layout of ``kpc_telem`` places both
``fakeram7_128x64`` macros with the same halo and power grid as the ring
macro and times the paths into and out of each at both corners.
``syn/pnr_unit.sh`` fails a layout in which a RAM macro of the netlist is not
placed and timed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells synthesized
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - kpc_telem
     - reduced
     - 2,771
     - 3,714 and 2 macros
     - +1202.92 / +19.92
     - +1607.27 / +3.27
     - pass
   * - kpc_cur_lim_sust
     - reduced
     - 20,122
     - 20,918
     - +412.75 / +36.70
     - +1239.69 / +8.71
     - pass
   * - kpc_cfg_tables
     - reduced
     - 17,767
     - 23,537
     - +546.51 / +32.54
     - +998.06 / +27.11
     - pass
   * - kpc_dvfs_seq
     - reduced
     - 6,660
     - 7,800
     - +361.15 / +30.53
     - +1055.02 / +18.32
     - pass
   * - kpc_pi
     - reduced
     - 5,881
     - 6,456
     - +366.11 / +33.91
     - +1224.34 / +23.13
     - pass
   * - kpc_cfg_regs
     - reduced
     - 5,674
     - 7,898
     - +766.62 / +29.52
     - +1136.65 / +11.36
     - pass
   * - kpc_cfg_read
     - reduced
     - 1,974
     - 3,390
     - +596.60 / +36.47
     - +1012.73 / +27.00
     - pass
   * - kpc_therm
     - reduced
     - 1,603
     - 2,123
     - +1175.30 / +25.14
     - +1593.76 / +10.88
     - pass
   * - kpc_droop_resp
     - reduced
     - 1,165
     - 1,564
     - +842.90 / +45.97
     - +1376.44 / +17.93
     - pass
   * - kpc_droop_pred
     - reduced
     - 1,525
     - 1,804
     - +886.65 / +17.81
     - +1374.87 / +23.89
     - pass
   * - kpc_ramp_lim
     - reduced
     - 941
     - 1,172
     - +855.89 / +41.63
     - +1450.93 / +24.39
     - pass
   * - kpc_cfg_decode
     - reduced
     - 139
     - 210
     - +965.99 / +120.75
     - +1236.35 / +73.70
     - pass
   * - kpc_pwr_est
     - reduced
     - 25,276
     - 29,923
     - +774.84 / +46.97
     - +1587.31 / +6.84
     - pass
   * - kpc_alloc
     - reduced
     - 18,197
     - 22,068
     - +364.00 / +20.05
     - +1245.06 / +3.12
     - pass
   * - kpc_cur_lim_sust
     - full
     - 18,676
     - 21,774 and the macro
     - +439.30 / +41.38
     - +1246.86 / +8.82
     - pass

In the full-size layout of the sustained-limit unit the worst paths of the
macro are +1068.85 ps of setup from its read port and +96.22 ps of hold into
it at WC, and +1696.96 ps and +8.82 ps at BC. In the telemetry unit they are
+1533.16 ps and +97.25 ps at WC, and +1908.10 ps and +3.27 ps at BC, over
both macros. The memory killer stopped the first full-size sustained-limit
route and the first ``kpc_cfg_tables`` route, with six routes and testbench
builds at once. Each was run again from its netlist by the unit layout
script in the same folder (the flow started again from its first step),
and the full-size run's macro check is the unit script's.

``kpc_pwr_est`` and ``kpc_alloc`` were laid out together in one ``make pnr``
run with ``KPC_PNR_UNITS``, 3 threads each, and nothing else large on the
machine. Their flows took 56 and 44 minutes, and their detailed routes
peaked at 13.2 GB and 6.5 GB. The netlist of ``kpc_pwr_est`` has the same
25,276 cells as at the release and differs only in port widths and bit
indices. That of ``kpc_alloc`` has 18,197 cells against 18,283, because
synthesis mapped its logic differently. ``kpc_cfg_axi``, ``kpc_cur_lim_rail``,
``kpc_cur_lim_sock`` and ``kpc_droop_fe`` have the netlists of the release.

The netlist of the RTL with the predictor (124,384 cells, with the counters
on the two macros, which Icarus simulates with the macro models that give X
read data outside the cycle after a read) passed ``make gate``, ``make
gate-smoke`` and ``make gate-throttle`` (release steps at edges 67, 131 and
195, 0 cycles with an unknown control output in 40,330) in 45 s, 58 s and
2,673 s of simulation.

``make synth`` at full size on the RTL with the predictor and the counters
on the macros gave +578.1 ps of worst setup slack (from the rail check
voltage to the sustained limit power), 0 of 86,638 endpoints violating, and
407,613 cells, in 2,242 s of synthesis. Taking the counters off flops saved
21,466 cells, about what the predictor added (20,671).

Release stagger
---------------

The release stagger changed the netlists of four units: ``kpc_droop_resp``
and the three configuration parts that hold, decode and read back
RELEASE_STAGGER. ``make pnr-netlists`` before and after the change gave a new
SHA-256 for these four and the same one for the other 14 units, because the
register reaches the droop response on a port of its own and the global
register struct is unchanged. The four were laid out in one ``make pnr`` run
with ``KPC_PNR_UNITS``, 2 threads each, each from the netlist whose SHA-256
``make pnr-netlists`` gave on the RTL of that commit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells synthesized
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - kpc_droop_resp
     - reduced
     - 1,463
     - 1,887
     - +784.59 / +28.26
     - +1372.86 / +19.90
     - pass
   * - kpc_cfg_regs
     - reduced
     - 5,786
     - 8,022
     - +650.63 / +20.43
     - +1055.71 / +13.75
     - pass
   * - kpc_cfg_read
     - reduced
     - 1,973
     - 3,402
     - +665.93 / +44.82
     - +1035.73 / +27.15
     - pass
   * - kpc_cfg_decode
     - reduced
     - 141
     - 216
     - +1045.60 / +118.50
     - +1264.33 / +72.30
     - pass

The netlist of the RTL with the release stagger (124,793 cells) passed ``make gate`` (0 cycles with an unknown control output in the 200 after
reset), ``make gate-smoke`` (RELEASE_STAGGER reads 64, stretch level 3 within
3 edges of the droop code, 0 unknown outputs in 546 cycles) and ``make
gate-throttle`` (the level 0 limit of 14 at edge 40,004, dispatch 3 and 11
within 4 edges, then the staggered release of the two cores of the domain:
core 1 to 14 at edge 67 and core 0 to 7, 11 and 14 at edges 131, 195 and
259, as the release rule gives with a hold time and stagger of 64 and the
pointer left at core 0 by the earlier release, 0 cycles with an unknown
control output in 40,522) in 18 s, 35 s and 1,938 s of simulation.

``make synth`` at full size on the RTL with the release stagger gave
+578.1 ps of worst setup slack (from the rail check voltage to the
sustained limit power), 0 of 86,956 endpoints violating, and 408,342 cells.

Die-to-die budget exchange
--------------------------

The die-to-die exchange changed the netlists of 14 units. ``kpc_d2d`` is new,
the allocator, the configuration parts and telemetry gained the exchange,
and the wider interrupt enable field of the global register struct
renumbers the port bits of the other units that take it. ``make
pnr-netlists`` on the RTL of that commit gave the SHA-256 of each netlist
below, and each unit was laid out from that netlist in ``make pnr`` runs with
``KPC_PNR_UNITS``, 2 to 4 threads each, several at a time. The allocator's
netlist also changed when the top first connected its die-limit and cut
inputs to ``kpc_d2d`` instead of constants, although its RTL did not: the
flow's synthesis of a unit keeps the constants that the top ties to its
inputs, so a unit's netlist depends on its RTL, the package, the flow and
those tie-offs. The register read path needed a larger die for the
exchange status pins (utilization 17% instead of 20%). The other four
units (``kpc_cfg_axi``, ``kpc_cur_lim_*``, ``kpc_droop_fe``) have the netlists
of the release stagger.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells synthesized
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - kpc_pwr_est
     - reduced
     - 25,276
     - 29,950
     - +790.64 / +36.33
     - +1590.73 / +7.02
     - pass
   * - kpc_alloc
     - reduced
     - 19,880
     - 24,018
     - +429.31 / +28.79
     - +1248.75 / +2.14
     - pass
   * - kpc_cfg_tables
     - reduced
     - 17,824
     - 23,498
     - +534.44 / +24.31
     - +960.74 / +25.79
     - pass
   * - kpc_d2d
     - reduced
     - 16,470
     - 18,329
     - +93.87 / +29.18
     - +915.57 / +5.73
     - pass
   * - kpc_cfg_regs
     - reduced
     - 6,596
     - 9,275
     - +738.08 / +26.58
     - +1129.16 / +14.36
     - pass
   * - kpc_dvfs_seq
     - reduced
     - 6,660
     - 7,809
     - +337.60 / +25.08
     - +1058.37 / +18.27
     - pass
   * - kpc_pi
     - reduced
     - 5,881
     - 6,461
     - +382.52 / +38.50
     - +1230.58 / +23.48
     - pass
   * - kpc_telem
     - reduced
     - 3,142
     - 4,248 and 2 macros
     - +1132.09 / +18.50
     - +1578.74 / +4.67
     - pass
   * - kpc_cfg_read
     - reduced
     - 2,464
     - 4,168
     - +500.89 / +45.72
     - +1021.54 / +27.05
     - pass
   * - kpc_therm
     - reduced
     - 1,603
     - 2,123
     - +1184.23 / +10.02
     - +1592.21 / +8.33
     - pass
   * - kpc_droop_pred
     - reduced
     - 1,525
     - 1,804
     - +891.78 / +18.36
     - +1375.26 / +24.40
     - pass
   * - kpc_droop_resp
     - reduced
     - 1,463
     - 1,887
     - +826.38 / +34.84
     - +1373.02 / +19.55
     - pass
   * - kpc_ramp_lim
     - reduced
     - 941
     - 1,172
     - +861.24 / +43.16
     - +1451.90 / +24.41
     - pass
   * - kpc_cfg_decode
     - reduced
     - 147
     - 219
     - +1016.31 / +120.50
     - +1252.95 / +72.92
     - pass

In the telemetry unit the worst macro paths are +1452.92 ps of setup and
+100.49 ps of hold at WC, and +1699.47 ps and +4.67 ps at BC, over both
macros.

The netlist of the RTL with the die-to-die exchange (144,088
cells) passed ``make gate`` (0 cycles with an unknown control output in the
200 after reset), ``make gate-smoke`` (0 unknown outputs in 546 cycles) and
``make gate-throttle`` (dispatch 3 and 11 within 4 edges, core 1 to 14 at edge
67 and core 0 to 7, 11 and 14 at edges 131, 195 and 259, 0 cycles with an
unknown control output in 40,522) in 25 s, 60 s and 2,851 s of simulation.
The exchange unit is standalone in these runs, as at reset.

``make synth`` at full size on the RTL with the exchange gave +579.4 ps of
worst setup slack, 0 of 91,086 endpoints violating, and 430,266 cells, of
which the exchange unit had 16,370.

Index and restart faults
------------------------

The guard of partition writes by map entry (``kpc_pi``, and the allocator's
core phase in ``kpc_alloc``), the restart of the timebase reciprocal
(``kpc_cfg_timebase``, with a restart parameter in the shared ``kpc_div``)
and the corrected release assertions of the sequencer changed the netlists
of four units. ``make pnr-netlists`` on the commits before and after the
changes gave a new SHA-256 for ``kpc_alloc``, ``kpc_pi``, ``kpc_cfg_regs``
and ``kpc_cur_lim_sust`` and the same one for the other 15 units, among them
``kpc_dvfs_seq``, whose assertions are not synthesized. The netlist of
``kpc_cur_lim_sust`` has the same 20,122 cells and differs only in the two
inputs of one cell swapped, from the new divider parameter, whose value in
that unit keeps the old logic. The full-size netlist of the unit differs
only in source-location attributes (line numbers of ``kpc_div``).

The four units were laid out in one ``make pnr`` run with
``KPC_PNR_UNITS``, 2 threads each, from the netlists of the new RTL, and the
full-size unit in one ``make pnr-full`` run on 3 threads after them. The
flows took 42 (``kpc_alloc``), 45 (``kpc_cur_lim_sust``), 16 (``kpc_pi``)
and 22 (``kpc_cfg_regs``) minutes, with peaks of 6.7, 6.4, 3.8 and 3.4 GB,
and the full-size flow peaked at 6.6 GB. The full-size layout gave exactly
the figures of its previous run, as its logic is unchanged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells synthesized
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
   * - kpc_alloc
     - reduced
     - 19,682
     - 23,914
     - +452.44 / +29.04
     - +1262.88 / +2.47
     - pass
   * - kpc_cur_lim_sust
     - reduced
     - 20,122
     - 20,923
     - +376.95 / +25.48
     - +1228.94 / +12.11
     - pass
   * - kpc_pi
     - reduced
     - 5,990
     - 6,553
     - +412.96 / +30.58
     - +1245.16 / +18.48
     - pass
   * - kpc_cfg_regs
     - reduced
     - 6,570
     - 9,208
     - +611.62 / +27.03
     - +1082.08 / +20.56
     - pass
   * - kpc_cur_lim_sust
     - full, ring macro
     - 18,676
     - 21,774 and the macro
     - +439.30 / +41.38
     - +1246.86 / +8.82
     - pass

The SHA-256 of the netlists laid out, each equal to that of
``make pnr-netlists`` on the new RTL (``make pnr-full`` synthesizes its own):

* ``kpc_alloc`` aafceefc1e5904e109a3cbb5b79c1ff0cadba2f970669c768b5fc2811380a01b
* ``kpc_cur_lim_sust`` 004801a7eb4264b0dd0606fb945b5ebe1fec557448aaacc05c2f5ccba22e660d
* ``kpc_pi`` 6c97f8006957ab3d833f76fd548b968f89541772742b8cfc443873d618fdd0e7
* ``kpc_cfg_regs`` 854c7fce2139caea8eefb3ab0fa728b37f2cf51b23775923245a8daed48f9c0e
* ``kpc_cur_lim_sust`` at full size a589cb8453c5bbc1143054d9f0032a0a4ae623fecfdf6012dc117e07eaa34dd4

The reduced top's synthesized netlist of the new RTL (143,921 cells)
passed ``make gate`` (0 cycles with an unknown control output in the 200
after a reset from X), ``make gate-smoke`` (stretch level 3 within 3 edges
of the droop code, 0 unknown outputs in 546 cycles) and ``make
gate-throttle`` (the level 0 limit of 14 at edge 40,004, dispatch 3 and 11
within 4 edges, core 1 to 14 at edge 67 and core 0 to 7, 11 and 14 at edges
131, 195 and 259, 0 cycles with an unknown control output in 40,522) in
28 s, 49 s and 3,035 s of simulation.

``make reset-timing`` timed the synchronized reset of that netlist on the
placed design for the first time: recovery +985.45 ps at WC and +1718.34 ps
at BC, removal +141.41 ps and +73.50 ps, 11,835 reset pins behind a tree 11
deep, in 29 minutes and 2.3 GB.

``make synth`` at full size on the new RTL gave +579.4 ps of worst setup
slack, 0 of 91,092 endpoints violating, 430,641 cells and 50,070 flops, in
823 s of synthesis on 4 threads.
