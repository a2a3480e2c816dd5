#!/usr/bin/env python3
import glob
import re
import sys

from timing_summary import module_map, module_of


def output_nets(netlist, pins):
    """Net on each cell pin, for the cells that the paths pass through."""
    wanted = {}
    for pin in pins:
        instance, port = pin.rsplit("/", 1)
        wanted.setdefault(instance, set()).add(port)
    nets, instance = {}, None
    for line in open(netlist):
        header = re.match(r"^  \S+ \\?(\S+) \($", line)
        if header:
            instance = header.group(1) if header.group(1) in wanted else None
        elif instance:
            connection = re.match(r"^\s+\.(\w+)\((.*)\)", line)
            if connection and connection.group(1) in wanted[instance]:
                nets[instance + "/" + connection.group(1)] = connection.group(2).strip()
    return nets


def run_log(home):
    """Wall time and peak memory of the synthesis steps."""
    seconds, peak = 0.0, 0
    for log in sorted(glob.glob(f"{home}/logs/*/*/base/1_*.log")):
        match = re.search(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB", open(log).read())
        if not match:
            sys.exit(f"paths: FAILED, no run time in {log}")
        step = 0.0
        for part in match.group(1).split(":"):
            step = step * 60 + float(part)
        seconds += step
        peak = max(peak, int(match.group(2)))
    return seconds, peak


def paths(report):
    """Startpoint, endpoint, slack and the pins of each path in the report's paths section."""
    section = report.split("== paths\n", 1)[1].split("== end", 1)[0]
    for block in re.split(r"\n(?=Startpoint: )", section):
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack ", block, re.M)
        if not (start and end and slack):
            continue
        arrival = block.split("data arrival time", 1)[0]
        pins = re.findall(r"[\^v] (\S+) \(([^)]+)\)", arrival)
        yield start.group(1), end.group(1), float(slack.group(1)), pins


def main(home, unit):
    base = f"{home}/results/asap7/{unit}/base"
    modules = module_map(f"{base}/1_1_yosys_instances.txt", unit)
    stat = open(f"{home}/reports/asap7/{unit}/base/synth_stat.txt").read()
    report = open(f"{home}/timing.rpt").read()
    # A hierarchical run lists each module alone first, so the unit's totals are
    # taken from the design hierarchy section when there is one.
    hierarchy = stat.split("=== design hierarchy ===", 1)
    if len(hierarchy) == 2:
        cells = re.search(r"^\s+(\d+)\s+\S+\s+" + re.escape(unit) + r"$", hierarchy[1], re.M)
        area = re.search(r"^\s+Chip area for top module .*: ([\d.]+)", hierarchy[1], re.M)
    else:
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
        area = re.search(r"^\s+Chip area for (?:top )?module .*: ([\d.]+)", stat, re.M)
    wns = re.search(r"^worst slack max (-?[\d.]+)", report, re.M)
    tns = re.search(r"^tns max (-?[\d.]+)", report, re.M)
    if not (cells and area and wns and tns and "== paths\n" in report and "== end" in report):
        sys.exit("paths: FAILED, unparsed synthesis or timing report")
    failing = len(re.findall(r"\(VIOLATED\)$", report.split("== endpoints", 1)[1].split("== paths", 1)[0], re.M))
    seconds, peak = run_log(home)
    # Ten worst paths over both clocks
    found = sorted(paths(report), key=lambda path: path[2])[:10]
    if not found:
        sys.exit("paths: FAILED, no path in the timing report")
    nets = output_nets(f"{base}/1_2_yosys.v", [pin for path in found for pin, _ in path[3] if "/" in pin])

    print(f"{unit}, synthesized alone at full size and timed at the slow corner at 575 MHz")
    print(f"cells {int(cells.group(1))}, area {float(area.group(1)):.0f} um2")
    print(f"synthesis {seconds / 60:.1f} min, peak memory {peak / 1048576:.2f} GB")
    print(f"worst setup slack {float(wns.group(1)):.1f} ps, total negative slack {float(tns.group(1)):.1f} ps, "
          f"{failing} failing endpoints")
    for rank, (start, end, slack, pins) in enumerate(found, 1):
        depth = sum(1 for pin, cell in pins if cell not in ("in", "out") and pin.rsplit("/", 1)[0] not in (start, end))
        chain = []
        for pin, cell in pins:
            if cell in ("in", "out"):
                module = f"{unit} port"
            elif pin.rsplit("/", 1)[0] in (start, end):
                module = module_of(pin, modules)
            elif nets.get(pin, "_").lstrip("\\").startswith("_"):
                continue
            else:
                module = module_of(nets[pin], modules)
            if not chain or chain[-1] != module:
                chain.append(module)
        print(f"\n{rank:2d}  slack {slack:.1f} ps, logic depth {depth}")
        print(f"    from {start}")
        print(f"    to   {end}")
        print(f"    via  {' > '.join(chain)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
