#!/usr/bin/env bash
# Test runner functions

# Pass a run only on exit code 0, a TEST PASSED line and no TEST FAILED line
# usage: test_passed <exit code> <log>
test_passed() {
  [ "$1" -eq 0 ] && grep -q "TEST PASSED" "$2" && ! grep -q "TEST FAILED" "$2"
}

# Sum the user and system time of the finished children of the calling shell
# into REPLY, in seconds
# usage: cpu_seconds <scratch file>
# Call it in the shell that ran the command, never in a pipe or $( ), where
# times would see a fresh subshell with no children.
cpu_seconds() {
  times > "$1"
  REPLY=$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      total += part[1] * 60 + part[2]
    }
    printf "%.1f", total
  }' "$1")
  rm -f "$1"
}
export -f test_passed cpu_seconds
