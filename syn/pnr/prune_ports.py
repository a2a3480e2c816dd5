#!/usr/bin/env python3
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bdh][0-9a-fA-FxXzZ]+|\[|\]|:|\{|\}|,|\(|\)|\.|;|=|\d+")
DECLARATION = re.compile(r"^  (input|output|wire) (?:\[(\d+):(\d+)\] )?(\S+(?: )?);$")


def main():
    """Drops the ports of a unit netlist that reach no cell, in place."""
    path = sys.argv[1]
    lines = open(path).read().split("\n")

    # WIRES
    width, low, direction = {}, {}, {}
    for line in lines:
        match = DECLARATION.match(line)
        if match:
            name = match.group(4).strip()
            high, bottom = match.group(2), match.group(3)
            if high is not None:
                width[name] = abs(int(high) - int(bottom)) + 1
                low[name] = min(int(high), int(bottom))
            else:
                width.setdefault(name, 1)
                low.setdefault(name, 0)
            if match.group(1) != "wire":
                direction[name] = match.group(1)

    def bits(text):
        """The bits of a signal expression, most significant first, constants as None."""
        tokens = TOKEN.findall(text)
        result, index = [], 0

        def term():
            nonlocal index
            token = tokens[index]
            if token == "{":
                index += 1
                inner = []
                while tokens[index] != "}":
                    if tokens[index] == ",":
                        index += 1
                        continue
                    inner += term()
                index += 1
                return inner
            if "'" in token:
                index += 1
                return [None] * int(token.split("'")[0])
            name = token
            index += 1
            if index < len(tokens) and tokens[index] == "[":
                first = int(tokens[index + 1])
                if tokens[index + 2] == ":":
                    second = int(tokens[index + 3])
                    index += 5
                else:
                    second = first
                    index += 3
                step = -1 if first >= second else 1
                return [(name, bit) for bit in range(first, second + step, step)]
            return [(name, bit) for bit in range(low[name] + width[name] - 1, low[name] - 1, -1)]

        while index < len(tokens):
            result += term()
        return result

    # NETS
    parent = {}

    def find(bit):
        while parent.get(bit, bit) != bit:
            bit = parent[bit]
        return bit

    def join(first, second):
        if first is not None and second is not None:
            parent[find(first)] = find(second)

    pins = []
    for line in lines:
        stripped = line.strip()
        if stripped.startswith("assign "):
            left, right = stripped[len("assign "):-1].split(" = ", 1)
            for first, second in zip(bits(left), bits(right)):
                join(first, second)
        elif stripped.startswith(".") and "(" in stripped:
            signal = stripped[stripped.index("(") + 1:stripped.rindex(")")]
            if signal:
                pins += [bit for bit in bits(signal) if bit is not None]
    used = {find(bit) for bit in pins}

    # PORTS
    # A port is kept when one of its bits shares a net with a cell pin or with
    # a bit of a kept port, so that a kept port never loses its driver.
    nets = {name: {find((name, bit)) for bit in range(low[name], low[name] + width[name])}
            for name in direction}
    kept = {name for name in direction if name in ("clk", "rst") or nets[name] & used}
    reached = set().union(*(nets[name] for name in kept)) if kept else set()
    changed = True
    while changed:
        changed = False
        for name in direction:
            if name not in kept and nets[name] & reached:
                kept.add(name)
                reached |= nets[name]
                changed = True
    dropped = set(direction) - kept
    if not dropped:
        return
    declared = (DECLARATION.match(line) for line in lines)
    text = "\n".join(line for line, match in zip(lines, declared)
                     if not (match and match.group(4).strip() in dropped))
    header = re.search(r"^module (\S+)\((.*?)\);$", text, re.M | re.S)
    names = [name.strip() for name in header.group(2).split(",")]
    text = (text[:header.start()] + f"module {header.group(1)}("
            + ", ".join(name for name in names if name not in dropped) + ");" + text[header.end():])

    # WIRES OF DROPPED PORTS
    # A dropped port stays as a wire of its own width, so that the assigns
    # that name it keep their meaning.
    declarations = "".join(
        f"  wire [{low[name] + width[name] - 1}:{low[name]}] {name} ;\n" if width[name] > 1 or low[name]
        else f"  wire {name} ;\n" for name in sorted(dropped))
    body = text.index("\n", text.index(");", header.start())) + 1
    output = text[:body] + declarations + text[body:]
    open(path, "w").write(output)
    print(f"{path}: {len(dropped)} of {len(direction)} ports reach no cell and are dropped")


if __name__ == "__main__":
    main()
