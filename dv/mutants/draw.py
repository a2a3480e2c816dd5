#!/usr/bin/env python3

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

# A candidate is an if condition or an assignment. It is control logic when it
# is an if condition or when a name it assigns has one of these words as an
# underscore-separated part (count_reg, slot_valid_next), and datapath otherwise.
CONTROL_WORDS = {
    "state", "valid", "enable", "en", "count", "ready", "busy", "done",
    "ptr", "full", "empty", "req", "grant", "sel", "start", "last", "stall",
    "hold", "pending", "active", "credit", "lock",
}

# OPERATORS
# Binary operators are matched with the spaces that Verible puts around them.
OPERATORS = [
    ("== to !=", r" == ", lambda m: " != "),
    ("!= to ==", r" != ", lambda m: " == "),
    ("< to <=", r" < ", lambda m: " <= "),
    ("<= to <", r" <= ", lambda m: " < "),
    ("> to >=", r" > ", lambda m: " >= "),
    (">= to >", r" >= ", lambda m: " > "),
    ("&& to ||", r" && ", lambda m: " || "),
    ("|| to &&", r" \|\| ", lambda m: " && "),
    ("+ to -", r" \+ ", lambda m: " - "),
    ("- to +", r" - ", lambda m: " + "),
    ("& to |", r" & ", lambda m: " | "),
    ("| to &", r" \| ", lambda m: " & "),
    ("1'b1 to 1'b0", r"1'b1", lambda m: "1'b0"),
    ("1'b0 to 1'b1", r"1'b0", lambda m: "1'b1"),
    ("drop ~", r"~(?=[\w({])", lambda m: ""),
    ("drop !", r"!(?=[\w(])", lambda m: ""),
    ("index off by one", r"\[(\d+)\]",
     lambda m: "[%d]" % (int(m.group(1)) - 1 if int(m.group(1)) > 0 else 1)),
]

IF_LINE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)$")
ASSIGN_LINE = re.compile(r"^(\s*(?:assign\s+)?([\w{][\w\[\]:,{} .]*?)\s*(?:<=|=)\s)(.*)$")
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|for\b|localparam\b|parameter\b|wire\b|reg\b|input\b|output\b|integer\b|genvar\b|\$)")


def classify(text):
    """Returns (class, code prefix, expression) or None for a line that is no candidate."""
    code = text.split("//", 1)[0].rstrip()
    if not code or "\t" in text or SKIP_LINE.match(code):
        return None
    match = IF_LINE.match(code)
    if match:
        return "control", match.group(1), match.group(2)
    match = ASSIGN_LINE.match(code)
    if match:
        names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", match.group(2)))
        words = {word.lower() for name in names for word in name.split("_")}
        kind = "control" if words & CONTROL_WORDS else "datapath"
        return kind, match.group(1), match.group(3)
    return None


def in_width(text):
    """True inside a bit select or a replication count, where a change only breaks the build."""
    if text.count("[") > text.count("]"):
        return True
    depth = 0
    for position in range(len(text) - 1, -1, -1):
        if text[position] == ")":
            depth += 1
        elif text[position] == "(":
            if depth == 0:
                return position > 0 and text[position - 1] == "{"
            depth -= 1
    return False


def mutate(prefix, expression, start):
    """Applies the first operator that matches, trying them from position start."""
    for step in range(len(OPERATORS)):
        _, pattern, replace = OPERATORS[(start + step) % len(OPERATORS)]
        for match in re.finditer(pattern, expression):
            if pattern.startswith(r"\[") or not in_width(expression[:match.start()]):
                return prefix + expression[:match.start()] + replace(match) + expression[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants.")
    parser.add_argument("count", type=int)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--seed", default="bushbuck")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files of the named units (paths from the repository root)")
    args = parser.parse_args()
    only = {pathlib.PurePosixPath(name).as_posix() for name in args.files or []}

    # EXISTING ROWS
    if TABLE.exists():
        lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
        rows = [line.split("\t") for line in lines[1:]]
    else:
        rows = []
    taken = {(row[2], row[3]) for row in rows}
    # Rows leave when their line is gone, so new ids continue from the highest.
    last_id = max((int(row[0][1:]) for row in rows), default=0)

    # CANDIDATE LINES
    candidates = {}
    listed = set()
    for unit in args.units:
        files = sorted((ROOT / "rtl" / unit).glob("*.v"))
        files = [path for path in files if unit != "ram" and not path.name.startswith("bbk_ram")]
        if not files:
            sys.exit(f"draw.py: no RTL files in rtl/{unit}")
        for path in files:
            relative = path.relative_to(ROOT).as_posix()
            listed.add(relative)
            if only and relative not in only:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                found = classify(text)
                if found and (relative, str(number)) not in taken:
                    candidates[f"{relative}:{number}"] = (unit, text, found)

    # A misspelt file would silently draw nothing.
    unknown = sorted(only - listed)
    if unknown:
        sys.exit(f"draw.py: {', '.join(unknown)} is not an RTL file of the units {' '.join(args.units)}")

    # SHUFFLE ONCE
    # The random source is derived from the seed and the table length, so the
    # same tree and table always give the same draw.
    source = ROOT / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(hashlib.shake_256(f"{args.seed}:{len(rows)}".encode()).digest(1 << 20))
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(sorted(candidates)) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()

    # PICK HALF CONTROL, HALF DATAPATH
    # A line where no operator applies is passed over for the next in order.
    wanted = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    drawn = []
    for key in order:
        unit, text, (kind, prefix, expression) = candidates[key]
        if wanted[kind] == 0:
            continue
        new = mutate(prefix, expression, len(rows) + len(drawn))
        if new is None:
            continue
        code = text.split("//", 1)[0].rstrip()
        comment = text[len(code):]
        file, number = key.rsplit(":", 1)
        identifier = "M%03d" % (last_id + len(drawn) + 1)
        drawn.append([identifier, unit, file, number, text.strip(), (new + comment).strip(),
                      f"unit-{unit}", "active"])
        wanted[kind] -= 1
    if any(wanted.values()):
        sys.exit(f"draw.py: not enough candidate lines, still short of {wanted}")

    # APPEND
    with TABLE.open("a") as table:
        if not rows and TABLE.stat().st_size == 0:
            table.write("\t".join(COLUMNS) + "\n")
        for row in drawn:
            table.write("\t".join(row) + "\n")
    for row in drawn:
        print("\t".join(row))


if __name__ == "__main__":
    main()
