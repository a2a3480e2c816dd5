#!/usr/bin/env python3
import math
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
PHYSICAL_CELLS = ("Fill cell", "Tap cell")


def fail(message):
    sys.exit(f"pnr: FAILED, {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"no {path}")
    return open(path).read()


def section(text, start, end, path):
    """Lines between a heading line and the first line that matches end."""
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if re.match(start, line):
            body = []
            for line in lines[index + 1:]:
                if re.match(end, line):
                    return body
                body.append(line)
            fail(f"the section '{start}' of {path} has no end")
    fail(f"no section '{start}' in {path}")


def cells(log, path):
    """Standard cells of the cell type report, without fill and tap cells."""
    counts, total = {}, None
    for line in section(log, r"^Cell type report:", r"^Report metrics stage 6", path):
        row = re.match(r"^  (\S.*?)\s+(\d+)\s+([\d.]+)$", line)
        if not row:
            fail(f"unparsed line in the cell type report of {path}: {line!r}")
        if row.group(1) == "Total":
            total = int(row.group(2))
        else:
            counts[row.group(1)] = int(row.group(2))
    if total is None or total != sum(counts.values()):
        fail(f"the cell type report of {path} does not add up to its total")
    return total - sum(counts.get(name, 0) for name in PHYSICAL_CELLS)


def design_area(log, path):
    body = [line for line in section(log, r"^finish report_design_area$", r"^\S+\.tcl$|^source ", path)
            if line.strip() and not line.startswith("---")]
    if len(body) != 1:
        fail(f"unparsed lines in the design area report of {path}: {body!r}")
    area = re.match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", body[0])
    if not area:
        fail(f"unparsed line in the design area report of {path}: {body[0]!r}")
    return float(area.group(1)), float(area.group(2))


def corner_report(text, path):
    """Worst slack by corner and check, and the unrouted net count, of the sign-off hook."""
    slack, unrouted = {}, None
    for number, line in enumerate(text.splitlines(), 1):
        corner = re.match(r"^corner (\S+) (setup|hold) worst slack (\S+)$", line)
        routing = re.match(r"^unrouted nets (\d+)$", line)
        if corner:
            try:
                value = float(corner.group(3))
            except ValueError:
                fail(f"unparsed slack at {path} line {number}: {line!r}")
            if not math.isfinite(value) or abs(value) > 1e9:
                fail(f"no timed path for {corner.group(2)} at corner {corner.group(1)} in {path}")
            slack[corner.group(1), corner.group(2)] = value
        elif routing:
            unrouted = int(routing.group(1))
        else:
            fail(f"unparsed line at {path} line {number}: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                fail(f"no {check} slack at corner {corner} in {path}")
    if unrouted is None:
        fail(f"no unrouted net count in {path}")
    return slack, unrouted


def drc_count(log, log_path, drc_report):
    """Violations after the detailed router's last iteration, checked against its DRC report."""
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", log, re.M)
    if not counts:
        fail(f"no violation count in {log_path}")
    listed = len(re.findall(r"^\s*violation type:", drc_report, re.M))
    return max(int(counts[-1]), listed)


def port_delays(netlist, sdc, unit, netlist_path):
    """Ports with a minimum and a maximum delay of their own, and every port but the clock."""
    header = re.search(r"^module " + re.escape(unit) + r" \((.*?)\);", netlist, re.M | re.S)
    if not header:
        fail(f"no module {unit} in {netlist_path}")
    body = netlist[header.end():].split("endmodule", 1)[0]
    ports = []
    for direction, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);$", body, re.M):
        if name == "clk":
            continue
        if high:
            step = 1 if int(high) >= int(low) else -1
            ports += [(direction, f"{name}[{bit}]") for bit in range(int(low), int(high) + step, step)]
        else:
            ports.append((direction, name))
    delays = set()
    for kind, bound, port in re.findall(
            r"^set_(input|output)_delay \S+ -clock \[get_clocks \{io_clock\}\] -(min|max) -add_delay "
            r"\[get_ports \{(.+?)\}\]$", sdc, re.M):
        delays.add((kind, bound, port))
    separate = [port for direction, port in ports
                if (direction, "min", port) in delays and (direction, "max", port) in delays]
    return len(separate), len(ports)


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME [DESIGN_NAME]")
    home, nickname = sys.argv[1:3]
    unit = sys.argv[3] if len(sys.argv) == 4 else nickname
    logs = f"{home}/logs/{PLATFORM}/{nickname}/base"
    reports = f"{home}/reports/{PLATFORM}/{nickname}/base"
    results = f"{home}/results/{PLATFORM}/{nickname}/base"

    # FIGURES
    final_log = read(f"{logs}/6_report.log")
    standard_cells = cells(final_log, f"{logs}/6_report.log")
    area, utilization = design_area(final_log, f"{logs}/6_report.log")
    slack, unrouted = corner_report(read(f"{reports}/6_corners.rpt"), f"{reports}/6_corners.rpt")
    violations = drc_count(read(f"{logs}/5_2_route.log"), f"{logs}/5_2_route.log",
                           read(f"{reports}/5_route_drc.rpt"))
    separate, ports = port_delays(read(f"{results}/6_final.v"), read(f"{results}/6_final.sdc"),
                                  unit, f"{results}/6_final.v")

    print(f"{unit} cells {standard_cells}")
    print(f"{unit} area {area:g} um2")
    print(f"{unit} utilization {utilization:g} %")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            print(f"{unit} {corner} worst {check} slack {slack[corner, check]:+.1f} ps")
    print(f"{unit} router DRC violations {violations}")
    print(f"{unit} unrouted nets {unrouted}")
    print(f"{unit} ports with separate minimum and maximum delays {separate} of {ports}")

    # CHECKS
    failures = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if slack[corner, check] < 0:
                failures.append(f"negative {check} slack at corner {corner}")
    if violations:
        failures.append(f"{violations} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if separate != ports or not ports:
        failures.append(f"{ports - separate} ports without separate minimum and maximum delays")
    for failure in failures:
        print(f"pnr: FAILED, {unit}: {failure}")
    if failures:
        sys.exit(1)
    print(f"pnr: {unit} passed")


if __name__ == "__main__":
    main()
