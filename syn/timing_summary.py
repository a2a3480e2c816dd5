#!/usr/bin/env python3
import re
import sys
from collections import defaultdict


def unit_of(pin):
    """The unit is the first instance name under bbk_top, or 'top' for a port."""
    name = pin.lstrip("\\")
    parts = re.split(r"[./]", name)
    return parts[0] if len(parts) > 1 and parts[0].startswith("u_") else "top"


def module_map(instance_file, top):
    """Instance path under the top to the module that synthesis kept for it."""
    modules = {"": top}
    for line in open(instance_file):
        path, module = line.split()
        if path.startswith(top + "."):
            modules[path[len(top) + 1:]] = module
    return modules


def module_of(name, modules):
    """Module of the deepest instance whose path begins a pin or net name."""
    name = name.replace("\\", "").replace("/", ".").split(" ")[0]
    best = ""
    for path in modules:
        if len(path) > len(best) and name.startswith(path + "."):
            best = path
    return modules[best]


def worst_paths(section):
    """Slack, start and end point of each path in the report's paths section."""
    found = []
    for block in re.split(r"\n(?=Startpoint: )", section.strip()):
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack ", block, re.M)
        if not (start and end and slack):
            return None
        found.append((float(slack.group(1)), start.group(1), end.group(1)))
    return found


def main(path, instance_file, top):
    try:
        text = open(path).read()
        modules = module_map(instance_file, top)
    except (OSError, ValueError) as error:
        print(f"timing: FAILED, no report or instance map ({error})")
        return 1
    sections = {}
    for match in re.finditer(r"^== (\w+)\n(.*?)(?=^== )", text, re.S | re.M):
        sections[match.group(1)] = match.group(2)
    missing = [name for name in ("summary", "endpoints", "starts", "paths") if name not in sections]
    if missing or "== end" not in text:
        print(f"timing: FAILED, report sections missing: {missing or ['end']}")
        return 1
    worst_slack = re.search(r"^worst slack max (-?[\d.]+)", sections["summary"], re.M)
    wns = re.search(r"^wns max (-?[\d.]+)", sections["summary"], re.M)
    tns = re.search(r"^tns max (-?[\d.]+)", sections["summary"], re.M)
    if not worst_slack or not wns or not tns:
        print("timing: FAILED, no worst or total negative slack in the report")
        return 1

    # Failing endpoints: "pin required arrival slack (VIOLATED)"
    worst = {}
    count = defaultdict(int)
    for line in sections["endpoints"].splitlines():
        fields = line.split()
        if len(fields) >= 4 and fields[-1] == "(VIOLATED)":
            try:
                slack = float(fields[-2])
            except ValueError:
                print(f"timing: FAILED, unparsed endpoint line: {line}")
                return 1
            unit = unit_of(fields[0])
            count[unit] += 1
            if unit not in worst or slack < worst[unit][0]:
                worst[unit] = (slack, fields[0])
    failing = sum(count.values())
    if float(wns.group(1)) < 0 and failing == 0:
        print("timing: FAILED, negative slack but no failing endpoint parsed")
        return 1

    print(f"timing: worst setup slack {float(worst_slack.group(1)):.1f} ps")
    print(f"timing: worst negative slack {float(wns.group(1)):.1f} ps, total negative slack {float(tns.group(1)):.1f} ps, "
          f"{failing} failing endpoints at the slow corner")
    for unit, (slack, pin) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"timing: {unit}: {count[unit]} failing endpoints, worst {slack:.1f} ps at {pin}")
    # Unit pairs: the kept instance under the top at each end of a failing path,
    # with the worst slack of the end instance's failing pins.
    instance_slack = {}
    for line in sections["endpoints"].splitlines():
        fields = line.split()
        if len(fields) >= 4 and fields[-1] == "(VIOLATED)":
            instance = fields[0].rsplit("/", 1)[0]
            instance_slack[instance] = min(instance_slack.get(instance, 0.0), float(fields[-2]))
    pairs = {}
    starts = sections["starts"].strip()
    if starts == "No paths found.":
        if failing:
            print("timing: FAILED, failing endpoints but no start points")
            return 1
        starts = ""
    for block in re.split(r"\n(?=Startpoint: )", starts):
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        if not block:
            continue
        if not (start and end and end.group(1) in instance_slack):
            print("timing: FAILED, unparsed path in the start points section")
            return 1
        key = (start.group(1).split("/")[0], end.group(1).split("/")[0])
        slack = instance_slack[end.group(1)]
        number, least = pairs.get(key, (0, 0.0))
        pairs[key] = (number + 1, min(least, slack))
    for (start, end), (number, slack) in sorted(pairs.items(), key=lambda item: item[1][1]):
        print(f"timing: from {start} to {end}: {number} failing endpoints, worst {slack:.1f} ps")
    # The report lists ten paths for each clock, so the ten worst of them all are kept.
    paths = worst_paths(sections["paths"])
    if not paths:
        print("timing: FAILED, unparsed path in the worst paths section")
        return 1
    paths = sorted(paths, key=lambda path: path[0])[:10]
    for rank, (slack, start, end) in enumerate(paths, 1):
        print(f"timing: path {rank:2d}, slack {slack:.1f} ps, from {start} ({module_of(start, modules)})")
        print(f"timing:               to {end} ({module_of(end, modules)})")
    if failing:
        print("timing: FAILED at 575 MHz")
        return 1
    print("timing: met at 575 MHz")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: timing_summary.py REPORT INSTANCES TOP")
    sys.exit(main(*sys.argv[1:]))
