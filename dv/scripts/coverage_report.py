#!/usr/bin/env python3
# Coverage report

import argparse
import fnmatch
import os
import re
import sys
from collections import OrderedDict, defaultdict

TARGET_PCT = 90.0

# Units of the closure plan, matched by file stem
UNITS = [
    "kpc_droop_fe", "kpc_droop_resp", "kpc_droop_pred", "kpc_ramp_lim", "kpc_pwr_est", "kpc_cur_lim",
    "kpc_therm", "kpc_alloc", "kpc_pi", "kpc_dvfs_seq", "kpc_cfg", "kpc_telem", "kpc_d2d", "kpc_top",
]
UNIT_OF_FILE = {
    "kpc_dvfs_fsm": "kpc_dvfs_seq",
    "kpc_sync": "wrappers",
    "kpc_rst_sync": "wrappers",
    "kpc_ram_sp": "wrappers",
    "kpc_div": "kpc_div",
    "kpc_pkg": "kpc_pkg",
}
# Cover groups of the test plan: the top-level collector and the exchange unit testbench
COVER_FILE_RE = re.compile(r"(^|/)dv/(tb/kpc_cover[^/]*|unit/d2d/d2d_cover)\.svh$")
LINE_RE = re.compile(r"^C '(.*)' (\d+)$")


class Failures:
    def __init__(self):
        self.items = []

    def add(self, msg):
        self.items.append(msg)
        print(f"coverage: error: {msg}", flush=True)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    best = None
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            if best is None or len(unit) > len(best):
                best = unit
    return best


def rel_path(path, root):
    if os.path.isabs(path):
        rel = os.path.relpath(path, root)
        if not rel.startswith(".."):
            return rel
    return os.path.normpath(path)


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            return None
        name, value = part.split("\x02", 1)
        fields[name] = value
    return fields


def read_rtl_list(path, failures):
    files = []
    if not os.path.isfile(path):
        failures.add(f"RTL file list {path} not found")
        return files
    for raw in open(path):
        line = raw.strip()
        if not line or line.startswith("//") or line.startswith("#") or line.startswith("+") or line.startswith("-"):
            continue
        files.append(os.path.normpath(line))
    return files


def read_manifest(path, failures):
    entries = []
    if not os.path.isfile(path):
        failures.add(f"manifest {path} not found")
        return entries
    for raw in open(path):
        parts = raw.split()
        if not parts or parts[0].startswith("#"):
            continue
        if len(parts) != 4:
            failures.add(f"manifest line not understood: {raw.strip()}")
            continue
        entries.append({"kind": parts[0], "name": parts[1], "path": parts[2], "known": parts[3] == "known"})
    return entries


def read_exclusions(path, failures):
    rules = []
    if not os.path.isfile(path):
        failures.add(f"exclusion file {path} not found")
        return rules
    for number, raw in enumerate(open(path), 1):
        line = raw.rstrip("\n")
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 4 or not all(parts):
            failures.add(f"{path}:{number}: expected 'file | kind | pattern | reason', got: {line}")
            continue
        file, kind, pattern, reason = parts
        kind, _, comment = kind.partition(":")
        if kind not in ("line", "branch", "any", "bin"):
            failures.add(f"{path}:{number}: kind must be line, branch, any or bin, got {kind}")
            continue
        if (kind == "bin") != (file == "cover"):
            failures.add(f"{path}:{number}: bin exclusions take the file 'cover', RTL exclusions an RTL file")
            continue
        if len(pattern.replace("*", "").strip()) < 4:
            failures.add(f"{path}:{number}: pattern '{pattern}' is too broad")
            continue
        rules.append({"file": file, "kind": kind, "comment": comment, "pattern": pattern, "reason": reason,
                      "where": f"{path}:{number}", "matched": 0, "matched_hit": 0})
    return rules


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def fig(hit, total):
    if total == 0:
        return f"{'-':>13} {'-':>6}"
    return f"{hit:>6}/{total:<6} {pct(hit, total):5.1f}%"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--manifest", required=True)
    ap.add_argument("--rtl-list", default="rtl/kpc.f")
    ap.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    ap.add_argument("--out", required=True)
    ap.add_argument("--root", default=".")
    args = ap.parse_args()

    root = os.path.abspath(args.root)
    failures = Failures()
    notes = []
    os.makedirs(args.out, exist_ok=True)

    rtl_files = read_rtl_list(args.rtl_list, failures)
    rtl_set = set(rtl_files)
    file_unit = {}
    for f in rtl_files:
        unit = unit_of(f)
        if unit is None:
            failures.add(f"unknown RTL file {f}: it belongs to no unit of the report")
        file_unit[f] = unit

    # Read every data file of the manifest
    entries = read_manifest(args.manifest, failures)
    if not entries:
        failures.add("no coverage data listed")
    code = {}        # (file, line, col, type, comment) -> point
    bins = OrderedDict()  # name -> hits
    bin_src = {}
    ignored = 0
    runs = defaultdict(int)
    for entry in entries:
        path = entry["path"]
        if not os.path.isfile(path):
            if entry["known"]:
                notes.append(f"no coverage data from known failure {entry['name']} ({path})")
                print(f"coverage: note: no data from known failure {entry['name']}", flush=True)
            else:
                failures.add(f"coverage data missing: {path} ({entry['kind']} {entry['name']})")
            continue
        runs[entry["kind"]] += 1
        with open(path, errors="replace") as fh:
            first = fh.readline()
            if not first.startswith("# SystemC::Coverage-3"):
                failures.add(f"{path}: not a Verilator coverage file (first line {first.strip()!r})")
                continue
            for number, raw in enumerate(fh, 2):
                line = raw.rstrip("\n")
                if not line:
                    continue
                m = LINE_RE.match(line)
                fields = parse_key(m.group(1)) if m else None
                if fields is None or "t" not in fields or "f" not in fields or "l" not in fields:
                    failures.add(f"{path}:{number}: line not parsed")
                    continue
                count = int(m.group(2))
                kind = fields["t"]
                file = rel_path(fields["f"], root)
                if kind == "covergroup":
                    if not COVER_FILE_RE.search(file):
                        ignored += 1
                        continue
                    name = fields.get("h", "")
                    name = re.sub(r"^__vlAnonCG_", "", name)
                    if not name:
                        failures.add(f"{path}:{number}: cover group bin without a name")
                        continue
                    bins[name] = bins.get(name, 0) + count
                    bin_src[name] = f"{file}:{fields['l']}"
                    continue
                if kind == "user":
                    if COVER_FILE_RE.search(file) or file in rtl_set:
                        name = f"{os.path.basename(file)}:{fields['l']}"
                        bins[name] = bins.get(name, 0) + count
                        bin_src[name] = f"{file}:{fields['l']}"
                    else:
                        ignored += 1
                    continue
                if kind not in ("line", "branch"):
                    failures.add(f"{path}:{number}: point type {kind} not expected")
                    continue
                if file.startswith("rtl/") and file not in rtl_set:
                    failures.add(f"{path}:{number}: unknown RTL file {file}")
                    continue
                if file not in rtl_set:
                    ignored += 1
                    continue
                key = (file, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
                point = code.get(key)
                if point is None:
                    point = {"file": file, "line": int(fields["l"]), "kind": kind, "comment": fields.get("o", ""),
                             "hits": 0, "excluded": None}
                    code[key] = point
                point["hits"] += count
    print(f"coverage: read {sum(runs.values())} data files ({runs['top']} top-level runs, {runs['unit']} unit runs), "
          f"{len(code)} RTL points, {len(bins)} cover bins, {ignored} testbench points left out", flush=True)

    # Source text of each RTL file
    sources = {}
    for f in rtl_files:
        p = os.path.join(root, f)
        if os.path.isfile(p):
            sources[f] = open(p, errors="replace").read().split("\n")
        else:
            failures.add(f"RTL file {f} not found")
            sources[f] = []

    # Apply the exclusions
    rules = read_exclusions(args.exclusions, failures)
    for rule in rules:
        if rule["file"] == "cover":
            continue
        f = os.path.normpath(rule["file"])
        if f not in rtl_set:
            failures.add(f"{rule['where']}: exclusion names {rule['file']}, which is not an RTL file of the build")
            rule["matched"] = -1
    for point in code.values():
        text = sources.get(point["file"], [])
        src = text[point["line"] - 1].strip() if 0 < point["line"] <= len(text) else ""
        point["src"] = src
        for rule in rules:
            if rule["file"] == "cover" or os.path.normpath(rule["file"]) != point["file"]:
                continue
            if rule["kind"] not in ("any", point["kind"]):
                continue
            if rule["comment"] and rule["comment"] != point["comment"]:
                continue
            if rule["pattern"] in src:
                rule["matched"] += 1
                if point["hits"]:
                    rule["matched_hit"] += 1
                if point["excluded"] is None:
                    point["excluded"] = rule
    for name in bins:
        for rule in rules:
            if rule["file"] == "cover" and fnmatch.fnmatchcase(name, rule["pattern"]):
                rule["matched"] += 1
                if bins[name]:
                    rule["matched_hit"] += 1
    for rule in rules:
        if rule["matched"] == 0:
            failures.add(f"{rule['where']}: stale exclusion, '{rule['pattern']}' in {rule['file']} matches nothing")

    # Sum per file and unit
    per_file = {f: {"line": [0, 0], "branch": [0, 0], "excl": 0} for f in rtl_files}
    for point in code.values():
        acc = per_file[point["file"]]
        if point["excluded"] is not None:
            acc["excl"] += 1
            continue
        acc[point["kind"]][1] += 1
        if point["hits"]:
            acc[point["kind"]][0] += 1
    for f in rtl_files:
        acc = per_file[f]
        counted = acc["line"][1] + acc["branch"][1]
        if counted == 0 and acc["excl"] > 0:
            failures.add(f"every point of {f} is excluded, whole-file exclusions are not allowed")
        elif counted == 0 and any(re.search(r"\balways", line) for line in sources.get(f, [])):
            failures.add(f"no coverage points for {f}, its module was not measured")
    per_unit = OrderedDict()
    for f in rtl_files:
        unit = file_unit.get(f) or "unknown"
        acc = per_unit.setdefault(unit, {"line": [0, 0], "branch": [0, 0], "excl": 0, "files": []})
        acc["files"].append(f)
        for kind in ("line", "branch"):
            acc[kind][0] += per_file[f][kind][0]
            acc[kind][1] += per_file[f][kind][1]
        acc["excl"] += per_file[f]["excl"]
    total = {"line": [0, 0], "branch": [0, 0], "excl": 0}
    for acc in per_unit.values():
        for kind in ("line", "branch"):
            total[kind][0] += acc[kind][0]
            total[kind][1] += acc[kind][1]
        total["excl"] += acc["excl"]
    if total["line"][1] == 0 or total["branch"][1] == 0:
        failures.add("no RTL line or branch points were read")

    # Check the targets
    misses = []
    for unit, acc in list(per_unit.items()) + [("total", total)]:
        for kind in ("line", "branch"):
            hit, cnt = acc[kind]
            if cnt and pct(hit, cnt) < TARGET_PCT:
                misses.append(f"{unit} {kind}s {pct(hit, cnt):.1f}% ({hit}/{cnt}), target {TARGET_PCT:.0f}%")

    # Cover bins without a hit
    bin_rule = {}
    for name in bins:
        for rule in rules:
            if rule["file"] == "cover" and fnmatch.fnmatchcase(name, rule["pattern"]):
                bin_rule[name] = rule
                break
    holes = [n for n, h in bins.items() if h == 0 and n not in bin_rule]
    if not bins:
        failures.add("no cover points were read from the cover group files")

    # Write the report
    out = []
    out.append("Kaimai-PCC coverage report")
    out.append("")
    out.append(f"Data: {runs['top']} top-level runs and {runs['unit']} unit runs from {args.manifest}")
    out.append("Line points are Verilator 'line' points (statement blocks and case items), branch points are")
    out.append("'branch' points (if and else arms, ?: arms). Points of one source location are merged over")
    out.append("instances and runs.")
    out.append("")
    out.append("Per file")
    out.append(f"  {'file':<28} {'unit':<15} {'lines':>20} {'branches':>20} {'excluded':>9}")
    for f in rtl_files:
        acc = per_file[f]
        out.append(f"  {f:<28} {str(file_unit.get(f)):<15} {fig(*acc['line']):>20} {fig(*acc['branch']):>20} "
                   f"{acc['excl']:>9}")
    out.append("")
    out.append("Per unit")
    out.append(f"  {'unit':<15} {'lines':>20} {'branches':>20} {'excluded':>9}  target")
    for unit, acc in per_unit.items():
        ok = all(pct(*acc[k]) >= TARGET_PCT for k in ("line", "branch"))
        verdict = "met" if ok else "MISSED"
        if acc["line"][1] + acc["branch"][1] == 0:
            verdict = "no points"
        out.append(f"  {unit:<15} {fig(*acc['line']):>20} {fig(*acc['branch']):>20} {acc['excl']:>9}  {verdict}")
    out.append(f"  {'total':<15} {fig(*total['line']):>20} {fig(*total['branch']):>20} {total['excl']:>9}  "
               f"{'met' if all(pct(*total[k]) >= TARGET_PCT for k in ('line', 'branch')) else 'MISSED'}")
    out.append("")
    out.append("Cover points")
    out.append(f"  {'bin':<64} {'hits':>10}")
    for name, hits in bins.items():
        tag = ""
        if name in bin_rule:
            tag = f"  excluded: {bin_rule[name]['reason']}"
        elif hits == 0:
            tag = "  HOLE"
        out.append(f"  {name:<64} {hits:>10}{tag}")
    hit_bins = sum(1 for h in bins.values() if h)
    out.append(f"  {hit_bins} of {len(bins)} bins hit, {len(bin_rule)} excluded, {len(holes)} holes")
    out.append("")
    out.append("Exclusions")
    for rule in rules:
        state = "stale" if rule["matched"] == 0 else f"{max(rule['matched'], 0)} points"
        if rule["matched_hit"]:
            state += f", {rule['matched_hit']} of them hit"
        kind = rule["kind"] + (":" + rule["comment"] if rule["comment"] else "")
        out.append(f"  {rule['file']} | {kind} | {rule['pattern']} | {state} | {rule['reason']}")
    if not rules:
        out.append("  none")
    out.append("")
    for note in notes:
        out.append(f"Note: {note}")
    if misses:
        out.append("Targets missed")
        out.extend(f"  {m}" for m in misses)
    if holes:
        out.append("Cover holes")
        out.extend(f"  {h} ({bin_src.get(h, '')})" for h in holes)
    for f in failures.items:
        out.append(f"Error: {f}")
    passed = not misses and not holes and not failures.items
    out.append("")
    out.append("coverage: PASSED" if passed else
               f"coverage: FAILED ({len(misses)} targets missed, {len(holes)} cover holes, "
               f"{len(failures.items)} errors)")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as fh:
        fh.write(text)

    # List every missed RTL point with its source line
    with open(os.path.join(args.out, "missed.txt"), "w") as fh:
        for point in sorted(code.values(), key=lambda p: (p["file"], p["line"], p["kind"])):
            if point["hits"]:
                continue
            tag = f" [excluded: {point['excluded']['reason']}]" if point["excluded"] else ""
            fh.write(f"{point['file']}:{point['line']}: {point['kind']} {point['comment']}: {point['src']}{tag}\n")
    print(text, end="")
    print(f"coverage: report in {os.path.join(args.out, 'report.txt')}, missed points in "
          f"{os.path.join(args.out, 'missed.txt')}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
