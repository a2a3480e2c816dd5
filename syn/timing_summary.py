#!/usr/bin/env python3
import re
import sys
from collections import defaultdict


def unit_of(pin):
    """The unit is the first instance name under bbk_top, or 'top' for a port."""
    name = pin.lstrip("\\")
    parts = re.split(r"[./]", name)
    return parts[0] if len(parts) > 1 and parts[0].startswith("u_") else "top"


def main(path):
    try:
        text = open(path).read()
    except OSError as error:
        print(f"timing: FAILED, no report ({error})")
        return 1
    sections = {}
    for match in re.finditer(r"^== (\w+)\n(.*?)(?=^== )", text, re.S | re.M):
        sections[match.group(1)] = match.group(2)
    missing = [name for name in ("summary", "endpoints", "paths") if name not in sections]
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
    print(sections["paths"].rstrip())
    if failing:
        print("timing: FAILED at 575 MHz")
        return 1
    print("timing: met at 575 MHz")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
