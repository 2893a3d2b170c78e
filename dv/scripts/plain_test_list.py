#!/usr/bin/env python3
# Top-level test list reduced to named tests
# usage: plain_test_list.py <output file> <test>...

import os
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TESTS = os.path.join(ROOT, "dv", "tests")
ENV = os.path.join(ROOT, "dv", "tb")
LIST = os.path.join(TESTS, "kpc_test_list.svh")

LINE = re.compile(r"^`(KPC_TEST|KPC_INCLUDED_TEST|KPC_TEST_FILE)\((\w+)\)\s*$")
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"')
WORD = re.compile(r"[A-Za-z_]\w*")
DEFINES = [
    re.compile(r"^(?:virtual\s+)?class\s+(\w+)"),
    re.compile(r"^typedef\s+(?!class\b).*?(\w+)\s*;"),
    re.compile(r"^}\s*(\w+)\s*;"),
    re.compile(r"^(?:function|task)\s+(?:automatic\s+|static\s+)?(?:[\w:]+(?:\s*\[[^]]*\])*\s+)?(\w+)\s*[(;]"),
    re.compile(r"^(?:localparam|parameter)\b.*?(\w+)\s*="),
]


def fail(msg):
    print("plain_test_list: FAILED, " + msg)
    sys.exit(1)


def code(path):
    """Return the lines of a file without // comments."""
    with open(path) as handle:
        return [line.split("//", 1)[0].rstrip() for line in handle]


def scan(path):
    """Return the package-level names a file defines, the words it uses and the files it includes."""
    lines = code(path)
    defined = set()
    for line in lines:
        for pattern in DEFINES:
            match = pattern.match(line)
            if match:
                defined.add(match.group(1))
    used = set(WORD.findall("\n".join(lines)))
    includes = [m.group(1) for m in (INCLUDE.match(line) for line in lines) if m]
    return defined, used, includes


def main():
    if len(sys.argv) < 3:
        fail("usage: plain_test_list.py <output file> <test>...")
    out = sys.argv[1]
    wanted = sys.argv[2:]

    # Read every test file
    files = {}
    for name in sorted(os.listdir(TESTS)):
        if name.endswith(".svh") and name != "kpc_test_list.svh":
            files[name] = scan(os.path.join(TESTS, name))
    owner = {}
    for name, (defined, _, _) in files.items():
        for symbol in defined:
            owner.setdefault(symbol, name)

    # Read the list
    entries = []
    for text in open(LIST).read().splitlines():
        match = LINE.match(text)
        entries.append((match.group(1), match.group(2)) if match else (None, text))
    mapped = {name for kind, name in entries if kind in ("KPC_TEST", "KPC_INCLUDED_TEST")}
    for test in wanted:
        if test not in mapped:
            fail("test %s is not in %s" % (test, os.path.relpath(LIST, ROOT)))
        if test not in owner:
            fail("no file of %s defines class %s" % (os.path.relpath(TESTS, ROOT), test))

    # Collect the needed files. A file is needed when it defines a named test,
    # when a needed file includes it, or when it defines a package-level name
    # that a needed file or the environment uses. A name that only looks
    # used (in a string, say) costs compile time, never a test.
    used = set()
    for name in sorted(os.listdir(ENV)):
        if name.endswith((".sv", ".svh")):
            _, words, _ = scan(os.path.join(ENV, name))
            used |= words
    needed = set()
    pending = [owner[test] for test in wanted]
    pending += sorted({owner[word] for word in used if word in owner})
    while pending:
        name = pending.pop()
        if name in needed:
            continue
        needed.add(name)
        defined, words, includes = files[name]
        pending += [inc for inc in includes if inc in files]
        pending += sorted({owner[word] for word in words - defined if word in owner})

    # Add a file and the test files it includes, in include order
    def closure(name, seen, order=None):
        if name in seen or name not in files:
            return
        seen.add(name)
        if order is not None:
            order.append(name)
        for inc in files[name][2]:
            closure(inc, seen, order)

    # Keep the named tests, read the other needed files at their place in the list
    lines = []
    read = set()
    for kind, name in entries:
        if kind is None:
            lines.append(name)
            continue
        path = name + ".svh"
        if kind == "KPC_INCLUDED_TEST":
            if name in wanted:
                lines.append("`KPC_INCLUDED_TEST(%s)" % name)
            continue
        if kind == "KPC_TEST" and name in wanted:
            lines.append("`KPC_TEST(%s)" % name)
            closure(path, read)
            continue
        if path in needed:
            lines.append("`KPC_TEST_FILE(%s)" % name)
            closure(path, read)
            continue

        # A dropped file may include needed helpers that nothing else reads
        reach = []
        closure(path, set(), reach)
        for inc in reach:
            if inc in needed and inc not in read:
                lines.append("`KPC_TEST_FILE(%s)" % inc[:-len(".svh")])
                closure(inc, read)
    missing = sorted(needed - read)
    if missing:
        fail("needed files reached by no line of the list: " + " ".join(missing))

    # Rewrite the list only when it changes, so that make rebuilds only then
    text = "// Reduced to: " + " ".join(wanted) + "\n" + "\n".join(lines) + "\n"
    if os.path.exists(out) and open(out).read() == text:
        return
    os.makedirs(os.path.dirname(os.path.abspath(out)), exist_ok=True)
    with open(out, "w") as handle:
        handle.write(text)
    print("plain_test_list: %d tests, %d of %d test files in %s" % (len(wanted), len(needed), len(files), out))


if __name__ == "__main__":
    main()
