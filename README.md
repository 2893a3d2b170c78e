# Kaimai-PCC

Kaimai-PCC is a droop-response and power-capping controller for a 32-core
server compute die, written in SystemVerilog. It has 32 per-core droop
channels that answer within three cycles, 8 voltage and frequency domains of
4 cores, 8 isolated power partitions with weighted max-min budget sharing,
and 16-event activity power estimation per core every microsecond, all on one
400 MHz clock. The block ends at digital interfaces: the droop detectors,
regulator controllers, clock generators, temperature sensors and cores are
testbench models.

```
 droop codes ─► kpc_droop_fe x32 ─► kpc_droop_resp ─► stretch level ──────────────────► cores
                     ▲                     │ droop limit, domain stretch flags
                     │ ratio, transition   ▼
 event deltas ─► kpc_pwr_est ─► estimates ─┬─► kpc_ramp_lim ─► dispatch limit ────────► cores
                   ▲   │ V, T              │      ▲ peak throttle, guard caps, idle
                   │   │                   ▼      │
 sensors, PROCHOT ─► kpc_therm         kpc_cur_lim ┘ domain budget caps
                   │                       │
                   ▼                       ▼
                kpc_dvfs_seq ◄── kpc_pi ◄── kpc_alloc ◄── period averages, registers
                   │ regulator req/ack, clock req/lock
 AXI4-Lite ─► kpc_cfg (registers, firewall, shadows, timebase) ─► kpc_telem ─► irq
```

## Features

- Droop path: bubble correction, per-frequency baseline and three levels with
  hysteresis per core, a 4-level stretch FSM with paced release and
  propagation inside the domain, stretch at edge 2 and the dispatch limit at
  edge 3 after the code is sampled. Droop action (stretch, throttle or both)
  switches at a period boundary with the union of both actions during a droop.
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
- Peak rail and socket current limits formed in one pipeline, sustained
  current limit with a 64-bucket ring in one RAM macro and a per-bucket
  allowance never above the limit, thermal warn and trip with hysteresis,
  stuck and out-of-range sensor screening, filtered PROCHOT.
- AXI4-Lite register file with requester IDs, partition firewall, shadowed
  mode registers, timebase, 48-bit energy, residency counters and a level
  interrupt. The C register header is `sw/kpc_regs.h`, checked against the
  register tables of the specification by `make test-header`.

The interface specification is `doc/interface.rst`. The design review
findings and their tests are in `doc/design_review.rst`, the formal proofs in
`doc/formal.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file list `rtl/kpc.f`, lint waivers `rtl/kpc_lint.vlt` |
| `dv/tb/` | Class-based testbench: AXI master, core, PDN, regulator, clock-generator and thermal models, invariant monitor, reference mirrors, cover groups |
| `dv/ref/` | Transaction-level reference model (allocation, PI, sequencer targets) and the power-path probe |
| `dv/tests/` | Top-level tests, the test list `top_tests.txt` and the known-failure list |
| `dv/unit/` | Unit testbenches of the droop path, droop response, estimator, allocator, sequencer, PI, current limits and thermal units |
| `dv/formal/` | SymbiYosys harnesses and the SVA property testbenches |
| `dv/coverage/` | Coverage exclusions, one reason per line |
| `dv/mutants/` | Mutant table, its draw script, runner and equivalence scripts |
| `dv/gate/` | Gate-level testbench for the synthesized netlist |
| `dv/scripts/` | Test runners, the coverage report, the header check and the NumPy and SciPy model checks |
| `doc/` | Specification, design review, formal notes |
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
| `make test` | The header check, 8 unit testbenches, the reference model self-test, the top-level tests of `dv/tests/top_tests.txt` (fixed seeds, random initial state, assertions on) and the NumPy and SciPy model checks. The simulations are built with coverage (`COVERAGE=0` builds without) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Merges the line, branch and cover-group data of the runs of `make test` (rerunning only runs whose data are stale), reports per file, per unit and in total, and fails below 90% or on a cover bin with no hit that `dv/coverage/exclusions.txt` does not list with a reason. Report in `build/coverage/report.txt` |
| `make formal` | SymbiYosys proofs of `doc/formal.rst`, then the same properties as SVA in Verilator |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to its own copy of the tree and run against its catching test |
| `make synth` | Full-size synthesis with the OpenROAD flow on ASAP7, a slow-corner timing report and cells, flops and area per unit (not in CI) |
| `make pnr` | Layout of the reduced top unit by unit with the OpenROAD flow, checked for routing, router DRC and setup and hold slack at WC and BC (not in CI) |
| `make gate` | The reduced top's synthesized netlist in Icarus with the ASAP7 cell models, from X through reset; fails on any unknown control output (not in CI) |
| `make gate-smoke` | The same netlist: identification and register reads over AXI and a droop step on core 0 (not in CI) |

`.ci/run` installs ccache and the Python packages and runs the test command.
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
| Allocation against exact water-filling | within 1% of the limit | 0.0068% of the limit worst, total never above it, leakage and unmapped reservations included | `make test-top` (`pwr_alloc_random`) |
| Allocation time | 2,000 cycles | 1,024 cycles worst | `make test-top` (`pwr_alloc_latency`) |
| Guarantee returned | within 2 control periods | 1 period, every policy | `make test-top` (`pwr_alloc_return`) |
| Guarantee returned after another tenant's sustained burst | within 2 control periods | 0 of 6 allocations short, least 8.000 W of 8 W, moving average 19.88 A against 20 A | `make test-top` (`slow_sust_tenant`) |
| Settling after a workload step | within 2% in 20 periods, overshoot under 5% | 5 periods, 1.02% (step down); 3 periods, 0.99% (step up) | `make test-top` (`pwr_loop_settle`, `pwr_loop_settle_up`) |
| Settling with 8 W of idle leakage | within 2% of 200 W | 0.28% worst excess, 0.42% with the cores on a partition not in use | `make test-top` (`pwr_idle_leak`, `pwr_idle_leak_unused`) |
| Over-budget partition under the guard | within budget, guard released within 20 periods | released after 3 periods | `make test-top` (`pwr_guard_release`) |
| PI loop against the SciPy simulation | within 1% | @PI_SCIPY@ of the limit worst | `make test` (`pwr_pi_scipy`, `dv/scripts/pi_scipy.py`) |
| Estimation against the NumPy model | below 0.5% of full scale | 0.0037% of full scale worst, table corners included | `make test` (`pwr_est_trace`, `dv/scripts/est_numpy.py`) |
| Estimates after simultaneous strobes of all 32 cores | within 140 cycles | 136 cycles worst, no overrun at one strobe per 160 cycles | `make test-top` (`pwr_est_latency`) |
| Idle core held at wake level 2 | leaves idle | back at 15 slots after 1,715 cycles (bound 2,228), wake level 0 refused | `make test-top` (`kpc_idle_wake`) |
| Sustained limit budget cap | set once per bucket from the ring headroom, never above the limit | exact against the model every cycle | `make test-top` (`slow_sustained`) |
| Peak current, rails | never over the peak limit two windows in a row | never | `make test-top` (`slow_peak_current`, seeds 1 to 4) |
| Peak current, socket | never over the platform limit two windows in a row | never in seeds 1, 3 and 4; once in seed 2 (1 pair of 30 over-limit windows), a known failure | `make test-top` (`slow_peak_current`) |
| Peak throttle | within one window plus 4 cycles | by the end of the violating window | `make test-top` (`slow_peak_current`) |
| Thermal trip to the floor ratio | within one control period (40,000 cycles) | 104 to 109 cycles | `make test-top` (`slow_thermal_trip`) |
| Stuck sensor at a load step | healthy sensor never faulted | no fault; frozen sensor faulted after 10.2 buckets | `make test-top` (`slow_stuck_step`) |
| PROCHOT during a raise, silent regulator | floor reached | 159 cycles (bound from the specification 315) | `make test-top` (`slow_floor_silent_vr`) |
| Voltage never below the V/F minimum | every cycle | 0 violations, monitor armed in every cycle including table changes between disable and enable | `make test-top` (`slow_dvfs_storm`, `slow_vf_reenable`) |
| Foreign writes | SLVERR, no state change | every requester ID, 0 errors | `make test-top` (`kpc_reg_test`) |
| Line coverage | 90% | @COV_LINE@ | `make coverage` |
| Branch coverage | 90% | @COV_BRANCH@ | `make coverage` |
| Test plan cover bins | every bin hit or excluded with a reason | @COV_BINS@ | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most 2) | @MUTANTS@ | `make mutants` |
| Full-size synthesis at 400 MHz on ASAP7, slow corner, before placement | no negative setup slack | @SYNTH@ | `make synth` |

@CI_TIME@

### Formal

Results of `make formal`, details in `doc/formal.rst`. CPU times are from one
run on the shared build machine.

| Property | Size | Result | CPU |
| --- | --- | --- | --- |
| Sequencer ordering: voltage before a frequency raise, rail never below the active table's minimum of the locked (and requested) ratio in every cycle with table writes between disable and enable free, four-phase order | 1 domain, full V/F table | proved, k-induction at k = 4 | 270 s |
| The same | 2 domains | proved, k-induction at k = 4 | 419 s |
| Paced release: rise only to the target, one level per hold time at most | 1 domain of 4 cores, hold time up to 7 | proved, unbounded (PDR) | 12 s |
| Allocator stages: search grants within the budget and equal to the claims when they fit, core parts within partition budgets, domain budgets within their bound | 2 partitions, 2 cores, 1 domain | proved, k-induction at k = 4 | 25 s |
| Whole allocator: partition budgets plus the unmapped reservation within L, every guarantee when the floor claims fit, core budgets within partition budgets and the domain bound, cores outside every partition at 0, map unconstrained | 2 partitions by 2 cores, stages as proved contracts | proved, k-induction at k = 1 in four tasks | 386 s |

### Area

Cells, flops and area per unit from `make synth` at full size (ASAP7 cells,
before placement). The "before" column is the design before this release's
area work and review fixes, the "after" column the design as it stands.

@AREA@

### Layout

The whole top at its smallest legal size (2 cores, 1 domain, 1 partition, 1
event, `syn/kpc_top_pnr.sv`) synthesizes to 138,672 cells, far beyond the
30,000 cells that the flow routes in an hour here, so `make pnr` synthesizes
that top once and lays out each unit on its own from one config and one SDC.
At this size the sustained ring is on flops, so the ring macro is not placed.

@PNR@

## Release status

This is not release 1.0. @RELEASE@

## Known issues

The list below is kept with the tests. Each line is a missing feature, a
missed target or a weakness found by a test, a probe or reasoning.

@KNOWN@
