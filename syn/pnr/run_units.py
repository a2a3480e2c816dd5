#!/usr/bin/env python3
import os
import re
import subprocess
import sys
import time

INSTANCE = re.compile(r"^  \S+ \S+ \($", re.M)


def cells(path):
    with open(path) as netlist:
        return len(INSTANCE.findall(netlist.read()))


def main():
    if len(sys.argv) not in (5, 6) or sys.argv[5:] not in ([], ["largest"], ["smallest"]):
        sys.exit("usage: run_units.py UNITS_DIR OUT_DIR JOBS MEMORY_GB [largest|smallest]")
    smallest = sys.argv[5:] == ["smallest"]
    units_dir, out, jobs, memory = sys.argv[1], sys.argv[2], int(sys.argv[3]), float(sys.argv[4])
    names = open(f"{units_dir}/units.txt").read().split()
    if not names:
        sys.exit("pnr: FAILED, the split gave no unit")

    # MEMORY ESTIMATE
    # The detailed router sets the peak, about 0.2 GB a thousand cells with a
    # floor of 2 GB. Units start largest first, which ends the whole run
    # soonest, or smallest first, which finishes the most units soonest, while
    # the estimates of the running units fit in the memory given.
    size = {name: cells(f"{units_dir}/{name}.v") for name in names}
    need = {name: max(2.0, 0.2 * size[name] / 1000) for name in names}
    waiting = sorted(names, key=lambda name: size[name] if smallest else -size[name])
    running = {}
    while waiting or running:
        for name, (process, begin) in list(running.items()):
            if process.poll() is not None:
                del running[name]
                print(f"{name}: ended after {(time.time() - begin) / 60:.0f} min", flush=True)
        used = sum(need[name] for name in running)
        for name in list(waiting):
            if len(running) >= jobs:
                break
            if running and used + need[name] > memory:
                continue
            waiting.remove(name)
            used += need[name]
            print(f"{name}: started, {size[name]} cells", flush=True)
            log = open(f"{out}/{name}.run", "w")
            running[name] = (subprocess.Popen(
                ["make", "--no-print-directory", f"pnr-run-{name}"],
                stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL), time.time())
        time.sleep(10)


if __name__ == "__main__":
    main()
