#!/usr/bin/env python3
"""Run a simulation on one processor that no other simulation holds.

Poppy keeps a second thread busy beside every run that may use more than one
processor, which nearly doubles the processor time of a test when runs fill
the machine. Each run is therefore held to one processor of this process's
set, locked for the run's life through a file descriptor that the simulator
inherits. When every processor is held, the run goes unpinned.
"""
import fcntl
import os
import sys
import tempfile


def main():
    command = sys.argv[1:]
    if not command:
        print("sim_cpu.py: no command", file=sys.stderr)
        return 2
    folder = os.environ.get("SIM_CPU_LOCKS") or os.path.join(
        tempfile.gettempdir(), f"sim-cpus-{os.getuid()}")
    os.makedirs(folder, exist_ok=True)
    for cpu in sorted(os.sched_getaffinity(0)):
        handle = os.open(os.path.join(folder, str(cpu)), os.O_RDWR | os.O_CREAT, 0o666)
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            os.close(handle)
            continue
        os.set_inheritable(handle, True)
        os.sched_setaffinity(0, {cpu})
        break
    os.execvp(command[0], command)


if __name__ == "__main__":
    sys.exit(main())
