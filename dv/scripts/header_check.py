#!/usr/bin/env python3
# Register header check against the register tables of the specification

import os
import re
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
SPEC = os.path.join(ROOT, "doc", "spec", "registers.rst")
HEADER = os.path.join(ROOT, "sw", "kpc_regs.h")
PKG = os.path.join(ROOT, "rtl", "kpc_pkg.sv")

errors = []


def fail(msg):
    errors.append(msg)
    print("header: ERROR " + msg)


# Spec tables

def read_tables(path):
    """Return (section title, rows) for every list-table, rows as lists of cell strings."""
    lines = open(path).read().split("\n")
    tables = []
    section = ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"[=~\-]{3,}", lines[i + 1]) and line.strip():
            section = line.strip()
        if line.startswith(".. list-table::"):
            i += 1
            while i < len(lines) and re.match(r"\s+:", lines[i]):
                i += 1
            rows = []
            while i < len(lines) and (lines[i].strip() == "" or lines[i].startswith("   ")):
                text = lines[i]
                m_row = re.match(r"   \* - ?(.*)$", text)
                m_cell = re.match(r"     - ?(.*)$", text)
                if m_row:
                    rows.append([m_row.group(1).strip()])
                elif m_cell:
                    rows[-1].append(m_cell.group(1).strip())
                elif text.strip():
                    if not rows or not text.startswith("       "):
                        fail("unparsed table line in %s: %r" % (section, text))
                    else:
                        rows[-1][-1] = (rows[-1][-1] + " " + text.strip()).strip()
                i += 1
            tables.append((section, rows))
            continue
        i += 1
    return tables


def parse_fields(text, where):
    """Split '[5:0] THR1, [13:8] THR2' into (name, msb, lsb); every character must be used."""
    fields = []
    rest = text.strip()
    pattern = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)(\[\d+:\d+\])?\s*(,\s*|$)")
    while rest:
        m = pattern.match(rest)
        if not m:
            fail("unparsed field list of %s: %r" % (where, text))
            return []
        msb = int(m.group(1))
        lsb = int(m.group(2)) if m.group(2) is not None else msb
        if msb < lsb or msb > 31:
            fail("bad field range in %s: %r" % (where, text))
        fields.append((m.group(3), msb, lsb))
        rest = rest[m.end():]
    if not fields:
        fail("no fields in %s" % where)
    return fields


def eval_addr(expr, env, where):
    if not re.fullmatch(r"[0-9A-Fa-fx+*() a-z]+", expr):
        fail("unparsed address of %s: %r" % (where, expr))
        return None
    try:
        return int(eval(expr, {"__builtins__": {}}, env))
    except Exception as exc:  # noqa: BLE001
        fail("address of %s does not evaluate (%s): %r" % (where, exc, expr))
        return None


def spec_variables(expr):
    names = []
    for name in re.findall(r"\b([a-z])\b", re.sub(r"0x[0-9A-Fa-f]+", "", expr)):
        if name not in names:
            names.append(name)
    return names


ACCESS = {"RW", "RO", "W1C", "RW Sh"}

tables = read_tables(SPEC)
by_section = {}
for section, rows in tables:
    by_section.setdefault(section, []).append(rows)

for needed in ("Register map", "Global block", "Domain block", "Sensor, core and table blocks",
               "Partition page", "Interrupt status bits"):
    if needed not in by_section:
        fail("specification has no table under %r" % needed)
if errors:
    sys.exit(1)

# Blocks: base, size, stride and instance ranges
BLOCK_KEYS = {"Global": "GLOB", "Sensor": "SENSOR", "Domain": "DOM", "Core": "CORE",
              "Event": "WEIGHT", "V/F": "VF", "Leakage": "LEAK", "Baseline": "BASELINE",
              "Telemetry": "COUNTER", "Partition": "PART"}
ranges = {}
blocks = {}
block_rows = by_section["Register map"][0]
if block_rows[0][:3] != ["Block", "Range", "Instance address"]:
    fail("block table header %r" % block_rows[0])
for row in block_rows[1:]:
    if len(row) != 3:
        fail("unparsed block row %r" % row)
        continue
    name, span, inst = row
    key = BLOCK_KEYS.get(name.split()[0])
    m = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", span)
    if key is None or m is None:
        fail("unparsed block row %r" % row)
        continue
    for var, lo, hi in re.findall(r"\b([a-z]) \((\d+) to (\d+)\)", name):
        ranges[var] = range(int(lo), int(hi) + 1)
    base = int(m.group(1), 16)
    blocks[key] = {"BASE": base, "SIZE": int(m.group(2), 16) - base + 1}
    if inst:
        variables = spec_variables(inst)
        env = {v: 0 for v in variables}
        env["offset"] = 0
        start = eval_addr(inst, env, name)
        if start != base:
            fail("block %s: instance 0 at 0x%X, range starts at 0x%X" % (name, start or 0, base))
        # Stride of the outer instance: first variable whose step is not one word
        for var in variables:
            if var == "offset":
                continue
            env1 = dict(env, **{var: 1})
            step = eval_addr(inst, env1, name) - start
            if step != 4:
                blocks[key]["STRIDE"] = step
                break
# Variables named in the block column without a range take the range of the same letter
for var in ("d",):
    if var not in ranges:
        fail("no instance range for %s in the block table" % var)

expected = {}  # macro text -> (value, description, required)


def expect(name, value, what, required=True):
    if name in expected and expected[name][0] != value:
        if not expected[name][2]:
            del expected[name]
        elif not required:
            return
        else:
            fail("two spec items map to %s (%s, %s)" % (name, expected[name][1], what))
            return
    expected[name] = (value, what, required)


for key, values in blocks.items():
    for item, value in values.items():
        expect("KPC_BLK_%s_%s" % (key, item), value, "block %s %s" % (key, item.lower()))


def expect_fields(prefix, reg, fields):
    for field, msb, lsb in fields:
        stem = "KPC_%s%s" % (prefix, reg) if field == reg else "KPC_%s%s_%s" % (prefix, reg, field)
        what = "%s%s.%s [%d:%d]" % (prefix, reg, field, msb, lsb)
        if msb == lsb:
            expect(stem, 1 << lsb, what)
        else:
            expect(stem + "_MASK", ((1 << (msb + 1)) - 1) & ~((1 << lsb) - 1), what)
            expect(stem + "_SHIFT", lsb, what, required=lsb != 0)


def expect_reset(prefix, reg, reset, fields, where):
    """Reset values given as numbers; a reset written as a rule needs a macro with arguments."""
    name = "KPC_RST_%s%s" % (prefix, reg)
    try:
        value = int(reset, 0)
    except ValueError:
        expect(name, None, "reset of %s (%s)" % (where, reset), required=False)
        return
    bits = 0
    for _, msb, lsb in fields:
        bits |= ((1 << (msb + 1)) - 1) & ~((1 << lsb) - 1)
    if value & ~bits:
        fail("reset of %s sets bits outside its fields: %s" % (where, reset))
    expect(name, value, "reset of %s" % where, required=False)


def register_rows(section, first_col, prefix, base, instance_var):
    rows = by_section[section][0]
    header = rows[0]
    if header[:6] != [first_col, "Name", "Fields", "Access", "Reset", "Description"]:
        fail("%s table header %r" % (section, header))
        return
    count = 0
    for row in rows[1:]:
        if len(row) != 6:
            fail("unparsed row in %s: %r" % (section, row))
            continue
        offset, name, fields_text, access, reset, _ = row
        where = "%s %s" % (section, name)
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name) or access not in ACCESS:
            fail("unparsed row in %s: %r" % (section, row[:5]))
            continue
        fields = parse_fields(fields_text, where)
        expect_fields(prefix, name, fields)
        expect_reset(prefix, name, reset, fields, where)
        count += 1
        if instance_var is None and base is not None:
            addr = eval_addr(offset, {}, where)
            if addr is not None:
                expect("KPC_%s%s" % (prefix, name), base + addr, where)
        elif base is not None:
            off = eval_addr(offset, {}, where)
            if off is None:
                continue
            for n in ranges[instance_var]:
                expect("KPC_%s%s(%d)" % (prefix, name, n), base + blocks_stride(prefix) * n + off,
                       "%s %s=%d" % (where, instance_var, n))
        else:
            variables = spec_variables(offset)
            if not variables:
                fail("no instance variable in %s: %r" % (where, offset))
                continue
            for var in variables:
                if var not in ranges:
                    fail("no range for %s in %s" % (var, where))
            grid = [{}]
            for var in variables:
                grid = [dict(g, **{var: n}) for g in grid for n in ranges.get(var, [])]
            for env in grid:
                addr = eval_addr(offset, env, where)
                args = ", ".join(str(env[v]) for v in variables)
                expect("KPC_%s(%s)" % (name, args), addr, "%s %s" % (where, args))
    print("header: %d registers in %s" % (count, section))


def blocks_stride(prefix):
    return blocks["DOM" if prefix == "DOM_" else "PART"]["STRIDE"]


register_rows("Global block", "Offset", "", blocks["GLOB"]["BASE"], None)
register_rows("Domain block", "Offset", "DOM_", blocks["DOM"]["BASE"], "d")
register_rows("Sensor, core and table blocks", "Address", "", None, None)
register_rows("Partition page", "Offset", "PART_", blocks["PART"]["BASE"], "p")

# Interrupt bits, matched to the causes by keyword
IRQ_WORDS = {"WARN": "warn", "TRIP": "trip", "FAULT": "Faulted", "PROCHOT": "PROCHOT",
             "PEAK": "Peak", "SUSTAINED": "Sustained", "OVERRUN": "overrun",
             "OVERSUB": "oversubscription", "MAP_ERROR": "not in use", "TIMEOUT": "timeout",
             "LINK_LOST": "Link lost", "SILENT": "Peer silent", "SOCK_OVERSUB": "Guaranteed claims"}
irq_rows = by_section["Interrupt status bits"][0]
for row in irq_rows[1:]:
    if len(row) != 2 or not row[0].isdigit():
        fail("unparsed interrupt row %r" % row)
        continue
    names = [n for n, w in IRQ_WORDS.items() if w in row[1]]
    if len(names) != 1:
        fail("interrupt cause %r matches %s" % (row[1], names or "no header name"))
        continue
    expect("KPC_IRQ_" + names[0], 1 << int(row[0]), "interrupt bit " + row[0])

# Header macros

header_text = open(HEADER).read()
defined = {}
for m in re.finditer(r"^#define\s+(KPC_\w+)(\([^)]*\))?", header_text, re.M):
    defined[m.group(1)] = m.group(2)

# Macros that carry no register address, field or block, named by prefix
NOT_MAP = ("KPC_REGS_H", "KPC_BIT", "KPC_FIELD", "KPC_REQ_", "KPC_NUM_", "KPC_POLICY_",
           "KPC_ACTION_", "KPC_ROLE_", "KPC_CNT_", "KPC_IRQ_ALL", "KPC_DOM_BASE", "KPC_PART_BASE",
           "KPC_WINDOW_CYCLES_MIN", "KPC_PERIOD_CYCLES_MIN", "KPC_SUST_WINDOW_MIN",
           "KPC_SUST_WINDOW_MAX", "KPC_ID_VALUE")

wanted = {}
for text, (value, what, required) in expected.items():
    base = text.split("(")[0]
    if base not in defined:
        if required:
            fail("%s (%s) is not in the header" % (text, what))
        continue
    if value is None:
        if defined[base] is None:
            fail("%s is a plain number but the specification gives a rule (%s)" % (base, what))
        continue
    wanted[text] = (value, what)

for name, args in defined.items():
    covered = any(t.split("(")[0] == name for t in wanted) or \
        any(t.split("(")[0] == name and v[0] is None for t, v in expected.items())
    if covered:
        continue
    if any(name == p or (p.endswith("_") and name.startswith(p)) for p in NOT_MAP):
        continue
    fail("%s%s in the header has no register, field or block in the specification" % (name, args or ""))

# Compile the header and print the macros
out_dir = sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "build", "header")
os.makedirs(out_dir, exist_ok=True)
src = os.path.join(out_dir, "print_macros.c")
exe = os.path.join(out_dir, "print_macros")
items = sorted(wanted.items())
with open(src, "w") as f:
    f.write('#include <stdio.h>\n#include "kpc_regs.h"\n\nint main(void) {\n')
    for n, (text, _) in enumerate(items):
        f.write('  printf("%%d %%lu\\n", %d, (unsigned long)(%s));\n' % (n, text))
    f.write("  return 0;\n}\n")
cmd = ["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", os.path.join(ROOT, "sw"), src, "-o", exe]
print("header: " + " ".join(cmd))
try:
    build = subprocess.run(cmd, capture_output=True, text=True)
except OSError as exc:
    fail("cannot run gcc: %s" % exc)
    print("header: FAILED")
    sys.exit(1)
if build.returncode != 0:
    fail("gcc failed:\n" + build.stderr)
    print("header: FAILED")
    sys.exit(1)
run = subprocess.run([exe], capture_output=True, text=True)
if run.returncode != 0:
    fail("macro printer exited with %d" % run.returncode)
values = {}
for line in run.stdout.splitlines():
    idx, val = line.split()
    values[int(idx)] = int(val)
if len(values) != len(items):
    fail("macro printer gave %d of %d values" % (len(values), len(items)))
for n, (text, (value, what)) in enumerate(items):
    if values.get(n) != value:
        fail("%s is 0x%X, the specification gives 0x%X (%s)" % (text, values.get(n, -1), value, what))

# Package register map against the header blocks
pkg_text = open(PKG).read()
pkg_names = {"Glob": "GLOB", "Sensor": "SENSOR", "Dom": "DOM", "Core": "CORE", "Weight": "WEIGHT",
             "Vf": "VF", "Leak": "LEAK", "Baseline": "BASELINE", "Counter": "COUNTER", "Part": "PART"}
pkg_seen = 0
for m in re.finditer(r"localparam\s+map_addr_t\s+Map(\w+?)(Base|Size|Stride)\s*=\s*16'h([0-9A-Fa-f_]+);",
                     pkg_text):
    key = pkg_names.get(m.group(1))
    if key is None:
        fail("package block Map%s%s has no header name" % (m.group(1), m.group(2)))
        continue
    header_name = "KPC_BLK_%s_%s" % (key, m.group(2).upper())
    pkg_value = int(m.group(3).replace("_", ""), 16)
    if header_name not in wanted:
        fail("package Map%s%s has no %s in the header" % (m.group(1), m.group(2), header_name))
    elif pkg_value != wanted[header_name][0]:
        fail("package Map%s%s is 0x%X, %s is 0x%X" % (m.group(1), m.group(2), pkg_value, header_name,
                                                      wanted[header_name][0]))
    pkg_seen += 1
header_blocks = [t for t in wanted if t.startswith("KPC_BLK_")]
if pkg_seen != len(header_blocks):
    fail("package names %d block values, the header %d" % (pkg_seen, len(header_blocks)))

print("header: %d macro values checked, %d package block values" % (len(items), pkg_seen))
if errors:
    print("header: FAILED with %d errors" % len(errors))
    sys.exit(1)
print("header: PASSED")
