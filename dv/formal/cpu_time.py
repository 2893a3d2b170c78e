#!/usr/bin/env python3
"""CPU time of a process tree"""
import ctypes
import os
import resource
import signal
import subprocess
import sys

PR_SET_CHILD_SUBREAPER = 36


def main():
    out_path = sys.argv[1]
    command = sys.argv[2:]

    # Adopt orphaned solvers so that their CPU time is counted here
    libc = ctypes.CDLL(None, use_errno=True)
    libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)

    child = subprocess.Popen(command)
    code = child.wait()

    # Stop anything the command left running, then reap it
    while True:
        try:
            pid, _ = os.waitpid(-1, os.WNOHANG)
        except ChildProcessError:
            break
        if pid == 0:
            for entry in os.listdir("/proc"):
                if entry.isdigit():
                    try:
                        with open(f"/proc/{entry}/stat") as stat:
                            if int(stat.read().rsplit(")", 1)[1].split()[1]) == os.getpid():
                                os.kill(int(entry), signal.SIGKILL)
                    except (OSError, ValueError, IndexError):
                        pass
            try:
                os.waitpid(-1, 0)
            except ChildProcessError:
                break

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(out_path, "w") as out:
        out.write(f"{usage.ru_utime + usage.ru_stime:.1f}\n")
    sys.exit(code)


if __name__ == "__main__":
    main()
