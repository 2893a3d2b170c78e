#!/usr/bin/env python3
"""Simulate the fixed-point PI loops and the core plant, and compare with an RTL trace.

The trace comes from the pwr_pi_scipy test. Lines, whitespace separated:
  H key value ...            loop gains, ratio limits, timebase, socket limit L
  W w0 .. w15                event weights
  C core part offset r0..r15 core model: partition, event strobe offset, event rates
  A cycle core activity      core activity from this cycle on
  S cycle                    period strobe
  K cycle G[8] avg[8] ratio[8] hold[8]
                             RTL publish: granted budgets, period averages, ratios, holds
  R cycle domain ratio       running clock ratio of a domain from this cycle on
  P cycle core dispatch      dispatch limit of a core from this cycle on
  Q cycle avg[32]            RTL per-core period averages at each publish (diagnosis only)

The simulation runs its own loop: the PI update of the specification in integer
arithmetic, the frequency map and the domain maximum, an actuator that applies a
domain's new ratio after the delay the RTL trace shows for that transition, and
the core plant (events = rate x activity x ratio / 4 x dispatch / 15 per cycle,
with the dispatch limits the trace records, accumulated over each 400-cycle
event window in the core model's order, weighted, shifted, snapshotted at every
window strobe, summed over the period by a scipy.signal.lfilter boxcar and
scaled by the reciprocal).
Only the granted budgets and the plant's constants come from the trace.

Tracking is judged on the period averages: for every period and every partition,
and for the socket sum, abs(RTL - simulation) / L must stay within 1%, where both
are in 2^-10 W and L is the socket limit. A second check feeds the RTL averages
to the simulated controller and requires the RTL ratios exactly.
"""

import argparse
import sys

import numpy as np
from scipy import signal

NUM_PARTS = 8
NUM_DOMAINS = 8
NUM_CORES = 32


def clamp(x):
    return max(0, min(65536, x))


class PiLoop:
    """Fixed-point PI loops of the specification, one per partition."""

    def __init__(self, kp, ki, shift, floor_ratio, ceil_ratio):
        self.kp, self.ki, self.shift = kp, ki, shift
        self.floor, self.ceil = floor_ratio, ceil_ratio
        self.integ = [0] * NUM_PARTS

    def update(self, granted, avg, hold):
        span = self.ceil - self.floor if self.ceil > self.floor else 0
        ratios = []
        for p in range(NUM_PARTS):
            e = granted[p] - avg[p]
            pt = (self.kp * e) >> self.shift
            dt = (self.ki * e) >> self.shift
            ic = clamp(self.integ[p] + dt)
            v = pt + ic
            wound = v > 65536 and e > 0
            # Holds and windup stop only upward steps
            if not ((hold[p] or wound) and e > 0):
                self.integ[p] = ic
            u = clamp(pt + self.integ[p])
            ratios.append(self.floor + ((u * span + 32768) >> 16))
        return ratios


def read_trace(path):
    tr = {"H": {}, "W": None, "C": {}, "A": [], "S": [], "K": [], "R": [], "P": [], "Q": []}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            tag = fields[0]
            if tag == "H":
                tr["H"] = {fields[i]: int(fields[i + 1]) for i in range(1, len(fields) - 1, 2)}
            elif tag == "W":
                tr["W"] = np.array([int(v) for v in fields[1:]], dtype=np.float64)
            elif tag == "C":
                core = int(fields[1])
                tr["C"][core] = (int(fields[2]), int(fields[3]), np.array([float(v) for v in fields[4:]]))
            elif tag == "A":
                tr["A"].append((int(fields[1]), int(fields[2]), float(fields[3])))
            elif tag == "S":
                tr["S"].append(int(fields[1]))
            elif tag == "K":
                v = [int(x) for x in fields[1:]]
                tr["K"].append((v[0], v[1:9], v[9:17], v[17:25], v[25:33]))
            elif tag == "R":
                tr["R"].append(tuple(int(x) for x in fields[1:4]))
            elif tag == "P":
                tr["P"].append(tuple(int(x) for x in fields[1:4]))
            elif tag == "Q":
                tr["Q"].append([int(x) for x in fields[1:]])
    return tr


def profile(changes, length, initial):
    """Per-cycle value from (cycle, value) steps."""
    out = np.full(length, initial, dtype=np.float64)
    for cycle, value in sorted(changes):
        if cycle < length:
            out[max(cycle, 0):] = value
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("--tolerance", type=float, default=0.01)
    args = parser.parse_args()

    tr = read_trace(args.trace)
    h = tr["H"]
    need = ["kp", "ki", "shift", "floor", "ceil", "window", "evt_window", "weight_shift", "limit"]
    if any(k not in h for k in need) or tr["W"] is None or len(tr["C"]) != NUM_CORES or len(tr["K"]) < 3:
        print("pi_scipy: FAIL, the trace is incomplete")
        return 1
    limit = h["limit"]
    window = h["window"]
    evt_window = h["evt_window"]
    print(f"pi_scipy: {len(tr['K'])} publishes, {len(tr['S'])} period strobes, L = {limit} LSB")

    # Actuator delays seen in the RTL: publish to running ratio, per domain
    publishes = [k[0] for k in tr["K"]]
    rtl_changes = {d: [] for d in range(NUM_DOMAINS)}
    for cycle, d, ratio in tr["R"]:
        rtl_changes[d].append((cycle, ratio))
    observed = []
    for d in range(NUM_DOMAINS):
        prev = None
        for cycle, ratio in rtl_changes[d]:
            before = [t for t in publishes if t <= cycle]
            if before and prev is not None and cycle - before[-1] < window * 10:
                observed.append((ratio - prev, cycle - before[-1]))
            prev = ratio
    raises = np.array([(dr, dt) for dr, dt in observed if dr > 0], dtype=np.float64)
    lowers = np.array([dt for dr, dt in observed if dr < 0], dtype=np.float64)
    if len(raises) >= 2:
        fit = np.linalg.lstsq(np.column_stack([np.ones(len(raises)), raises[:, 0]]), raises[:, 1], rcond=None)[0]
    else:
        fit = np.array([200.0, 10.0])
    lower_delay = float(np.median(lowers)) if len(lowers) else 100.0
    print(f"pi_scipy: actuator from the trace: raise {fit[0]:.0f} + {fit[1]:.1f} cycles per ratio step "
          f"({len(raises)} raises), lower {lower_delay:.0f} cycles ({len(lowers)} lowers)")

    def delay(d, t_pub, old, new):
        # Use the RTL's own delay when it made the same move after the same publish
        for cycle, ratio in rtl_changes[d]:
            if t_pub < cycle < t_pub + window * 10 and ratio == new:
                return cycle - t_pub
        return int(round(fit[0] + fit[1] * (new - old))) if new > old else int(round(lower_delay))

    # Time axis up to the last publish
    end = publishes[-1] + 1
    strobes = sorted(tr["S"])
    first_pub = publishes[0]

    # Ratio profile: the RTL's until the first publish, the simulation's after it
    init_ratio = {}
    start_ratio = {}
    sim_changes = {d: [] for d in range(NUM_DOMAINS)}
    for d in range(NUM_DOMAINS):
        before = [(c, r) for c, r in rtl_changes[d] if c <= first_pub]
        init_ratio[d] = rtl_changes[d][0][1] if rtl_changes[d] else 20
        start_ratio[d] = before[-1][1] if before else init_ratio[d]
        sim_changes[d] = list(before)

    activity = {c: [] for c in range(NUM_CORES)}
    for cycle, core, a in tr["A"]:
        activity[core].append((cycle, a))
    dispatch = {c: [] for c in range(NUM_CORES)}
    for cycle, core, v in tr["P"]:
        dispatch[core].append((cycle, v))

    loop = PiLoop(h["kp"], h["ki"], h["shift"], h["floor"], h["ceil"])
    check_loop = PiLoop(h["kp"], h["ki"], h["shift"], h["floor"], h["ceil"])
    weights = tr["W"]
    wshift = h["weight_shift"]
    part_of = {c: tr["C"][c][0] for c in range(NUM_CORES)}
    dom_ratio_sim = {d: start_ratio[d] for d in range(NUM_DOMAINS)}

    worst = 0.0
    worst_at = ""
    failures = 0
    exact_mismatch = 0
    ratio_diff_periods = 0
    for k, (t_pub, granted, avg_rtl, ratio_rtl, hold) in enumerate(tr["K"]):
        # Period that this publish reports: the last strobe before it and the one before that
        s_end = max(s for s in strobes if s < t_pub)
        earlier = [s for s in strobes if s < s_end]
        n_windows = (s_end - earlier[-1]) // window if earlier else 100
        recip = (1 << 24) // n_windows
        w_strobes = [s_end - window * j for j in range(n_windows)]

        # Plant over the cycles that feed this period
        t0 = max(1, s_end - window * n_windows - 2 * evt_window)
        length = s_end + 1 - t0
        est_sum = np.zeros(NUM_CORES)
        for c in range(NUM_CORES):
            part, offset, rates = tr["C"][c]
            d = c // 4
            # Ratio from its change cycle, dispatch and activity from the cycle after
            ratio = profile([(cy - t0, r) for cy, r in sim_changes[d]], length, init_ratio[d])
            act = profile([(cy + 1 - t0, a) for cy, a in activity[c]], length, 0.3)
            disp = profile([(cy + 1 - t0, v) for cy, v in dispatch[c]], length, 15)
            # Event counters accumulate in double precision in the core model's order
            per_cycle = ((rates[None, :] * act[:, None]) * (ratio / 4.0)[:, None]) * disp[:, None] / 15.0
            first = t0 + ((offset - t0) % evt_window)
            strobe_cycles = np.arange(first, s_end + 1, evt_window)
            appear = strobe_cycles + 12 + 4 * (c % 4)
            ests = []
            for sc in strobe_cycles:
                lo = max(0, sc - evt_window + 1 - t0)
                acc = np.cumsum(per_cycle[lo:sc - t0 + 1], axis=0)[-1]
                deltas = np.minimum(np.floor(acc), 65535.0)
                ests.append(min(65535.0, np.floor(np.dot(deltas, weights) / 2.0 ** wshift)))
            ests = np.array(ests)
            # Window snapshots of the latest estimate, summed over the period by a boxcar filter
            snaps = []
            for w in sorted(w_strobes):
                seen = np.nonzero(appear <= w)[0]
                snaps.append(ests[seen[-1]] if len(seen) else 0.0)
            total = signal.lfilter(np.ones(len(snaps)), [1.0], np.array(snaps))[-1]
            est_sum[c] = min(65535.0, np.floor(total * recip / 2.0 ** 24))
        avg_sim = [int(sum(est_sum[c] for c in range(NUM_CORES) if part_of[c] == p)) for p in range(NUM_PARTS)]

        # Tracking error, normalised by L
        errs = [abs(a - b) / limit for a, b in zip(avg_rtl, avg_sim)]
        sock = abs(sum(avg_rtl) - sum(avg_sim)) / limit
        period_worst = max(errs + [sock])
        if period_worst > worst:
            worst = period_worst
            worst_at = f"publish {k} (cycle {t_pub})"
        if period_worst > args.tolerance:
            failures += 1
            if failures <= 10:
                print(f"pi_scipy: publish {k}: RTL averages {avg_rtl}, simulation {avg_sim}")

        # Controller, on the RTL averages (exact) and on the simulated ones (free-running)
        expect = check_loop.update(granted, avg_rtl, hold)
        if expect != ratio_rtl:
            exact_mismatch += 1
            if exact_mismatch <= 5:
                print(f"pi_scipy: publish {k}: RTL ratios {ratio_rtl}, fixed-point loop on RTL inputs {expect}")
        ratios = loop.update(granted, avg_sim, hold)
        if ratios != ratio_rtl:
            ratio_diff_periods += 1

        # Domain request and actuator
        for d in range(NUM_DOMAINS):
            new = max(ratios[part_of[c]] for c in range(d * 4, d * 4 + 4))
            if new != dom_ratio_sim[d]:
                sim_changes[d].append((t_pub + delay(d, t_pub, dom_ratio_sim[d], new), new))
                dom_ratio_sim[d] = new
        print(f"pi_scipy: publish {k}: socket RTL {sum(avg_rtl) / 1024:.2f} W, simulation "
              f"{sum(avg_sim) / 1024:.2f} W, worst error {100 * period_worst:.3f}% of L, "
              f"ratios RTL {ratio_rtl} simulation {ratios}")

    print(f"pi_scipy: worst tracking error {100 * worst:.3f}% of L at {worst_at}, "
          f"{ratio_diff_periods} of {len(tr['K'])} publishes with a different ratio set")
    ok = failures == 0 and exact_mismatch == 0
    if failures:
        print(f"pi_scipy: {failures} periods beyond {100 * args.tolerance:.1f}% of L")
    if exact_mismatch:
        print(f"pi_scipy: {exact_mismatch} publishes where the RTL ratios differ from the loop on RTL inputs")
    print("pi_scipy: PASS" if ok else "pi_scipy: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, IndexError) as exc:
        print(f"pi_scipy: cannot read the trace: {exc}")
        print("pi_scipy: FAIL")
        sys.exit(1)
