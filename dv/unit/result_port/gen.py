"""NACK descriptors for the result port test and the frames they must produce, built with Scapy."""
import importlib.util
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

# The egress vectors hold the descriptor layout and the expected frame builder.
spec = importlib.util.spec_from_file_location("egress_vectors", os.path.join(ROOT, "dv", "unit", "egress", "gen.py"))
egress = importlib.util.module_from_spec(spec)
spec.loader.exec_module(egress)

NACKS = 48


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = random.Random(seed * 6151 + 29)
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "nacks.txt"), "w") as handle:
        handle.write("%x\n" % NACKS)
        for index in range(NACKS):
            build = egress.make_build(rng, index, 0, egress.KIND_NACK, egress.MODE_REPLY)
            frame = build["frame"]
            handle.write("%x %x\n" % (build["tuser"], len(frame)))
            handle.write(egress.hexw(build["reply"], egress.L["REPLY_W"]) + "\n")
            for start in range(0, len(frame), 128):
                chunk = frame[start:start + 128]
                handle.write(egress.hexw(int.from_bytes(chunk, "little"), 1024) + "\n")
    print("%d NACKs written to %s" % (NACKS, outdir))


if __name__ == "__main__":
    main()
