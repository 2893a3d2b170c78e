#!/usr/bin/env python3
# Mutant draw
#
# Draws RTL lines with shuf and gives each one fault from a fixed operator list.
# The rows are deliberate test bugs for the mutant run, applied to a copy of
# rtl/ only. New rows are appended to the table; existing rows are never
# changed, so a later draw only adds rows.

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Unit, file pattern and share of the draw
UNITS = [
    ("droop_fe", r"kpc_droop_fe\.sv", 2),
    ("droop_resp", r"kpc_droop_resp\.sv", 2),
    ("ramp_lim", r"kpc_ramp_lim\.sv", 2),
    ("droop_pred", r"kpc_droop_pred\.sv", 3),
    ("pwr_est", r"kpc_pwr_est\w*\.sv", 3),
    ("cur_lim", r"kpc_cur_lim\w*\.sv", 3),
    ("therm", r"kpc_therm\w*\.sv", 2),
    ("alloc", r"kpc_alloc\w*\.sv", 4),
    ("pi", r"kpc_pi\.sv", 3),
    ("dvfs_seq", r"kpc_dvfs_\w+\.sv", 3),
    ("cfg", r"kpc_cfg\w*\.sv", 3),
    ("telem", r"kpc_telem\.sv", 3),
    ("d2d", r"kpc_d2d\w*\.sv", 3),
]

OPERATORS = ["invert", "compare", "off_by_one", "drop_term", "stuck"]

CONTROL_RE = re.compile(
    r"\bif \(|==|!=|[^<]<[^<=]|[^>]>[^>=]|>=|"
    r"\b\w*(state|phase)\w*_q\s*<=|<= (St|Phase|Ring|Cap)[A-Z]|"
    r"\b\w*(req|ack|lock|valid|ready|busy|done|start|hold|grant|enable)\w*|\w+_en\b")
SKIP_RE = re.compile(
    r"^\s*(//|`|logic\b|localparam|parameter|typedef|input|output|import|module|endmodule|"
    r"function|endfunction|task|endtask|for \(|case|unique case|endcase|default:|begin|end\b|"
    r"end else|always|assert|assume|cover|a_\w+|\.\w+\s*\()")


def rtl_lines(path):
    """Candidate lines of one file: logic before the assertions, outside reset branches."""
    lines = open(path).read().split("\n")
    picks = []
    in_reset = False
    reset_indent = 0
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or stripped == "// Assertions":
            break
        indent = len(text) - len(text.lstrip())
        if re.search(r"if \(!rst_ni\)", text):
            in_reset = True
            reset_indent = indent
            continue
        if in_reset:
            if indent <= reset_indent and stripped.startswith("end"):
                in_reset = False
            continue
        if not stripped or SKIP_RE.match(text):
            continue

        # Skip lint sinks, which drive nothing
        if re.match(r"\s*assign unused_", text):
            continue
        if "<=" not in text and "=" not in text and not stripped.startswith("if ("):
            continue
        if stripped.endswith(",") or stripped.endswith("("):
            continue
        picks.append((number, text))
    return picks


def balanced_end(text, start):
    """Index just past the operand that starts at text[start]."""
    depth = 0
    i = start
    while i < len(text):
        ch = text[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            if depth == 0:
                return i
            depth -= 1
        elif depth == 0 and (ch in ";?:," or text.startswith(" ", i)):
            return i
        i += 1
    return i


def mutate(text, operator):
    """New text for one operator, or None when the operator does not apply."""
    if operator == "invert":
        match = re.search(r"\bif \(", text)
        if match:
            open_at = match.end() - 1
            close_at = balanced_end(text, open_at + 1)
            if close_at < len(text) and text[close_at] == ")":
                cond = text[open_at + 1:close_at]
                return text[:open_at + 1] + "!(" + cond + ")" + text[close_at:]
        match = re.search(r"(=\s+)([^;?]+?)(\s+\?\s)", text)
        if match and "<=" not in match.group(2):
            return text[:match.start(2)] + "!(" + match.group(2) + ")" + text[match.end(2):]
        return None
    if operator == "compare":
        statement = re.sub(r"^\s*\w+:\s*", "", text)
        is_nba = "<=" in statement and not re.match(r"\s*(if|assign)\b", statement)
        body_at = text.find("<=") + 2 if is_nba else 0
        body = text[body_at:]
        swaps = [(" == ", " != "), (" != ", " == "), (" >= ", " > "), (" <= ", " < "),
                 (" > ", " >= "), (" < ", " <= ")]
        best = None
        for old, new in swaps:
            at = body.find(old)
            if at >= 0 and (best is None or at < best[0]):
                best = (at, old, new)
        if best is None:
            return None
        at, old, new = best
        return text[:body_at] + body[:at] + new + body[at + len(old):]
    if operator == "off_by_one":
        for match in re.finditer(r"(\d+)'[dh]([0-9a-fA-F]+)|(?<![\w'\[:])(\d+)(?![\w'\]:])", text):
            if match.group(1):
                width = int(match.group(1))
                base = 16 if "'h" in match.group(0) else 10
                value = int(match.group(2), base)
                value = value - 1 if value + 1 >= (1 << width) else value + 1
                literal = f"{width}'{'h' if base == 16 else 'd'}{value:{'x' if base == 16 else 'd'}}"
                return text[:match.start()] + literal + text[match.end():]
            value = int(match.group(3))
            return text[:match.start()] + str(value + 1) + text[match.end():]
        match = re.search(r"\[(\w+)\]", text)
        if match and not match.group(1).isdigit():
            return text[:match.start()] + "[" + match.group(1) + " + 1]" + text[match.end():]
        return None
    if operator == "drop_term":
        body_at = max(text.find("<="), text.find(" = ")) + 2
        for op in (" && ", " || ", " + ", " - ", " | ", " & ", " ^ "):
            at = text.find(op, body_at)
            if at < 0:
                continue
            end = balanced_end(text, at + len(op))
            if end > at + len(op):
                return text[:at] + text[end:]
        return None
    if operator == "stuck":
        match = re.match(r"^(\s*[\w\[\]\.\s:+-]+?\s(<=|=)\s)(.+);\s*$", text)
        if not match or match.group(1).strip().startswith("if"):
            return None
        value = match.group(3).strip()
        stuck = "'1" if value in ("'0", "1'b0", "0") else "'0"
        # An enum constant has no stuck value that both builds and differs
        if re.fullmatch(r"[A-Z][A-Za-z0-9]*", value):
            return None
        return match.group(1) + stuck + ";"
    raise ValueError(operator)


def changed_lines(path, commit):
    """Line numbers of path that git shows as added or changed since commit."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", commit, "--", path],
                          check=True, capture_output=True, text=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def shuf_pick(items, count, seed):
    """Pick count items with shuf and a fixed random source."""
    if not items or count == 0:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed + "\n") * 200000)
        source_name = source.name
    try:
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_name}"],
                             input="\n".join(str(i) for i in range(len(items))) + "\n",
                             capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source_name)
    return [items[int(i)] for i in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--seed", default="kaimai-pcc")
    parser.add_argument("--unit", help="draw only for this unit")
    parser.add_argument("--count", type=int, default=0, help="rows to add for --unit")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only lines added or changed since this commit")
    args = parser.parse_args()

    existing = []
    removed = []
    if os.path.exists(args.table):
        lines = open(args.table).read().split("\n")
        existing = [l for l in lines if l and not l.startswith("#")]
        removed = [l[len("# removed\t"):] for l in lines if l.startswith("# removed\t")]
    taken = {tuple(l.split("\t")[2:4]) for l in existing + removed}
    next_id = len(existing) + len(removed) + 1
    rows = []
    files = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl")) if f.endswith(".sv"))
    round_up = True

    for unit, pattern, share in UNITS:
        if args.count:
            share = args.count if unit == args.unit else 0
        if share == 0:
            continue
        control, data = [], []
        for name in files:
            if not re.fullmatch(pattern, name):
                continue
            changed = changed_lines("rtl/" + name, args.changed_since) if args.changed_since else None
            for number, text in rtl_lines(os.path.join(ROOT, "rtl", name)):
                if ("rtl/" + name, str(number)) in taken:
                    continue
                if changed is not None and number not in changed:
                    continue
                (control if CONTROL_RE.search(text) else data).append((name, number, text))

        # Split each share evenly, odd shares alternating, so half the rows are control
        want_control = (share + 1) // 2 if round_up else share // 2
        if share % 2:
            round_up = not round_up
        print(f"draw: {unit}: {len(control)} control and {len(data)} other lines, "
              f"drawing {want_control} and {share - want_control}")

        for kind, pool, want in (("control", control, want_control),
                                 ("data", data, share - want_control)):
            drawn = 0
            for name, number, text in shuf_pick(pool, len(pool), args.seed + unit + kind):
                if drawn == want:
                    break
                for k in range(len(OPERATORS)):
                    operator = OPERATORS[(next_id + k) % len(OPERATORS)]
                    new = mutate(text, operator)
                    if new is not None and new != text:
                        break
                else:
                    continue
                rows.append([f"M{next_id:02d}", unit, "rtl/" + name, str(number), kind, operator,
                             text.strip(), new.strip(), "TBD"])
                next_id += 1
                drawn += 1
            if drawn < want:
                print(f"draw: FAILED, {unit} has only {drawn} {kind} lines that take a fault")
                return 1

    with open(args.table, "a") as table:
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"draw: {len(rows)} rows added to {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
