#!/usr/bin/env python3
"""Sums Verilator's line and branch points of the RTL in a coverage file."""
import collections
import re
import sys


def main():
    path = sys.argv[1]
    goal = float(sys.argv[2]) if len(sys.argv) > 2 else 90.0
    total = collections.Counter()
    covered = collections.Counter()
    with open(path, errors="replace") as handle:
        data = handle.read()
    for match in re.finditer(r"C '([^']*)' (\d+)", data):
        key, count = match.group(1), int(match.group(2))
        source = re.search(r"\x01f\x02([^\x01]*)", key)
        page = re.search(r"\x01page\x02([^\x01/]*)", key)
        if not source or not source.group(1).startswith("rtl/") or not page:
            continue
        total[page.group(1)] += 1
        covered[page.group(1)] += count > 0
    if not total:
        print("no RTL coverage points found")
        return 1
    failed = 0
    for kind in ("v_line", "v_branch"):
        share = 100.0 * covered[kind] / total[kind] if total[kind] else 0.0
        verdict = "met" if share >= goal else "below"
        failed += share < goal
        print(f"{kind[2:]}: {covered[kind]} of {total[kind]} points, {share:.1f}% ({verdict} {goal:.0f}%)")
    print(f"coverage: {2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
