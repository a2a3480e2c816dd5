#!/usr/bin/env python3
import hashlib
import re
import sys
from collections import defaultdict

TOKEN = re.compile(r'"(?:\\.|[^"\\])*"|\S+')


def modules_of(path):
    """Each module of an RTLIL file as its name and lines, with the attributes above it."""
    header, body, name = [], [], None
    with open(path) as rtlil:
        for line in rtlil:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1]
                elif line.startswith("attribute "):
                    header.append(line)
            elif line == "end\n":
                yield name, header, body
                header, body, name = [], [], None
            else:
                body.append(line)
    if name is not None:
        sys.exit(f"merge: FAILED, module {name} has no end")


def shape(header, body):
    """Digest of a module with private names numbered in order of appearance, and its child module types."""
    numbers, children = {}, []
    digest = hashlib.sha1()
    for line in header + body:
        if "$" in line or line.startswith("  cell \\"):
            tokens = TOKEN.findall(line)
            for index, token in enumerate(tokens):
                if tokens[0] == "cell" and index == 1:
                    if token.startswith("\\"):
                        children.append(token)
                        tokens[1] = "@"
                elif token.startswith("$"):
                    tokens[index] = numbers.setdefault(token, f"${len(numbers)}")
            line = " ".join(tokens) + "\n"
        digest.update(line.encode())
    return digest.digest(), children


def main(source, target, instance_file):
    # SHAPES
    order, digests, children, mergeable = [], {}, {}, set()
    for name, header, body in modules_of(source):
        order.append(name)
        digests[name], children[name] = shape(header, body)
        blackbox = any(re.match(r"attribute \\(black|white)box ", line) for line in header)
        if "$" in name and not blackbox:
            mergeable.add(name)
    if not order:
        sys.exit("merge: FAILED, no module in the elaborated design")

    # GROUPS
    # A parent can match another only once its children have merged, so the
    # grouping is repeated until the keeper of every module stays the same.
    keeper = {name: name for name in order}
    rounds = 0
    while True:
        rounds += 1
        first, grouped = {}, {}
        for name in order:
            if name in mergeable:
                key = (digests[name], tuple(keeper.get(child, child) for child in children[name]))
                grouped[name] = first.setdefault(key, name)
            else:
                grouped[name] = name
        if grouped == keeper:
            break
        keeper = grouped

    # NAMES
    # A kept module takes its source module name, with a number where the
    # source module has more than one parameter set in the design.
    kept = [name for name in order if name in mergeable and keeper[name] == name]
    by_source = defaultdict(list)
    for name in kept:
        by_source[name[1:].split("$", 1)[0]].append(name)
    taken = {name for name in order if name not in mergeable}
    final = {}
    for source_name, names in by_source.items():
        for number, name in enumerate(names, 1):
            readable = source_name if len(names) == 1 else f"{source_name}_{number}"
            while "\\" + readable in taken:
                readable += "_"
            taken.add("\\" + readable)
            final[name] = "\\" + readable
    shared = defaultdict(int)
    for name in mergeable:
        shared[keeper[name]] += 1

    # OUTPUT
    with open(target, "w") as output:
        for line in open(source):
            if line.startswith("autoidx "):
                output.write(line)
                break
        for name, header, body in modules_of(source):
            if name in mergeable and keeper[name] != name:
                continue
            output.writelines(header)
            output.write(f"module {final.get(name, name)}\n")
            for line in body:
                if line.startswith("  cell \\"):
                    parts = line.split(" ")
                    if parts[3] in keeper:
                        parts[3] = final.get(keeper[parts[3]], keeper[parts[3]])
                        line = " ".join(parts)
                output.write(line)
            output.write("end\n")
    with open(instance_file, "w") as output:
        for name in order:
            if name in mergeable:
                output.write(f"{name[1:].split('$', 1)[1]} {final[keeper[name]][1:]}\n")

    print(f"merge: {len(order)} modules from the front end, {len(order) - len(mergeable) + len(kept)} after "
          f"merging in {rounds} rounds ({len(mergeable)} instance modules into {len(kept)})")
    print(f"merge: {'module':40s} instances")
    for name in sorted(kept, key=lambda name: (-shared[name], final[name])):
        print(f"merge: {final[name][1:]:40s} {shared[name]:9d}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: merge_modules.py ELABORATED.rtlil MERGED.rtlil INSTANCES.txt")
    sys.exit(main(*sys.argv[1:]))
