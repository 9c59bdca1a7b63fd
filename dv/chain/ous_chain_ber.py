#!/usr/bin/env python3
"""Sum of the chained runs' bit error counts; a run without its BER line fails."""

import re
import sys

LINE = re.compile(r"^MEASURE chain BER: (\d+) errors in (\d+) data bits \((\d+) sectors\).*slicer (\d+) errors")


def main(paths):
    errors = bits = sectors = slicer = 0
    missing = []
    for path in paths:
        with open(path) as handle:
            found = [LINE.match(line) for line in handle]
        found = [m for m in found if m]
        if len(found) != 1:
            missing.append(path)
            continue
        errors += int(found[0].group(1))
        bits += int(found[0].group(2))
        sectors += int(found[0].group(3))
        slicer += int(found[0].group(4))
    for path in missing:
        print("FAIL no BER line in %s" % path)
    if bits:
        print("chain BER over all runs: %d errors in %d data bits of %d sectors, BER %.3e "
              "(slicer %d errors, %.3e)" % (errors, bits, sectors, errors / bits, slicer, slicer / bits))
    return 1 if missing or not paths else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
