# Kaimai-PCC

Kaimai-PCC is a droop-response and power-capping controller for a 32-core
server compute die, written in SystemVerilog. It has 32 per-core droop
channels that answer within three cycles, 8 voltage and frequency domains of
4 cores, 8 isolated power partitions with weighted max-min budget sharing,
and 16-event activity power estimation per core every microsecond, all on one
400 MHz clock. Two dies in one socket can share one socket limit over a
die-to-die sideband. The block ends at digital interfaces: the droop
detectors, regulator controllers, clock generators, temperature sensors,
cores and the sideband adapter are testbench models.

```
 droop codes ─► kpc_droop_fe x32 ─► kpc_droop_resp ─► stretch level ──────────────────► cores
                     ▲                     │ droop limit, domain stretch flags
                     │ ratio, transition   ▼
 slots used ──► kpc_droop_pred ─► prediction limit ─┐
 event deltas ─► kpc_pwr_est ─► estimates ─┬─► kpc_ramp_lim ─► dispatch limit ────────► cores
                   ▲   │ V, T              │      ▲ peak throttle, guard caps, idle
                   │   │                   ▼      │
 sensors, PROCHOT ─► kpc_therm         kpc_cur_lim ┘ domain budget caps
                   │                       │
                   ▼                       ▼
                kpc_dvfs_seq ◄── kpc_pi ◄── kpc_alloc ◄── period averages, registers
                                               ▲ │ die limit, cuts / claims
                                               │ ▼
 die-to-die sideband (grants, reports) ◄──► kpc_d2d (split, reservation, grants, reports)
                   │ regulator req/ack, clock req/lock
 AXI4-Lite ─► kpc_cfg (registers, firewall, shadows, timebase) ─► kpc_telem ─► irq
```

## Features

- Droop path: bubble correction, per-frequency baseline and three levels with
  hysteresis per core, a 4-level stretch FSM with paced release and
  propagation inside the domain, stretch at edge 2 and the dispatch limit at
  edge 3 after the code is sampled. Droop action (stretch, throttle or both)
  switches at a period boundary with the union of both actions during a droop.
- Release stagger (added after release 1.0): a domain takes at most one
  release step per release stagger interval (RELEASE_STAGGER, reset 64
  cycles), the cores whose holds have expired in round-robin order, so that
  the release of a domain at full load rings the rail less deeply than
  when all four cores step together (`kpc_droop_ring` in Measured results).
- Die-to-die budget exchange (added after release 1.0): a primary die
  splits its socket limit S with a secondary die over a sideband, guaranteed
  claims first, then weighted max-min over unmet demand with one serial
  divider, and keeps a reservation R so that the two dies' limits in force
  never sum above S. Grants with tags and resends, reports with the
  secondary's holding and claims, cuts (an extra allocator run) on either
  die, and an uncapped-draw bound for a secondary that is not capping. A
  standalone die, the reset role, behaves as release 1.0.
- Droop prediction (added after release 1.0): a fast and a slow average of
  each core's dispatch slots, a domain rise against a threshold, a
  prediction level with entry level and paced release, and a release mask
  that keeps the block's own releases from looking like load steps. The
  prediction limit reaches every dispatch pin of the domain 4 edges after
  the slot count that crosses the threshold is sampled.
- Dispatch ramp limiter with peak-current throttle, budget-guard caps, wake
  level and staggered wake from idle. A core is judged idle by its activity
  per permitted dispatch slot, so a throttled core that wants to run wakes.
- Power estimation with four shared 16x12 MACs and bilinear leakage over a
  16 by 8 voltage and temperature table, window sums and period averages.
- Allocation every control period: floor, reservation of idle leakage and of
  the power of cores outside the partitions in use, then weighted max-min
  surplus, strict priority or hard cap over partitions, then guaranteed and
  surplus parts over cores with domain caps that keep guarantees first.
- Eight PI loops with anti-windup. Holds stop only upward integration, so an
  over-budget partition always winds down. The frequency map and the
  per-core budget guard. All domain ratios are published in one cycle.
- DVFS sequencing per domain with four-phase handshakes, voltage before a
  frequency raise, a floor clock handshake beside an open voltage handshake,
  resynchronization after reset, and an active copy of the V/F table that is
  switched at enable only after every rail has been raised to it.
- Peak rail and socket current limits formed in one pipeline, at a check
  voltage that is the boot code (BOOT_VCODE) until a rail's first voltage
  acknowledge and the lower of the old and new code during a voltage
  handshake. The socket current is also projected per domain from a
  window's first records. Sustained current limit with a 64-bucket ring in
  one RAM macro, a per-bucket allowance in current never above the limit,
  converted with the limit to power at the present voltage one domain per
  cycle from reset on. Thermal warn and trip with hysteresis,
  stuck and out-of-range sensor screening, filtered PROCHOT.
- AXI4-Lite register file with requester IDs, partition firewall, shadowed
  mode registers, timebase, 48-bit energy, 128 residency and event counters
  in single-port RAM macros, and a level interrupt. The testbench simulates
  the macros with models whose read data is valid only in the cycle after a
  read. The C register header is `sw/kpc_regs.h`, checked against the
  register tables of the specification by `make test-header`.

The interface specification is `doc/interface.rst`. The design review
findings and their tests are in `doc/design_review.rst`, the formal proofs in
`doc/formal.rst`, and the layout and gate-level runs of each change in
`doc/signoff_runs.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file list `rtl/kpc.f`, lint waivers `rtl/kpc_lint.vlt` |
| `dv/tb/` | Class-based testbench: AXI master, core, PDN, regulator, clock-generator and thermal models, invariant monitor, reference mirrors, cover groups |
| `dv/ref/` | Transaction-level reference model (allocation, PI, sequencer targets) and the power-path probe |
| `dv/tests/` | Top-level tests, the test list `top_tests.txt` and the known-failure list |
| `dv/unit/` | Unit testbenches of the droop path, droop response, droop predictor (with a steady-traffic bench of the predictor and ramp limiter), estimator, allocator, sequencer, PI, current limits, thermal units and the exchange unit (two units with a peer, link and allocator model) |
| `dv/tb_reduced/` | Directed testbench of the layout top `kpc_top_pnr` (2 cores, 1 domain, 1 partition): AXI master on exact cycles, core strobes, peers that answer in the same cycle or later, a rail check and a timebase model, and its test list |
| `dv/tb2/`, `dv/tests2/` | Two-die testbench: two reduced tops on a sideband model with latency, drops and link-down episodes, the budget monitor, the split reference, the report and exchange checkers, and its tests |
| `dv/model/` | Murphi model of the exchange protocol (`make model`) |
| `dv/common/` | Testbench package of the droop response and prediction testbenches: one-domain configuration, episode count, check and error tally with the verdict |
| `dv/formal/` | SymbiYosys harnesses and the SVA property testbenches |
| `dv/coverage/` | Coverage exclusions, one reason per line |
| `dv/mutants/` | Mutant table, its draw script, runner and equivalence scripts |
| `dv/gate/` | Gate-level testbench for the synthesized netlist |
| `dv/scripts/` | Test runners, the coverage report, the header check and the NumPy and SciPy model checks |
| `doc/` | Specification, design review, formal notes, CI time, sign-off run records |
| `syn/` | Structural elaboration check, synthesis and layout configuration, constraints, timing and layout checks |
| `sw/` | C register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
eqy, gcc, ccache, Python 3 with NumPy and SciPy, Icarus Verilog for the
gate-level runs, and the OpenROAD flow with ASAP7 for synthesis and layout.
The test command is

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `kpc_top`, docutils on `doc/` |
| `make test` | The header check, 12 unit testbenches, the reference model self-test, the top-level tests of `dv/tests/top_tests.txt` (fixed seeds, random initial state, assertions on), the layout top tests of `dv/tb_reduced/tests.txt`, the two-die tests of `dv/tests2/d2d_tests.txt` and the NumPy and SciPy model checks. The simulations are built with coverage (`COVERAGE=0` builds without) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Merges the line, branch and cover-group data of the runs of `make test` (rerunning only runs whose data are stale), reports per file, per unit and in total, and fails below 90% or on a cover bin with no hit that `dv/coverage/exclusions.txt` does not list with a reason. Report in `build/coverage/report.txt` |
| `make test-reduced` | The layout top tests alone (`make tb-reduced`, built without coverage) |
| `make test-d2d` | The two-die tests alone, on the two-die testbench (`make tb2`, built without coverage). Each die is a reduced top of 8 cores in 2 domains of 4 and 2 partitions, with a control period of 40,000 cycles |
| `make formal` | SymbiYosys proofs of `doc/formal.rst`, then the same properties as SVA in Verilator |
| `make model` | The Murphi model of the exchange protocol, safety and settling runs, with rumur (not in CI) |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to its own copy of the tree, built without coverage, and run against its catching tests in table order up to the first kill |
| `make synth` | Full-size synthesis with the OpenROAD flow on ASAP7, a slow-corner timing report and cells, flops and area per unit (not in CI) |
| `make pnr` | Layout of the reduced top unit by unit, each unit synthesized on its own with the OpenROAD flow, `PNR_JOBS` units at a time on `PNR_CORES` threads each, checked for routing, router DRC and setup and hold slack at WC and BC (not in CI) |
| `make pnr-netlists` | The per-unit synthesis of `make pnr` alone, with the cells and SHA-256 of every unit netlist (not in CI) |
| `make pnr-full` | Layout of the sustained-limit unit at full size, its ring on the RAM macro, with the same configuration, constraints and checks, and the paths into and out of the macro timed at WC and BC (not in CI) |
| `make reset-timing` | The netlist of `make gate` placed by the flow with its clock tree and the synchronized reset buffered, then timed at WC and BC on placement parasitics with recovery and removal checks on: reset release at every reset pin and every path from the reset synchronizer, through the reset-gated AXI readies and valids to the ports. Fails on negative slack, a reset pin not timed from the synchronizer or a missing figure (not in CI) |
| `make gate` | The reduced top's synthesized netlist in Icarus with the ASAP7 cell models, from X through reset; fails on any unknown control output (not in CI) |
| `make gate-smoke` | The same netlist: identification and register reads over AXI and a droop step on core 0 (not in CI) |
| `make gate-throttle` | The same netlist from reset past the first period boundary: a droop step in the stretch action, the throttle action written to MODE taking over at the first period boundary, then a droop step on core 0 and its paced release in the throttle action. Fails on a wrong dispatch or stretch value or edge, an unknown control output or the cycle watchdog (not in CI) |

`.ci/run` installs ccache and the Python packages, runs the test command and
prints the wall and CPU time of each stage. Where that time goes, and how the
builds are arranged to keep it short, is in `doc/ci_time.rst`.
Tests that are known to fail are listed in `dv/tests/known_failures.txt`
(by name, or by name and seed); they still run and are reported as XFAIL.

## Measured results

Every figure below was measured by the make target named beside it, at the
reset timebase unless the test says otherwise.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Stretch after a code crosses threshold | within 3 cycles | 3 cycles worst (edge 2), all 32 cores at once included | `make test-top` (`kpc_droop_*`) |
| Dispatch limited after a crossing | within 4 cycles | 4 cycles worst (edge 3) | `make test-top` (`kpc_droop_*`) |
| Release | never skips a level, one level per hold time | no skip, no early step, hold 0 to 65535 | `make test-top` (`kpc_droop_hold_test`) |
| Release stagger at the pins | one level at a time, no step sooner than H after the core's last change, release steps of a domain at least S apart, steps of one core at most max(H + 3S, 4S) apart | 0 errors in 186,293 pin checks per seed, 1,424 to 1,484 release steps, slot given 308 to 331 times in each round-robin position, longest gap 800 against a bound of 800 (H = 100, S = 200) | `make test-top` (`ind_droop_stagger`, seeds 1 and 2) |
| Ring of a domain's stretch release at full load, stagger at its reset value against the stagger off | at most 40% | 0.250 at 20 MHz (0.68 against 2.72 mV) and 0.250 at 40 MHz (0.66 against 2.64 mV) | `make test-top` (`kpc_droop_ring`) |
| Allocation against exact water-filling | within 1% of the limit | 0.0068% of the limit worst, total never above it, leakage and unmapped reservations included | `make test-top` (`pwr_alloc_random`) |
| Allocation time | 2,000 cycles | 1,024 cycles worst | `make test-top` (`pwr_alloc_latency`) |
| Guarantee returned | within 2 control periods | 1 period, every policy | `make test-top` (`pwr_alloc_return`) |
| Guarantee returned after another tenant's sustained burst | within 2 control periods | 0 of 6 allocations short, least 8.000 W of 8 W, moving average 19.88 A against 20 A | `make test-top` (`slow_sust_tenant`) |
| Settling after a workload step | within 2% in 20 periods, overshoot under 5% | 5 periods, 0.34% (step down); 3 periods, 0.92% (step up) | `make test-top` (`pwr_loop_settle`, `pwr_loop_settle_up`) |
| Settling with 8 W of idle leakage | within 2% of 200 W | 0.28% worst excess, 0.42% with the cores on a partition not in use | `make test-top` (`pwr_idle_leak`, `pwr_idle_leak_unused`) |
| Over-budget partition under the guard | within budget, guard released within 20 periods | released after 3 periods | `make test-top` (`pwr_guard_release`) |
| PI loop against the SciPy simulation | within 1% | 0.020% of the limit worst, the same ratio set at all 40 publishes | `make test` (`pwr_pi_scipy`, `dv/scripts/pi_scipy.py`) |
| Estimation against the NumPy model | below 0.5% of full scale | 0.0037% of full scale worst, table corners included | `make test` (`pwr_est_trace`, `dv/scripts/est_numpy.py`) |
| Estimates after simultaneous strobes of all 32 cores | within 140 cycles | 136 cycles worst, no overrun at one strobe per 160 cycles | `make test-top` (`pwr_est_latency`) |
| Idle core held at wake level 2 | leaves idle | back at 15 slots after 1,715 cycles (bound 2,228), wake level 0 refused | `make test-top` (`kpc_idle_wake`) |
| Guarantee in the first allocations after reset | kept up to max(CAP_MAX, sustained limit power) | kept in all 4 allocations before the first caps and the 3 after, both seeds | `make test-top` (`ind_alloc_first_period`) |
| Estimator against a cycle model of the specification | exact | 0 mismatches in 15,846 and 15,818 records compared bit for bit, with idle flags, overwrite pulses, 381 window sums and 15 period averages per seed | `make test-top` (`ind_est_exact`) |
| Sequencer launches against the decision rules | first matching rule in every cycle | 0 mismatches in 1,091,000 and 1,122,848 domain decisions, every rule reached | `make test-top` (`ind_seq_rules`) |
| Budget guard caps and PI busy against a cycle model | exact | 0 mismatches over 100,865 cycles of 32 cores per seed | `make test-top` (`ind_pi_guard`) |
| Peak-current flags, domain currents, check voltage and sustained limit power against an independent cycle model | as the current-limit rules state | exact in every cycle, 0 mismatches over 15,800 rail evaluations in 2 seeds, 92 of them at code 0, 60 socket releases at 492 window closes and 97 closes held over the release limit | `make test-top` (`ind_lim_peak`) |
| Dispatch pins against an independent ramp, idle and wake-stagger model | as the droop and ramp rules state | exact in every cycle from reset, 0 mismatches, 311 wake grants | `make test-top` (`ind_droop_ramp`, `ind_lim_peak`) |
| Sensor screening, stuck rule, masks and PROCHOT filter against an independent model | as the thermal rules state | exact in every cycle, 0 mismatches, 130,532 screenings, 385 PROCHOT changes | `make test-top` (`ind_therm_screen`) |
| Droop event counters against an independent model | as the droop and telemetry rules state | 0 mismatches, 1,179 and 1,003 reads bit for bit, 3,166 and 3,272 events | `make test-top` (`ind_droop_count`) |
| Reset during a droop, strobes during reset, idle windows at a dispatch limit of 0 | as the reset, estimation and ramp rules state | 0 mismatches: 7 resets in droops with pins checked in every reset cycle, 1,550 and 1,726 strobes in reset ignored, 646 and 609 records of windows with a limit of 0 | `make test-top` (`ind_reset_droop`, `ind_reset_strobe`, `ind_idle_zero`) |
| Budget guard at cap 0, capping-off strobes, an allocation ending while the PI loops run | as the PI and allocation rules state | 0 mismatches over 105k to 185k cycles per test and seed | `make test-top` (`ind_guard_zero`, `ind_cap_off`, `ind_alloc_pi_busy`) |
| Buckets shorter than an allowance pass, voltage code 0 | every allowance from one close; an evaluation at code 0 clears the rail flag and never sets it | 0 mismatches, 198 closes, 2,656 evaluations at code 0, a throttled rail released at its first record at code 0 after BOOT_VCODE 0 and after PROCHOT to a floor entry of 0 | `make test-top` (`ind_lim_bucket_short`, `ind_lim_vcode0`) |
| Sustained limit budget cap | the bucket's allowance at the present voltage, never above the limit power | exact against the model every cycle | `make test-top` (`slow_sustained`) |
| Sustained cap after a 20% voltage fall in mid-bucket | grant within the allowance from the next period, moving average at or below the limit | 40 grants, worst 0.9998 of the allowance, moving average 19.98 A against 20 A | `make test-top` (`slow_sust_vfall`) |
| Rail booted at the lowest table voltage, DVFS off, load above the peak limit | throttle within one window plus 4 cycles, never over two windows running | throttle 16 cycles after the window end, 31 over-limit windows, none consecutive | `make test-top` (`slow_rail_boot`) |
| Load near the peak limit during a voltage lowering | never over the limit two windows running | throttle 160 cycles after the request, 0 consecutive | `make test-top` (`slow_rail_vlower`) |
| False socket throttles, random load on every domain, no complete window above 90% of the platform limit | at most 1% of windows | 0 of 250 and 0 of 233 windows at seed 1, 0 of 250 and 0 of 250 at seed 2 | `make test-top` (`slow_sock_false`, seeds 1 and 2) |
| Peak current, rails | never over the peak limit two windows in a row | never: 0 consecutive pairs over 32 seeds, 147 to 177 domain-windows over the limit per seed | `make test-top` (`slow_peak_current`, seeds 1 to 32) |
| Peak current, socket | never over the platform limit two windows in a row | never: 0 consecutive pairs over 32 seeds, 24 to 29 over-limit windows per seed, every one followed by a window with every dispatch at or below the throttle level | `make test-top` (`slow_peak_current`, seeds 1 to 32) |
| Socket, load steps on the domains that report last, core strobes 20 to 240 cycles after the window strobe | never over the platform limit two windows in a row when the specification's throttle-depth inequality holds | 0 consecutive pairs in 24 episodes (12 per seed), caught 96 to 120 cycles after the domain 7 strobes, the window after each episode exactly as the inequality predicts | `make test-top` (`slow_sock_late_step`, seeds 1 and 2) |
| Peak throttle | within one window plus 4 cycles | by the end of the violating window | `make test-top` (`slow_peak_current`) |
| Thermal trip to the floor ratio | within one control period (40,000 cycles) | 104 to 109 cycles | `make test-top` (`slow_thermal_trip`) |
| Stuck sensor at a load step | healthy sensor never faulted | no fault; frozen sensor faulted after 10.2 buckets | `make test-top` (`slow_stuck_step`) |
| PROCHOT during a raise, silent regulator | floor reached | 159 cycles (bound from the specification 315) | `make test-top` (`slow_floor_silent_vr`) |
| Voltage never below the V/F minimum | every cycle | 0 violations, monitor armed in every cycle including table changes between disable and enable | `make test-top` (`slow_dvfs_storm`, `slow_vf_reenable`) |
| Timebase load after back-to-back writes | at the first period strobe 28 or more cycles after cycle 2 of the last write | second write 28 cycles before the strobe loads (STATUS 0x22, new PERIOD_RECIP), 27 stays pending and loads at the next strobe, single writes alike, in both builds | `make test-top` (`ind_tb_double_write`), `make test-reduced` (`kpc_reduced_timebase_test`) |
| Peers that acknowledge in the first request cycle | no assertion, every rule of DVFS sequencing kept | 0 errors: at seed 1, 1,200 handshakes in 248,126 cycles, every one answered in the first request cycle; 2,858 first-cycle acknowledges in the sequencer bench's storm | `make test-top` (`ind_seq_fast_peer`), `make test-reduced` (`kpc_reduced_ack_test`), `make test-unit` (`dv/unit/dvfs_seq`) |
| Core mapped outside the partitions of the layout top, guard on | partition 0's loop not held by it | PRATIO(0) 0x12, 0x1C, 0x26, 0x28, 0x28, 0x28 at the six updates | `make test-reduced` (`kpc_reduced_guard_test`) |
| Foreign writes | SLVERR, no state change | every requester ID, 0 errors | `make test-top` (`kpc_reg_test`) |
| Line coverage | 90% | 99.5% (828 of 832 points), 30 points excluded with reasons, the exchange unit 99.1% | `make coverage` |
| Branch coverage | 90% | 98.6% (1,253 of 1,271), the exchange unit 98.7% | `make coverage` |
| Test plan cover bins | every bin hit or excluded with a reason | 387 of 402 hit, 21 excluded (OKAY answers that the firewall rules out, same-to-same action changes, a threshold of 0 never over and of 1023 never reached, and the three exchange interrupt causes, which a single standalone die cannot raise and the two-die tests raise), 0 holes, the prediction groups and the exchange unit testbench's groups included | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most 2) | 52 killed, 2 proved equivalent (M03 by eqy, M15 by SymbiYosys under the specification's rule that no period strobe comes while the allocator is busy), 1 waived with its reason, 0 survivors; the rows of the exchange are caught by the exchange unit testbench and the two-die tests | `make mutants` |
| Full-size synthesis at 400 MHz on ASAP7, slow corner, before placement | no negative setup slack | +579.4 ps worst setup slack, 0 of 91,092 endpoints violating (cells, flops and area in Area) | `make synth` |

`bash .ci/run` (lint, test, elab, coverage, formal and mutants, the proofs
beside the other stages) passes from a clean clone with an empty HOME and
`CI=true`. On all 8 cores of this machine it passed in 1,015 s and 5,816
CPU-seconds (test stage to 630 s, mutants to 1,015 s, the proofs 401 s
beside them). Pinned to 2 cores with `taskset -c 0,1`, with the other 6
cores idle, it passed in 2,906 s and 5,635 CPU-seconds (test stage to
1,643 s, mutants to 2,906 s, the proofs 1,030 s beside them).
`doc/ci_time.rst` gives each stage and what was changed to reach these
times.

### Formal

Results of `make formal`, details in `doc/formal.rst`. CPU times are from
runs on the shared build machine at a load of 21 to 31 (the sequencer rows
from one `make formal` with 3 tasks at a time beside other builds); under a
heavier load the same tasks took up to ten times the CPU time.

| Property | Size | Result | CPU |
| --- | --- | --- | --- |
| Sequencer ordering: voltage before a frequency raise, rail never below the active table's minimum of the locked (and requested) ratio in every cycle with table writes between disable and enable free, four-phase order | 1 domain, full V/F table | proved, k-induction at k = 1 in three tasks (handshake and state checks, then the checks against the active table and against an unchanged table, each assuming the groups proved before it) | 79 s (order 8, active 52, kept 19) |
| The same | 2 domains | proved, k-induction at k = 1 in five tasks (the table checks one domain per task) | 176 s (order2 18, active2 61 and 58, kept2 20 and 19) |
| Paced release: rise only to the target, one level per hold time at most, the release slot (one step per domain per edge with the stagger on, steps of a domain at least S apart) and a cycle model of the levels with Q and p | 1 domain of 4 cores, hold time and stagger up to 7 | proved, unbounded (PDR) | 21 s |
| Release bound: consecutive steps of one core at most max(H + 3S, 4S) apart | 1 domain of 4 cores, hold time up to 7, stagger up to 3 | proved, unbounded (PDR) | 119 s |
| Prediction level: rise only to the entry level while enabled and never at a threshold of 960 or more (out of reach of 15 slots per core), one level per hold time at most, exactly one hold time after a level change when never over since | 1 domain of 4 cores, hold time up to 7 | proved, unbounded (PDR) | 4 s |
| Prediction rules, one edge at a time: input register and pin history, mask count, both accumulator updates exact and without overflow (the masked load with its saturation), settle onto a constant input from either side without passing it and stay there, bounds, no rise after a masked update, the domain rise from whole slots, the threshold compare and the level table | 1 domain of 4 cores, any hold time, averages under legal shifts | proved, k-induction at k = 1 | 11 s (whole predictor proof 18 s, measured later on the same shared machine at a load of about 25) |
| Allocator stages: search grants within the budget and equal to the claims when they fit, core parts within partition budgets, domain budgets within their bound | 2 partitions, 2 cores, 1 domain | proved, k-induction at k = 4 | 39 s |
| Whole allocator: partition budgets plus the unmapped reservation within L, every guarantee when the floor claims fit, core budgets within partition budgets and the domain bound, cores outside every partition at 0, map unconstrained | 2 partitions by 2 cores, stages as proved contracts | proved, k-induction at k = 1 in four tasks | about 330 s (phases 54, serial 144, surplus 113, prove 18) |

### Area

Cells, flops and area per unit from `make synth` at full size (ASAP7 cells,
before placement) on the RTL of this commit, in 823 s of synthesis on 4
threads. The cells of each unit before the area work and at release 1.0,
and the synthesis of each later change, are in the sign-off run records.

| Unit | Cells | Flops | Area (um2) |
| --- | ---: | ---: | ---: |
| alloc | 79,672 | 10,407 | 10,369.5 |
| cfg | 57,929 | 8,338 | 7,263.7 |
| cur_lim | 39,591 | 3,170 | 4,968.4 |
| d2d | 16,370 | 1,315 | 2,114.8 |
| droop_fe | 25,376 | 2,304 | 3,501.5 |
| droop_pred | 20,569 | 1,472 | 2,560.2 |
| droop_resp | 15,667 | 1,218 | 1,857.0 |
| dvfs_seq | 35,965 | 1,162 | 3,728.2 |
| pi | 18,602 | 845 | 2,141.3 |
| pwr_est | 78,741 | 14,228 | 11,467.8 |
| ramp_lim | 11,011 | 976 | 1,366.2 |
| telem | 17,158 | 2,835 | 2,447.5 |
| therm | 13,905 | 1,796 | 1,769.7 |
| kpc_ram_sp (wrapper) | 4 | 0 | 2,205.4 |
| kpc_rst_sync (wrapper) | 2 | 2 | 0.8 |
| kpc_sync (wrapper) | 2 | 2 | 0.8 |
| kpc_top (glue) | 77 | 0 | 7.4 |
| **Total** | 430,641 | 50,070 | 57,770.3 |

The RAM wrapper holds three macros, the sustained ring
(`fakeram7_64x256`) and the telemetry counters (two `fakeram7_128x64` side
by side; their unused words are in Known issues). What stays large, and
why:

- The estimator's 8,192 capture flops and their one-hot read, because all 32
  cores can strobe in one cycle.
- The 32 droop front ends (25,400 cells), one 63-tap majority and ones count
  per core.
- The configuration unit's tables (4,321 flops) and its read multiplexer,
  every readable bit being one multiplexer input, and the leakage table being
  read by the estimator every cycle.
- The allocator's per-core claim, part and budget arrays (2,560 flops) and the
  four-lane core search that the 1,024-cycle allocation time needs.
- The predictor's per-core averages (1,472 flops) and the 4-input rise sums
  and compares of each domain.

### Layout

The whole top at its smallest legal size (2 cores, 1 domain, 1 partition, 1
event, `syn/kpc_top_pnr.sv`) synthesizes to 143,921 cells, far beyond the
30,000 cells that the flow routes in an hour here, so `make pnr` lays out
each of its 19 units on its own from one config and one SDC, several at a
time. The configuration unit and the current limiter are thin and are laid
out as their parts. Setup checks carry 50 ps of clock uncertainty and hold
checks 20 ps, since hold compares an edge with itself and jitter drops out.
Hold is repaired to a 5 ps margin. A combinational unit (`kpc_cfg_decode`)
is timed against a virtual clock of the same period, and the register read
path and the estimator, which take whole tables in at their ports, get dies
sized for their pins. Paths between units are timed only through each unit's
port delays, a fifth of the period on each side.

Every unit is laid out at the reduced size, because that is the size at
which the units of one top fit the flow and the machine (a detailed route
of 20,000 to 25,000 cells takes 6 to 13 GB and one to two hours here). At
that size the per-core, per-domain and per-partition arrays are narrower, so
the multiplexers and sums over them are shallower than at full size; the
full-size paths are timed by `make synth` before placement. The
sustained-limit unit is also laid out at its full size (8 domains,
`make pnr-full`), because only there is its ring larger than 4,096 bits and
placed as the `fakeram7_64x256` macro, with a 2 um halo, its own power grid
connected from M4 to M5, and its read and write paths timed at both corners.
The telemetry counter array is 4,096 bits at every size, so the reduced
layout of `kpc_telem` places both `fakeram7_128x64` macros the same way.
`syn/pnr_unit.sh` fails a layout in which a RAM macro of the netlist is not
placed and timed, and `syn/pnr_check.py` reads the result: every net
routed, no router DRC violation, and no negative setup or hold slack at WC
and BC.

Each unit is synthesized on its own. The flow elaborates the layout top
once, and each unit, with the modules below it at the size that the top
gives them, is taken out of that elaboration and mapped by the flow's
synthesis step as a top of its own. The private names that elaboration
numbers across the whole top are numbered again within the unit and the
source locations are dropped, so a unit's netlist changes only with its own
RTL, the package, the flow and the constants that the top ties to its
inputs. Two runs from scratch give byte-identical netlists. A change that
leaves a unit's logic alone can still reorder the inputs of a cell, so a
unit is laid out again whenever the SHA-256 of its netlist changes.
`make pnr-netlists` runs this synthesis alone and writes the SHA-256 of each
netlist, with its cells and synthesis time, to `pnr/netlists/summary.txt` in
the build folder. Each layout writes the SHA-256 of its netlist to its check
log.

The table gives the layout of every unit's present netlist. The last
column names the run that made it, and `doc/signoff_runs.rst` keeps each run
with the netlists it laid out and the gate-level runs. The four units of the
latest run, and the full-size unit, were laid out from the netlists of this
commit's RTL (the SHA-256 in each check log equals that of
`make pnr-netlists`). For the other 15 units `make pnr-netlists` gives the
same SHA-256 on this commit as before the latest changes, which is the
netlist that their run's record says was laid out.

| Unit | Size | Cells synthesized | Cells after layout | WC setup / hold (ps) | BC setup / hold (ps) | Result | Run |
| --- | --- | ---: | ---: | --- | --- | --- | --- |
| kpc_droop_fe | reduced | 819 | 1,105 | +989.80 / +22.94 | +1240.26 / +25.13 | pass | release 1.0 |
| kpc_droop_resp | reduced | 1,463 | 1,887 | +826.38 / +34.84 | +1373.02 / +19.55 | pass | die-to-die exchange |
| kpc_droop_pred | reduced | 1,525 | 1,804 | +891.78 / +18.36 | +1375.26 / +24.40 | pass | die-to-die exchange |
| kpc_ramp_lim | reduced | 941 | 1,172 | +861.24 / +43.16 | +1451.90 / +24.41 | pass | die-to-die exchange |
| kpc_therm | reduced | 1,603 | 2,123 | +1184.23 / +10.02 | +1592.21 / +8.33 | pass | die-to-die exchange |
| kpc_dvfs_seq | reduced | 6,660 | 7,809 | +337.60 / +25.08 | +1058.37 / +18.27 | pass | die-to-die exchange |
| kpc_cur_lim_sock | reduced | 2,847 | 3,337 | +495.78 / +21.32 | +1262.98 / +7.95 | pass | release 1.0 |
| kpc_cur_lim_rail | reduced | 8,208 | 8,706 | +789.51 / +51.77 | +1172.93 / +17.98 | pass | release 1.0 |
| kpc_cur_lim_sust | reduced | 20,122 | 20,923 | +376.95 / +25.48 | +1228.94 / +12.11 | pass | index and restart faults |
| kpc_cur_lim_sust | full, ring macro | 18,676 | 21,774 and the macro | +439.30 / +41.38 | +1246.86 / +8.82 | pass | index and restart faults |
| kpc_pi | reduced | 5,990 | 6,553 | +412.96 / +30.58 | +1245.16 / +18.48 | pass | index and restart faults |
| kpc_alloc | reduced | 19,682 | 23,914 | +452.44 / +29.04 | +1262.88 / +2.47 | pass | index and restart faults |
| kpc_pwr_est | reduced | 25,276 | 29,950 | +790.64 / +36.33 | +1590.73 / +7.02 | pass | die-to-die exchange |
| kpc_telem | reduced | 3,142 | 4,248 and 2 macros | +1132.09 / +18.50 | +1578.74 / +4.67 | pass | die-to-die exchange |
| kpc_d2d | reduced | 16,470 | 18,329 | +93.87 / +29.18 | +915.57 / +5.73 | pass | die-to-die exchange |
| kpc_cfg_axi | reduced | 536 | 976 | +1120.32 / +24.24 | +1275.60 / +18.32 | pass | release 1.0 |
| kpc_cfg_decode | reduced | 147 | 219 | +1016.31 / +120.50 | +1252.95 / +72.92 | pass | die-to-die exchange |
| kpc_cfg_regs | reduced | 6,570 | 9,208 | +611.62 / +27.03 | +1082.08 / +20.56 | pass | index and restart faults |
| kpc_cfg_tables | reduced | 17,824 | 23,498 | +534.44 / +24.31 | +960.74 / +25.79 | pass | die-to-die exchange |
| kpc_cfg_read | reduced | 2,464 | 4,168 | +500.89 / +45.72 | +1021.54 / +27.05 | pass | die-to-die exchange |

In the full-size layout of the sustained-limit unit the worst paths of the
macro are +1068.85 ps of setup from its read port and +96.22 ps of hold into
it at WC, and +1696.96 ps and +8.82 ps at BC. In the telemetry unit they are
+1452.92 ps and +100.49 ps at WC, and +1699.47 ps and +4.67 ps at BC, over
both macros.

`make reset-timing` places the reduced top's synthesized netlist whole
(162,942 cells after the clock tree), with the synchronized reset buffered
by the flow and the clock tree built, and times it on placement parasitics
at WC and BC with recovery and removal checks on. Its 11,835 reset pins sit
behind a tree 11 deep (314 buffers and 2 inverters), with arrivals of 806
to 2,031 ps at WC. It passes: recovery +985.45 / +1718.34 ps, removal
+141.41 / +73.50 ps, setup and hold of the 75 flops fed from the
synchronizer +1305.43 / +757.00 ps at WC and +1858.43 / +403.62 ps at BC,
and the five AXI response bits that it reaches +691.00 ps of setup and
+665.31 ps of hold at worst, in 29 minutes and 2.3 GB.

The reduced top's synthesized netlist of this commit passes `make gate`
(0 cycles with an unknown control output in the 200 after a reset from X),
`make gate-smoke` (identification and register reads, stretch level 3
within 3 edges of the droop code, 0 unknown outputs in 546 cycles) and
`make gate-throttle` (the level 0 limit of 14 at edge 40,004, dispatch 3
and 11 within 4 edges, core 1 to 14 at edge 67 and core 0 to 7, 11 and 14
at edges 131, 195 and 259, 0 cycles with an unknown control output in
40,522), in 28 s, 49 s and 3,035 s of simulation. The exchange unit is
standalone in these runs, as at reset.

## Release status

Release 1.0 is commit 165ec11 ("Give the layouts of the last four units and
state release 1.0"), whose RTL and tests are those of b3f4726. Every feature
of the requirements is built in it, no known data corruption or hang is
open, and these checks pass on it. The commits after it add droop
prediction, the release stagger and the die-to-die budget exchange, each
closed with its own layouts, gate-level runs and synthesis (sign-off run
records). The figures in the table below are those of the release.

| Check | Figure | Target |
| --- | --- | --- |
| Full-size synthesis at 400 MHz | +464.2 ps worst setup slack, 0 of 86,722 endpoints violating, 401,956 cells | `make synth` |
| Layout of the reduced top's units | 17 of 17 units pass from the release's netlists, worst WC setup +356.82 ps (`kpc_pi`), worst hold +3.43 ps (`kpc_alloc`, BC) | `make pnr` |
| Layout of the sustained-limit unit at full size, ring on the RAM macro | pass, +348.40 / +20.78 ps at WC (RTL unchanged since the run) | `make pnr-full` |
| Gate level from X, smoke, throttle action | pass, pass, pass (68 s, 83 s and 5,112 s of simulation) | `make gate`, `make gate-smoke`, `make gate-throttle` |
| Lint, tests, elaboration, coverage, proofs, mutants | pass from a clean clone: 139 top-level tests, 8 unit testbenches, every proof, 30 mutant rows | `bash .ci/run` |

## Added after release 1.0

Droop prediction is the first feature after the release. The predictor
(`kpc_droop_pred`, Droop prediction in the specification), the slot field of
the core inputs, the prediction registers, the prediction limit in the slow
target of the ramp limiter and the prediction counters of the telemetry are
in the RTL and in every CI stage. The figures below are measured at the
settings that the specification fixes (the reset values, droop action
stretch).

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Prediction limit at every dispatch pin of the domain | within 5 cycles of the sampling edge | 4 edges in every measured entry (24 to 92 entries per run) | `make test-top` (`ind_pred_latency` and the other `ind_pred_` tests) |
| Dispatch pins against an independent cycle model of the predictor and the ramp limiter | exact in every cycle | 0 mismatches in 10 tests at seed 1 of the test list (seeds 2 and 3 also pass when run by hand), with the prediction limit beside peak throttles and guard caps, enables at boundaries, register writes in mid-episode, thresholds 0 and 1023, shift extremes and a reset in mid-episode | `make test-top` (`ind_pred_*`) |
| Mask at an upward ratio lock | a step in the mask is not predicted, one after it is | over seeds 1 to 3 (seed 1 in the test list): 0 of 48 steps within 12 cycles of an upward lock predicted, 24 of 24 at the end of the mask and 37 of 37 after a downward lock | `make test-top` (`ind_pred_ratio`) |
| Prediction event and level-cycle counters | as the telemetry rules state | about 200 reads per seed equal to the model, at the cycles where the window update switches from old to new values | `make test-top` (`ind_pred_count`) |
| Droop depth of an all-core step from 3 to 15 slots over 16 cycles, current 4 cycles behind, below the level settled at full load | at most 70% of the depth with prediction off | seeds 1 to 4: 0.302 to 0.311 at 20 MHz (1.33 against 4.29 to 4.42 mV), 0.500 to 0.509 at 40 MHz (1.32 against 2.59 to 2.64 mV); with the static drop included 0.897 to 0.901 and 0.953 to 0.955 | `make test-top` (`pred_target_step_20`, `pred_target_step_40`, seeds 1 to 4) |
| Slots lost to prediction in the 2,000 cycles after that step | at most 10% | 6.82% to 6.83% over seeds 1 to 4 at both resonances | `make test-top` (`pred_target_step_20`, `pred_target_step_40`, seeds 1 to 4) |
| The same step with the level 1 entry of the detectors 1 mV below the level settled at full load, so that the droop path acts with and without prediction | depth at most 70%, lost slots at most 10%, pins free and the plant settled at the end | seeds 1 to 4: at 20 MHz 0.302 to 0.311 (1.33 against 4.29 to 4.42 mV), at 40 MHz 0.500 to 0.509 (1.32 against 2.59 to 2.64 mV), 6.90% to 6.91% lost, pins free and settled in every run (design review R-38 and R-39) | `make test-top` (`pred_target_step_droop_20`, `pred_target_step_droop_40`, seeds 1 to 4) |
| Slots lost in steady traffic, every slot used with probability 1/2, 10^6 cycles | at most 1% | 0.0196%, 736 triggers per 10^6 cycles over 8 domains, measured on a unit bench of the predictor and the ramp limiter | `make test-unit` (`pred_traffic`) |
| Release of a prediction, and of a droop in stretch, throttle and both, under constant full demand | level 0, stays there, no new trigger | prediction released to 15 after 622 cycles, one slot per ramp interval; droop releases after 771, 772 and 772 cycles with the release stagger at its reset value, and 0 prediction events | `make test-top` (`pred_target_release`) |
| Load step under a peak throttle, and beside a stretch release of another core | predicted like any other | limit at the pins in the same cycle as on a free twin domain | `make test-top` (`pred_target_capped`, `pred_target_beside`) |
| Predictor outputs against the unit bench's model | exact in every cycle | 0 errors in 5.3 to 6.4 million checks per seed, seeds 1, 7 and 42 | `make test-unit` (`droop_pred`) |
| Prediction level: rise only to the entry level, one level per hold time | proved | unbounded (PDR), 1 domain of 4 cores | `make formal` |
| Prediction rules: mask count, exact averages that settle onto a constant input, domain rise, threshold compare and level table | proved | unbounded (k-induction at k = 1), 1 domain of 4 cores | `make formal` |
| Mutants of the predictor | killed | M34 to M36 killed by the predictor unit bench | `make mutants` |

### Prediction cover points

The prediction cover groups sit in the test plan's cover collector
(`dv/tb/kpc_cover.svh`) beside the others and are checked by `make coverage`
in the same way. The mask starts and the refused shift writes are sampled
from the pins and the AXI accesses in every test. The groups of the
prediction level are sampled from the predictor's cycle model, and the
droop beside it from the droop model, in the tests that instantiate them
(the `ind_pred_` tests). The `pred_target_` tests have neither model, so they
reach only the groups taken from the pins.

| Cover group | Bins |
| --- | --- |
| `cg_pred_entry` | Entry from level 0 at entry level 1, 2 and 3, crossed with the droop action (stretch, throttle, both), and whether the entry lowered the domain's dispatch pins or found them at the limit already |
| `cg_pred_level` | Every level 1 to 3 reached by an entry, a raise or a release step, crossed with the droop action |
| `cg_pred_raise` | A held level raised by a higher entry level, from 1 to 2, 1 to 3 and 2 to 3 |
| `cg_pred_release` | Release steps from levels 3, 2 and 1 (the last one to level 0) crossed with RAMP_INTERVAL 0 or above, PRED.HOLD 0, 1 and above, and a release while enabled, disabled or with PRED.ENTRY at 0 |
| `cg_pred_enable` | MODE.PRED_EN coming in force at a boundary, enabled with every domain under its threshold or with one over it, and disabled with no level held, with a level held and with a held domain still over its threshold |
| `cg_pred_beside` | A prediction level and a droop on the same domain, in each droop action, with the droop coming into a held prediction or the prediction into a held droop |
| `cg_pred_thr` | Each rise episode (rise above 0 until it falls back) by threshold (0, 78, other, 1023) crossed with its peak (1 to 4, 5 to 29, 30 to 60 slots) and with whether it passed the threshold |
| `cg_pred_shift` | The shifts in force at an entry, FAST 0, 1 to 3 and 4, SLOW 1, 2 to 7 and 8 |
| `cg_pred_refused` | PRED_SHIFT writes refused with SLVERR by each rule (FAST above 4, SLOW 0, SLOW above 8, SLOW not above FAST), with both bytes, FAST alone or SLOW alone written |
| `cg_pred_mask` | Mask starts by a dispatch rise of a core that used every slot, a stretch fall, both in one cycle and a locked ratio rise, at PRED_MASK 0 and above 0 |
| `cg_pred_corner` | Over the threshold in the cycle the hold count expires, a mask start while masked, over with the entry below the held level, PRED_DISP written while a level is held, and a dispatch rise of a core that ran below its limit (no start) |

Two bins are excluded because no rise can reach them: a rise episode at
threshold 0 that stays at or below it, and one at threshold 1023 that passes
it (the rise of 4 cores is at most 60 slots, 960 in 1/16 slot). A dispatch
rise and a stretch fall in one cycle come only from a droop limit of 0,
because a stretched core of the testbench's core model uses fewer slots than
its limit, so `ind_pred_enable` programs level 3 of DROOP_DISP to 0 and a
droop hold time of 1.

The telemetry counter array is on two single-port macros with no write
mask, simulated from macro models (Telemetry and interrupts in the
specification). The mutant table has the predictor's three rows, M34 to
M36. The layouts, synthesis and gate-level runs that closed the feature are
in the sign-off run records.

### Release stagger

The droop release of a domain is staggered (Droop response, Release stagger
in the specification). When every core of a domain takes its release step
in the same cycle, the step from level 1 to 0 at full load rings the rail
past the new level, and a domain whose level 1 entry sits near its
full-load level enters level 1 again and never settles (design review
R-38). A domain takes at most one release step per RELEASE_STAGGER
cycles (reset 64, 0 for none). Cores whose holds have expired take the slot
in round-robin order, a waiting core keeps its level and its hold count, and
a rise is taken at once. The steps of one core are at most max(H + 3S, 4S)
apart. The figures are in Measured results (`ind_droop_stagger`,
`kpc_droop_ring`) and in the prediction table above
(`pred_target_step_droop_20` and `_40`).

The droop response unit testbench and the droop path testbench model the
slot, and the paced-release proof has the slot and the bound (see Formal).
The cover groups `cg_release` (a step at the pins in each round-robin
position, stagger on and off) and `cg_release_wait` (a core waiting, by
level and by the number of cores waiting) are in the test plan, and the
mutant table has four rows on the changed lines, M37 to M40. The layouts,
synthesis and gate-level runs that closed the change are in the sign-off
run records.

### Die-to-die budget exchange

Two dies in one socket share the primary's socket limit S (Die-to-die budget
exchange in the specification). The new unit `kpc_d2d` sits between the
sideband port and `kpc_alloc`. The primary splits S from the two dies'
claims, keeps a reservation R that covers every grant the secondary may still
take, and allocates from S - R. It sends grants with 2-bit tags, one
outstanding, resent every D2D_RESEND_INTERVAL cycles. The secondary takes
every grant, reports its holding, the tag of its latest grant and its claims,
and takes a grant below its limit in force at once by a cut, an extra
allocator run on the claims of its last boundary. The primary also cuts when
R rises above the R its newest allocation read, so that a secondary that
disables its capping or resets is reserved within a few thousand cycles and
not at the next boundary. The protocol was model-checked in Murphi before the
RTL was written (`make model`, `doc/model.rst`), and its 11 counterexamples
are directed cases of the unit testbench. The reset role is standalone, and a
standalone die passes every earlier test unchanged.

The two-die testbench runs two reduced tops (8 cores in 2 domains of 4, 2
partitions, a control period of 40,000 cycles) on a sideband model with a
latency of 2 to 39 cycles, 10% drops and link-down episodes that flush the
messages in flight. A monitor checks the sum of the two dies' limits in force
and of their published budgets against S in every cycle, the split reference
checks every grant against the claims of the report it was computed from, a
model of R checks the primary's die limit in every cycle, and a report
checker checks the tag, holding and claims of every report.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Sum of both dies' limits in force and published budgets, secondary with capping off at its uncapped-draw bound | never above S while both dies have capped since their last reset, except within 2 control periods after a fall of S and 1 after the secondary's capping is disabled | 0 cycles above S outside the windows over 26 tests (600,000 to 680,000 checked cycles per random seed, message loss, link-downs and a reset of either die alone in mid-traffic included). Inside the windows: 0.81 periods after a fall of S during a cut, and 386 to 1,375 cycles (0.010 to 0.034 periods) after a disable at five points of the primary's period (design review R-44) | `make test-d2d` (`d2d_random_test` seeds 1 to 3, `d2d_reset_*_test` seeds 1 to 3, `d2d_fall_cut_test`, `d2d_cap_secondary_test`) |
| Each grant against the reference split of the claims it was computed from | within 1% of S | 0.000% of S worst (weights 1/1, 1/0, 0/1, 0/0 and 3/1, guarantees above S included) | `make test-d2d` (every test, `d2d_weight_test`) |
| Both limits after a demand step on either die | at the reference split within 4 control periods | 1.010 periods worst | `make test-d2d` (`d2d_step_test`, `d2d_random_test`) |
| A partition returning to its guarantee, either die | within 2 control periods | 1.009 periods on each die | `make test-d2d` (`d2d_return_test`) |
| After link-up or re-enable | first report within 1 control period, converged within 4 | 0.749 and 2.009 periods worst | `make test-d2d` (`d2d_linkup_test`, `d2d_cap_secondary_test`) |
| Messages in steady state | at most one grant and two reports per control period, resends aside | 0 grants and 1 report per period | `make test-d2d` (`d2d_random_test`, `d2d_step_test`) |
| Guarantees summing exactly to S, and above S | every guarantee; a common fraction | 4 of 4 partitions at exactly their guarantee; limits 58.334 and 41.666 W against the common-fraction split, oversubscription status and interrupt set | `make test-d2d` (`d2d_guar_exact_test`, `d2d_guar_over_test`) |
| Silent peer, link lost, exchange counters | as the telemetry rules state | silent-peer cause at the D2D_SILENT_COUNT-th resend and not before, link lost on both dies, 32 of 32 counter reads exact | `make test-d2d` (`d2d_irq_test`) |
| Foreign writes to every exchange register from every requester ID, role write with capping on | SLVERR, no change | 390 of 390 refused, 0 words changed; role write refused | `make test-d2d` (`d2d_foreign_test`, `d2d_role_write_test`) |
| Exchange unit against the unit testbench's model | 0 errors | 0 errors at seeds 1 to 12, 52 to 62 million checks per seed, every cover bin of the exchange cover groups hit | `make test-unit` (`d2d`) |
| Split: G at most S, guarantees when they fit, common fraction, weighted max-min, the rest by the weights | proved | unbounded (k-induction, k = 18 and 19), width 4 and 5 | `make formal` |
| Primary: limit plus R at most S, R at least every unacknowledged grant, one grant outstanding, no grant or split without peer claims, tag window, primary cut | proved | unbounded (k-induction, k = 12), full width | `make formal` |

Each of the review findings DR-19 to DR-22 has a test that fails on the
plan's original rule, shown on a copy (`dv/mutants/review.tsv`, see the
design review). The mutant table has rows drawn from the lines that the
exchange changed: 4 on the allocator (M41 to M44), 4 on the configuration
unit (M45 to M48), 2 on telemetry (M49, M50) and 8 on the exchange unit
(M51, M54 to M60). The layouts, synthesis and gate-level runs that closed
the feature are in the sign-off run records.

## Known issues

The list below is kept with the tests. Each line is a missing feature, a
missed target or a weakness found by a test, a probe or reasoning.

- The secondary side of the exchange and the wrapper have no formal proof.
  The split and the primary are proved; the secondary is checked by its
  assertions, the unit testbench and the two-die testbench.
- Laid out alone at the reduced size, the exchange unit has the smallest WC
  setup margin of any unit (Layout), on the path from the secondary's run
  record through the holding to the status output, timed against the port
  delay of a fifth of the period. Its worst register-to-register path,
  +367.90 ps, is the split's one-stage product of two 24-bit values.
- The exchange unit testbench accepts a grant within 1% of S of a split of
  any input set it saw in the 300 cycles before the decision, because which
  split result is current is not visible at the pins. Its worst was 0.93%
  of S. The two-die testbench matches each grant to the report it was
  computed from (its figure is in the table above). It also bounds the
  window after a capping disable in random traffic only by one period plus
  2,500 cycles, and checks the tighter bound of the specification only in
  its directed case.
- No test decides whether a report sent in the very cycle in which the
  secondary's capping turns off carries the uncapped-draw bound; a planted
  fault on that one-cycle edge passed every test. The specification does not
  give the cycle in which R takes D2D_PEER_RESERVE at role activation (the
  checkers skip that cycle, in which capping is always off).
- Most two-die tests run at one seed (the random test and the reset tests at
  three), no two-die test writes the timebase registers, and the grants-sent
  and resend counters are checked as exact only in `d2d_irq_test` (a lower
  bound in the random test, where a grant can be counted without a
  transfer). The Murphi model leaves out what `doc/model.rst` lists.

- Several prediction cover bins are hit in one test only and only once or
  twice: every entry and level in the throttle action, the quiet disable and
  the collision of a dispatch rise with a stretch fall (`ind_pred_enable`),
  and the raise from level 1 to 3 (`ind_pred_writes`). A change of those
  tests' stimulus can leave the bins without a hit.
- The droop depth target of prediction is met on the depth below the level
  at which the rail settles at full load. The total drop from the level
  before the step, which includes the static drop of the plant (25.6 mV at
  full load), is barely smaller than without prediction (ratios in the
  prediction table), because no predictor changes the static drop.
- In `pred_target_step_20` and `pred_target_step_40` the droop path never
  acts, because the detectors are calibrated so that full load alone is no
  droop. The seed draws the stimulus, which both runs replay: 256 cycles of
  traffic in which each core uses 2 or 3 slots, or 3 or 4, at random in every
  cycle, then 0 to 63 cycles at 3 slots, a delay of 0 to 15 cycles for each
  domain's step and the start within the strobe window. Over seeds 1 to 4 the
  depth without prediction moves, but the depth with prediction and the slots
  lost are the same on every seed (prediction table). The deepest point with
  prediction is at its last ramp step (14 to 15), about 630 cycles after the
  step, which every core of a domain takes in the same cycle and which does
  not depend on the state before the step.
- The detector model of the testbench makes only bubbles that the
  three-tap majority removes, two taps or more from the edge of the
  thermometer code. A bubble next to the edge, which moves the count by one
  after the majority, is not modelled. With the level 1 entry within one
  count (2.5 mV) of the full-load level, such a bubble alone would start a
  droop in `pred_target_step_droop_20` and `_40` (design review R-39).
- The release stagger slows the release of a domain whose four cores all
  wait: by the release rule 12 steps from level 3 take 768 cycles at the
  reset values, against 192 with RELEASE_STAGGER 0 (`pred_target_release`
  in the prediction table measures the release at the reset values).
- The stagger bound max(H + 3S, 4S) is proved for a stagger up to 3 only.
  With a stagger up to 7 the proof task did not finish within its 900 s
  limit. Simulation checks it at any value (`ind_droop_stagger`,
  `dv/unit/droop_resp`, the assertion in the RTL).
- Steady traffic with no load step triggers prediction at the reset
  settings, at a small cost in slots (`pred_traffic` in the prediction
  table).
- A droop release in throttle and both actions raises the dispatch limit of
  one core of a domain per stagger interval (4, 8, 12, 15 at the hold-time
  pace). `kpc_droop_ring` measures the ring of stretch releases only, so the
  ringing of those throttle steps is not measured by any target.
- The predictor proof checks the averages only under legal shifts, and the
  unit relies on the register block to refuse illegal ones. The settling of
  an average onto a constant input is proved as a step towards the input in
  every cycle that never passes it, with no bound on the number of cycles.
  The rules proof reads the unit's registers by name.
- The socket guarantee holds by construction for every window after the
  first of an episode. The window after a first window stays below the
  platform limit only when the throttle is deep enough for the inequality in
  Current limits, Windows over the limit. `slow_sock_late_step` shows both
  sides: with the inequality met, no pair of windows over the limit in 24
  episodes; with a shallower throttle that breaks it (peak-throttle level 8),
  the window after the first one was over the limit in every episode, at
  4,148 to 4,346 against 4,000, as the inequality predicts. Records of one
  core window that straddle a window strobe are outside the argument and
  are not tested.
- A set of the socket flag in the cycle of a window close, which wins over
  the release, is reached only by the current-limit unit testbench. No
  top-level test has a record in that cycle. Window strobes fewer than 4
  cycles apart are covered by assertions but driven by no test.
- With HEADROOM and GUARD_MARGIN both 0, a probe with two equally loaded
  cores in a full partition saw the guarded core held at about 1.3 W
  against 2.7 W for its neighbour for 30 periods, because its claim is its
  own average and the guard dithers one cap step around it. With a margin
  of 0.25 W the split reached 2.000 W each. This follows the claim rule as
  specified and is not checked by any test.
- `slow_hang_leak_fault` was written from the thermal rules by a reviewer
  who had read the RTL, so it is not an independent test.
- The design is about four times the architecture's estimate of 100,000
  cells (Kaimai-PCC architecture, Memories and budgets). Area gives the
  cells per unit and what stays large; the sign-off run records give the
  area work and the cells that the review fixes added back.
- The telemetry counters use two `fakeram7_128x64` macros, 32 of 128 words
  each, so three quarters of their 16,384 bits are unused. The platform has
  no 32-word macro of 128 bits, and one 64-bit macro would need a counter
  update that handles two counters a word.
- The mutant table has 55 rows in use. Five rows left it, each kept in the
  table as a comment with its reason: M10 because it does not build (a
  plain 0 is not assignable to the enumerated ring state), M11 because its
  line is gone (the sustained limit's allowance engine no longer converts to
  power), M13 because its line is gone (the thermal stuck rule also clears
  its state when it is turned off), and M52 and M53 because their lines are
  gone (the cut start conditions of the exchange's secondary moved to
  `kpc_d2d_cut`, shared by both roles).
- The CI times in Measured results are measured on this machine only, one
  run pinned to 2 of its cores and one on all 8, not on a 2-core machine.
  The 8-core run shared the machine with a gate-level simulation.
- Mutant M21 is waived (reason in `dv/mutants/waivers.txt`). It is
  equivalent in Verilator only, because Verilator maps an out-of-range write
  onto element 0. M15 is proved equivalent at 4 partitions by 4 cores, where
  a core-stage sweep takes one beat. Its invariants do not hold for the
  two-beat sweeps of 8 or more cores, and the proof was not run at that size.
- Verilator 5.052 does not count the line points of if-chain arms that return
  from a function, so the firewall and clamp functions show a few missed line
  points, and saturation, negative-difference and age-saturation branches of
  the allocator, current limiter, PI, sequencer and telemetry are not reached
  by any test.
- `make gate-throttle` takes long (its time is in Layout), because a new droop
  action takes effect only at the first period boundary, 40,000 cycles after
  reset, and the timebase registers are shadowed as well, so the first period
  cannot be made shorter. The both action, an action change during a droop and
  more than one domain are not exercised at gate level.
- The synchronized reset's distribution is timed on the placed reduced top
  only (`make reset-timing`), with parasitics estimated from placement, no
  derating and a reset tree that the flow buffers like any high-fanout net (a
  repeater chain, not a balanced tree; its depth is in Layout). The full size,
  about 40,000 flops with an asynchronous reset in the Yosys elaboration, is
  neither built nor timed, and neither is the minimum reset pulse width.
  `make synth` times data pins only, before placement, and `make pnr` times
  each unit's `rst_ni` as an input port. Hold is not checked before clock
  tree synthesis in `make synth`.
- The whole-design section of the `make reset-timing` report, which its
  verdict does not read, shows -25.68 ps of WC setup on the placed reduced
  top, from the input `plat_pwr_limit_i[18]` to the exchange unit's
  `grant_valid_o`. With the clock propagated the flow inserted 11,732 hold
  buffers on input-port paths, whose port delays assume an ideal clock.
  The unit layouts, which time these paths through their own port delays,
  pass. The path is not fixed.
- The configuration struct is checked only by simulation assertions. The
  sizes that are built and tested are the full size, the layout top (2
  cores, 1 domain, 1 partition) and the two-die testbench's die (8 cores, 2
  domains of 4, 2 partitions). A review of other sizes found that
  CoresPerDomain 3 finds a core's domain by a shift, so the allocator's
  domain stage reads past its core arrays and the rail check takes a wrong
  domain (assertion `a_slots` only), that NumDomains 3, 5 or 7 has no ring
  macro shape (an elaboration error), that 1 core does not build, and that
  4 or more cores not a multiple of 4 leave the last cores out of the
  allocator's level search (assertion `a_lanes_divide` only).
- The RAM, synchronizer and reset synchronizer wrappers carry no
  assertions. The rule that macro read data is valid only in the cycle
  after a read is checked by the testbench's macro models alone.
- slang with `-Werror` on the layout top (one domain) reports four shift
  counts at or above the operand width in `kpc_alloc_dom`. The result of
  those shifts is 0, the only domain, as intended, and `make lint` at full
  size is clean.
- After a reset each domain waits until the regulator and clock acknowledges
  have been low for HS_TIMEOUT cycles before its first handshake, so a peer
  that completes a request cut by the reset is not taken for the new one. A
  peer that completes such a request later than that can still be mistaken
  for the resynchronization acknowledge. The specification requires peers to
  abandon a request whose req falls first.
- The unit testbenches of the current limiter, thermal unit, PI loops,
  sequencer, droop path and estimator were written with their models by the
  designers of those units. The `ind_` top-level tests check the estimator,
  the PI loops with the budget guard, the sequencer's decision rules, the
  droop path and its event counters, resets during droops and strobes, the
  ramp limiter, the thermal unit and the current limits against independent
  cycle models. Not checked independently: the wrap of a droop event counter
  at 2^32, the domain thermal and peak-throttle residency counters, and any
  timebase other than the reset one in the droop counter check. A guard cap
  of 0 never leaves the PI unit (its lowest cap is 1), so a cap of 0 is
  checked only at the ramp limiter's input, by a force in the testbench.
- `ind_seq_rules` at seed 1 depends on the order in which the random initial
  values are drawn: a testbench built with its loops rolled draws them in
  another order, and then no handshake reaches the timeout in that run.
- The current-limit unit testbench repeats the set-up of its directed cases
  instead of sharing one helper.
