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
  level and staggered wake from idle.
- Power estimation with four shared 16x12 MACs and bilinear leakage over a
  16 by 8 voltage and temperature table, window sums and period averages.
- Allocation every control period: floor, weighted max-min surplus, strict
  priority or hard cap over partitions, then guaranteed and surplus parts over
  cores with domain caps that keep guarantees first.
- Eight PI loops with anti-windup holds, the frequency map and the per-core
  budget guard. All domain ratios are published in one cycle.
- DVFS sequencing per domain with four-phase handshakes, voltage before a
  frequency raise, a floor clock handshake beside an open voltage handshake,
  resynchronization after reset and a rail check on every enable.
- Peak rail and socket current limits, sustained current limit with a
  64-bucket ring in one RAM macro, thermal warn and trip with hysteresis,
  stuck and out-of-range sensor screening, filtered PROCHOT.
- AXI4-Lite register file with requester IDs, partition firewall, shadowed
  mode registers, timebase, 48-bit energy, residency counters and a level
  interrupt. The C register header is `sw/kpc_regs.h`.

The interface specification is `doc/interface.rst`. The design review
findings and their tests are in `doc/design_review.rst`, the formal proofs in
`doc/formal.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file list `rtl/kpc.f`, lint waivers `rtl/kpc_lint.vlt` |
| `dv/tb/` | Class-based testbench: AXI master, core, PDN, regulator, clock-generator and thermal models, invariant monitor, reference mirrors |
| `dv/ref/` | Transaction-level reference model (allocation, PI, sequencer targets) |
| `dv/tests/` | Top-level tests and the test list `top_tests.txt` |
| `dv/unit/` | Unit testbenches of the droop response, allocator, sequencer, PI, current limits and thermal units |
| `dv/formal/` | SymbiYosys harnesses and the SVA property testbenches |
| `dv/scripts/` | Test runners and the NumPy and SciPy model checks |
| `doc/` | Specification, design review, formal notes |
| `syn/` | Structural elaboration check, synthesis config, constraints and timing script |
| `sw/` | C register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, and the OpenROAD flow with ASAP7 for
synthesis. The test command is

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `kpc_top`, docutils on `doc/` |
| `make test` | Unit testbenches, the reference model self-test, the top-level tests of `dv/tests/top_tests.txt` (fixed seeds, random initial state, assertions on) and the NumPy and SciPy model checks |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `doc/formal.rst` (not part of `make test`) |
| `make synth` | Full-size synthesis with the OpenROAD flow on ASAP7 and a timing report (not part of `make test`) |

`.ci/run` installs the Python packages and runs the test command. Tests that
are known to fail are listed in `dv/tests/known_failures.txt`; they still run
and are reported as XFAIL.

## Measured results

Every figure below was measured by the make target named beside it, at the
reset timebase unless the test says otherwise.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Stretch after a code crosses threshold | within 3 cycles | 3 cycles worst (edge 2), all 32 cores at once included | `make test-top` (`kpc_droop_*`) |
| Dispatch limited after a crossing | within 4 cycles | 4 cycles worst (edge 3) | `make test-top` (`kpc_droop_*`) |
| Release | never skips a level, one level per hold time | no skip, no early step, hold 0 to 65535 | `make test-top` (`kpc_droop_hold_test`) |
| Allocation against exact water-filling | within 1% of the limit | 0.0041% of the limit worst, total never above it | `make test-top` (`pwr_alloc_random`) |
| Allocation time | 2,000 cycles | 1,015 cycles worst | `make test-top` (`pwr_alloc_latency`) |
| Guarantee returned | within 2 control periods | 1 period, every policy | `make test-top` (`pwr_alloc_return`) |
| Settling after a workload step | within 2% in 20 periods, overshoot under 5% | 5 periods, 1.02% (step down); 3 periods, 0.99% (step up) | `make test-top` (`pwr_loop_settle`, `pwr_loop_settle_up`) |
| PI loop against the SciPy simulation | within 1% | 0.52% of the limit worst | `make test` (`pwr_pi_scipy`, `dv/scripts/pi_scipy.py`) |
| Estimation against the NumPy model | below 0.5% of full scale | 0.0037% of full scale worst, table corners included | `make test` (`pwr_est_trace`, `dv/scripts/est_numpy.py`) |
| Estimates after simultaneous strobes of all 32 cores | within 140 cycles | 136 cycles worst, no overrun at one strobe per 160 cycles | `make test-top` (`pwr_est_latency`) |
| Sustained limit budget cap | set once per bucket from the ring headroom, clamped | exact against the model every cycle, 109 buckets, 4 ring restarts | `make test-top` (`slow_sustained`) |
| Peak current | never over the peak limit two windows in a row | never, 176 single over-limit domain windows | `make test-top` (`slow_peak_current`) |
| Peak throttle | within one window plus 4 cycles | throttle in the violating window itself | `make test-top` (`slow_peak_current`) |
| Thermal trip to the floor ratio | within one control period (40,000 cycles) | 104 to 109 cycles | `make test-top` (`slow_thermal_trip`) |
| PROCHOT during a raise, silent regulator | floor reached | 159 cycles (bound from the specification 315) | `make test-top` (`slow_floor_silent_vr`) |
| Voltage never below the V/F minimum | every cycle | 0 violations over about 235,000 storm cycles per seed | `make test-top` (`slow_dvfs_storm`) |
| Foreign writes | SLVERR, no state change | every requester ID, 0 errors | `make test-top` (`kpc_reg_test`) |
| Full-size synthesis at 400 MHz on ASAP7, slow corner, before placement | no negative setup slack | +827.5 ps worst setup slack (configuration unit, write path into the period count), 0 violating endpoints | `make synth` |

`make lint test elab` passes from a clean clone in 8 minutes on 8 cores
(about 34 CPU minutes): 7 unit testbenches, 57 top-level test runs, the
reference model self-test and the two model checks.

Formal results (`make formal`, details in `doc/formal.rst`):

| Property | Size | Result |
| --- | --- | --- |
| Sequencer ordering: voltage before a frequency raise, rail never below the minimum of the locked (and requested) ratio, four-phase order | 1 and 2 domains, full V/F table | proved, k-induction at k = 4 |
| Paced release: rise only to the target, one level per hold time at most | 1 domain of 4 cores, hold time up to 7 | proved, unbounded (PDR) |
| Allocator conservation, domain-cap stage | 1 domain of 2 cores | proved, k-induction at k = 30 |
| Allocator conservation, whole allocator | 2 partitions by 2 cores | not closed within 540 s, so `make formal` fails |

## Known issues

The list below is kept with the tests. Each line is a missing feature, a
missed target or a weakness found by a test, a probe or reasoning.

- Coverage (90% lines and branches) and the 30-fault mutant table are not
  built yet, and `make formal` and `make synth` do not run in CI.
- The whole-allocator conservation proof at 2 partitions by 2 cores does not
  close (k-induction times out at 540 s), so `make formal` ends in a failure.
  Conservation of the whole allocator rests on simulation and on the proof
  of its domain-cap stage.
- `make pnr` (layout at reduced sizes) is not built yet.
- Under sustained load the socket current can exceed the platform current
  limit in two consecutive windows, because the socket throttle lands 198
  cycles after the violating window ends, after the next window's estimates
  were taken. The throttle still lands within one window plus 4 cycles, which
  is the specified bound.
- The invariant monitor disarms when management raises a V/F table entry
  above a domain's present rail while DVFS is disabled. The rail is then
  below the new table minimum until the next enable raises it.
- After a reset each domain waits until the regulator and clock acknowledges
  have been low for HS_TIMEOUT cycles before its first handshake, so a peer
  that completes a request cut by the reset is not taken for the new one. A
  peer that completes such a request later than that can still be mistaken
  for the resynchronization acknowledge. The specification requires peers to
  abandon a request whose req falls first.
- In a reduced build with fewer than eight partitions, the allocator counts a
  core whose map entry names a partition that does not exist as a member of
  it (seen by the formal harness). The full-size build cannot reach this.
- The unit testbenches of the current limiter, thermal unit, PI loops,
  sequencer and droop path were written with their models by the designers of
  those units, not by an independent verifier. The top-level tests are
  independent.
- The synthesized design is 385,330 cells (about 52,000 um2 before
  placement), almost four times the estimate of about 100,000 cells in the
  Kaimai-PCC architecture (Memories and budgets). The
  estimator (83,810 cells), allocator (79,470) and configuration unit
  (59,007, every table on flops) are the largest, measured by `make synth`.
- `make synth` times data pins only. Recovery and removal checks and the
  paths from the synchronized reset, which also gates the AXI readies, are
  left to the layout flow, because the reset net is unbuffered before
  placement. Hold is not checked before clock tree synthesis.
