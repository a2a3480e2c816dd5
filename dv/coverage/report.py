#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


class Failure(Exception):
    pass


# INPUTS


def listed_files(path):
    files = []
    with open(os.path.join(ROOT, path)) as listing:
        for line in listing:
            parts = line.split("//")[0].split()
            if not parts or parts[0].startswith("+"):
                continue
            if parts[0] in ("-f", "-F"):
                files += listed_files(parts[1])
            elif not parts[0].startswith("-"):
                files.append(os.path.normpath(parts[0]))
    return files


def known_failing(path):
    with open(path) as listing:
        return {line.split()[0] for line in listing if line.strip() and not line.startswith("#")}


def data_files(runs, known):
    """The .dat files of every run; a run that simulated and left none fails the report."""
    files = {"unit": [], "top": []}
    for run in runs:
        kind, name = run.split("-", 1)
        if kind == "unit":
            path = f"build/unit/{name}/coverage.dat"
            # A unit testbench that fails exits before its counts are written.
            if not os.path.exists(path) and run in known:
                print(f"{run}: known failing, left no counts")
                continue
            if not os.path.exists(path):
                raise Failure(f"{run}: {path} is missing")
            files["unit"].append(path)
            continue
        if not os.path.exists(f"build/top/{name}.result"):
            raise Failure(f"{run}: did not run, no build/top/{name}.result")
        outputs = sorted(entry[:-4] for entry in os.listdir(f"build/top/{name}") if entry.endswith(".out"))
        if not outputs:
            print(f"{run}: ran no simulation")
        for output in outputs:
            path = f"build/top/{name}/{output}.dat"
            if not os.path.exists(path):
                raise Failure(f"{run}: {path} is missing")
            files["top"].append(path)
    return files


def read_exclusions(path, rtl):
    """Entries are 'file | source text | reason'; text '*' takes the whole file."""
    excluded = defaultdict(set)
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise Failure(f"{path}:{number}: expected 'file | source text | reason'")
            source, text, _ = fields
            if source not in rtl:
                raise Failure(f"{path}:{number}: {source} is not an RTL file")
            with open(source) as handle:
                lines = [entry.strip() for entry in handle]
            matches = [index + 1 for index, entry in enumerate(lines) if text in ("*", entry)]
            if not matches:
                raise Failure(f"{path}:{number}: no line of {source} reads '{text}'")
            excluded[source].update(matches)
    return excluded


def read_points(path):
    """Points of a verilator_coverage data file as (keys, count)."""
    points = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("#") and number == 1:
                continue
            if not (line.startswith("C '") and "' " in line):
                raise Failure(f"{path}:{number}: unparsed line")
            text, count = line[3:].rsplit("' ", 1)
            keys = {}
            for item in text.split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                keys[key] = value
            if not count.isdigit() or not {"f", "l", "page"} <= set(keys):
                raise Failure(f"{path}:{number}: unparsed line")
            points.append((keys, int(count)))
    return points


def merge(files, output):
    if not files:
        raise Failure(f"no coverage data for {output}")
    result = subprocess.run(["verilator_coverage", "--write", output] + files, capture_output=True, text=True)
    if result.returncode != 0:
        raise Failure(f"verilator_coverage failed on {output}: {result.stderr.strip()}")
    return read_points(output)


# FIGURES


def covered_lines(keys):
    lines = []
    for part in (keys.get("S") or keys["l"]).split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def code_points(points, rtl, excluded):
    """Source lines and branches of the RTL, each counted once over every instance."""
    merged = {}
    for keys, count in points:
        kind = keys["page"].split("/")[0]
        source = os.path.normpath(os.path.relpath(keys["f"], ROOT) if os.path.isabs(keys["f"]) else keys["f"])
        if kind not in ("v_line", "v_branch") or source not in rtl:
            continue
        if kind == "v_line":
            locations = [(kind, source, line, "", "") for line in covered_lines(keys)]
        else:
            locations = [(kind, source, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))]
        for location in locations:
            if location[2] not in excluded.get(source, ()):
                merged[location] = max(merged.get(location, 0), count)
    return merged


def unit_of(source):
    parts = source.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def figures(merged):
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (kind, source, _, _, _), count in merged.items():
        offset = 0 if kind == "v_line" else 2
        for unit in (unit_of(source), "all"):
            totals[unit][offset] += 1
            totals[unit][offset + 1] += count > 0
    return totals


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# MAIN


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True, action="append")
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--known-failing", required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    failures = []

    rtl = {source for filelist in args.filelist for source in listed_files(filelist)}
    excluded = read_exclusions(args.exclusions, rtl)
    files = data_files(args.runs, known_failing(args.known_failing))
    print(f"coverage: {len(files['unit'])} unit and {len(files['top'])} top-level data files")
    merged_points = merge(files["unit"] + files["top"], os.path.join(args.outdir, "merged.dat"))

    # line and branch figures
    rows = {"merged": figures(code_points(merged_points, rtl, excluded))}
    for kind in ("unit", "top"):
        if files[kind]:
            rows[kind] = figures(code_points(merge(files[kind], os.path.join(args.outdir, f"{kind}.dat")), rtl,
                                             excluded))
    print(f"{'unit':<14} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    merged = rows["merged"]
    for unit in sorted(merged, key=lambda name: (name == "all", name)):
        lines, lines_hit, branches, branches_hit = merged[unit]
        print(f"{unit:<14} {lines_hit:>7}/{lines:<7} {percent(lines_hit, lines):>7.1f} "
              f"{branches_hit:>7}/{branches:<7} {percent(branches_hit, branches):>8.1f}")
    for kind in ("unit", "top"):
        if kind in rows:
            lines, lines_hit, branches, branches_hit = rows[kind]["all"]
            print(f"{kind} tests alone, over the RTL that they build: lines {percent(lines_hit, lines):.1f} %, branches "
                  f"{percent(branches_hit, branches):.1f} %")
    lines, lines_hit, branches, branches_hit = merged["all"]
    if lines == 0 or branches == 0:
        failures.append("no line or branch point of the RTL in the data")
    if percent(lines_hit, lines) < args.target:
        failures.append(f"line coverage {percent(lines_hit, lines):.1f} % is below {args.target:g} %")
    if percent(branches_hit, branches) < args.target:
        failures.append(f"branch coverage {percent(branches_hit, branches):.1f} % is below {args.target:g} %")

    # unhit points, for review
    with open(os.path.join(args.outdir, "holes.txt"), "w") as holes:
        for (kind, source, line, column, comment), count in sorted(code_points(merged_points, rtl, excluded).items(),
                                                                  key=lambda item: (item[0][1], item[0][2])):
            if count == 0:
                holes.write(f"{source}:{line}:{column} {kind[2:]} {comment}\n")

    # test plan cover points
    cover_points = {}
    for keys, count in merged_points:
        if keys["f"].endswith("dv/top/tb_top.sv") and keys["page"].split("/")[0] in ("v_covergroup", "v_user"):
            if keys.get("bin_type", "") in ("ignore", "illegal"):
                continue
            if keys["page"].startswith("v_covergroup"):
                name = keys.get("h") or f"{keys['page']}.{keys.get('bin', '')}"
            else:
                name = keys.get("o") or keys.get("h", "")
            cover_points[name] = cover_points.get(name, 0) + count
    if not cover_points:
        failures.append("no cover point of the top-level testbench in the data")
    for name, count in sorted(cover_points.items()):
        print(f"cover {name}: {count}")
    unhit = sorted(name for name, count in cover_points.items() if count == 0)
    if unhit:
        failures.append(f"{len(unhit)} of {len(cover_points)} cover points never hit: {', '.join(unhit)}")

    for failure in failures:
        print(f"coverage: FAILED, {failure}")
    if not failures:
        print(f"coverage: passed, lines and branches at {args.target:g} % or more and all "
              f"{len(cover_points)} cover points hit")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError) as error:
        print(f"coverage: FAILED, {error}")
        sys.exit(1)
