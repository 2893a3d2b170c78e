#!/usr/bin/env python3
"""Check power estimates from a trace against a double-precision NumPy model.

Trace lines, whitespace separated:
  W w0 .. w15          event weights in force from here on
  S shift              weight shift in force from here on
  L l0 .. l127         leakage table, entry 8 * v + t
  E core vcode temp d0 .. d15 dyn total
                       one estimate: inputs sampled at the grant and the record

Every estimate must be within 0.5% of the 16-bit full scale (65535 LSB) of the
exact value, for the dynamic part and for the total. The specification also
states that the flooring makes dyn lower than exact by less than 1 LSB and the
total lower by less than 3 LSB, never higher, and that is checked as well. The trace must reach the
four corners of the leakage table, both clamped top segments and the full-scale
voltage and temperature codes.
"""

import argparse
import sys

import numpy as np

FULL_SCALE = 65535.0
LIMIT = 0.005


def leak_exact(table, vcode, temp):
    """Bilinear leakage with the top segment of each axis flat."""
    vi = vcode >> 4
    ti = temp >> 9
    vj = min(vi + 1, 15)
    tj = min(ti + 1, 7)
    vf = (vcode & 0xF) / 16.0
    tf = (temp & 0x1FF) / 512.0
    a = table[vi, ti] + (table[vj, ti] - table[vi, ti]) * vf
    b = table[vi, tj] + (table[vj, tj] - table[vi, tj]) * vf
    return a + (b - a) * tf


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    args = parser.parse_args()

    weights = None
    shift = None
    table = None
    rows = []
    with open(args.trace) as f:
        for line_no, line in enumerate(f, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            tag, values = fields[0], [int(v) for v in fields[1:]]
            if tag == "W":
                weights = np.array(values, dtype=np.float64)
            elif tag == "S":
                shift = values[0]
            elif tag == "L":
                table = np.array(values, dtype=np.float64).reshape(16, 8)
            elif tag == "E":
                if weights is None or shift is None or table is None:
                    print(f"est_numpy: line {line_no}: estimate before weights, shift and table")
                    print("est_numpy: FAIL")
                    return 1
                rows.append((values, weights.copy(), shift, table.copy()))
            else:
                print(f"est_numpy: line {line_no}: unknown tag {tag}")
                print("est_numpy: FAIL")
                return 1

    print(f"est_numpy: {len(rows)} estimates from {args.trace}")
    if not rows:
        print("est_numpy: FAIL, the trace holds no estimate")
        return 1

    worst_dyn = 0.0
    worst_total = 0.0
    worst_line = ""
    failures = 0
    stated = 0
    corners = set()
    top_v = top_t = full_v = full_t = zero_v = zero_t = 0
    for n, (values, w, s, table) in enumerate(rows):
        core, vcode, temp = values[0], values[1], values[2]
        deltas = np.array(values[3:19], dtype=np.float64)
        dyn_rtl, total_rtl = values[19], values[20]

        # Exact model
        dyn = min(float(np.dot(deltas, w)) / 2.0**s, FULL_SCALE)
        leak = leak_exact(table, vcode, temp)
        total = min(dyn + leak, FULL_SCALE)

        err_dyn = abs(dyn_rtl - dyn) / FULL_SCALE
        err_total = abs(total_rtl - total) / FULL_SCALE
        if err_total > worst_total:
            worst_total = err_total
            worst_line = (f"core {core} vcode {vcode} temp {temp} dyn {dyn_rtl} (model {dyn:.2f}) "
                          f"total {total_rtl} (model {total:.2f})")
        worst_dyn = max(worst_dyn, err_dyn)
        # Stated flooring error: below exact by less than 1 LSB (dyn) and 3 LSB (total)
        if not (-1e-6 <= dyn - dyn_rtl < 1.0 and -1e-6 <= total - total_rtl < 3.0):
            stated += 1
            if stated <= 10:
                print(f"est_numpy: estimate {n}: core {core} outside the stated flooring error: dyn {dyn_rtl} "
                      f"model {dyn:.3f}, total {total_rtl} model {total:.3f}")
        if err_dyn >= LIMIT or err_total >= LIMIT:
            failures += 1
            if failures <= 10:
                print(f"est_numpy: estimate {n}: core {core} vcode {vcode} temp {temp}: "
                      f"dyn {dyn_rtl} model {dyn:.3f}, total {total_rtl} model {total:.3f}")

        # Table coverage
        vi, ti = vcode >> 4, temp >> 9
        if vi in (0, 15) and ti in (0, 7):
            corners.add((vi, ti))
        top_v += vi == 15
        top_t += ti == 7
        full_v += vcode == 255
        full_t += temp == 4095
        zero_v += vcode == 0
        zero_t += temp == 0
        if (n + 1) % 2000 == 0:
            print(f"est_numpy: {n + 1} estimates checked, worst total error "
                  f"{100 * worst_total:.4f}% of full scale")

    print(f"est_numpy: worst dynamic error {100 * worst_dyn:.4f}% of full scale")
    print(f"est_numpy: worst total error {100 * worst_total:.4f}% of full scale ({worst_line})")
    print(f"est_numpy: corners {sorted(corners)}, top voltage segment {top_v}, top temperature "
          f"segment {top_t}, code 255 {full_v}, code 0 {zero_v}, temperature 4095 {full_t}, "
          f"temperature 0 {zero_t}")

    ok = True
    if failures:
        print(f"est_numpy: {failures} estimates at or above 0.5% of full scale")
        ok = False
    if stated:
        print(f"est_numpy: {stated} estimates outside the stated flooring error")
        ok = False
    missing = {(0, 0), (0, 7), (15, 0), (15, 7)} - corners
    if missing:
        print(f"est_numpy: table corners not reached: {sorted(missing)}")
        ok = False
    if not (top_v and top_t and full_v and full_t and zero_v and zero_t):
        print("est_numpy: the trace misses a clamped segment or a full-scale code")
        ok = False
    print("est_numpy: PASS" if ok else "est_numpy: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, IndexError) as exc:
        print(f"est_numpy: cannot read the trace: {exc}")
        print("est_numpy: FAIL")
        sys.exit(1)
