#!/usr/bin/env python3
"""Line, branch and cover-point summary of the top-level coverage runs."""
import argparse
import collections
import glob
import os
import re
import sys

POINT = re.compile(r"^C '([^']*)' (\d+)$")
RUN_FILE = re.compile(r"cov-(.+)-(\d+)\.dat$")


def fields(key):
    """Splits a coverage key into its named fields."""
    out = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            out[name] = value
    return out


def read_points(path):
    """(fields, count) of every point of a coverage file, and the number of
    point lines that could not be read."""
    points = []
    unread = 0
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.rstrip("\n"))
            if match:
                points.append((fields(match.group(1)), int(match.group(2))))
            elif line.startswith("C "):
                unread += 1
    return points, unread


def cover_name(point):
    """Plan name of a user cover point, the unit and the label: the point
    top.dut.u_core.u_pck.u_pck_cov.overflow of ous_pck_cov is pck.overflow."""
    page = point.get("page", "")
    if not page.startswith("v_user/"):
        return None
    # A parameterized module is named with a suffix (ous_itp_cov__R2)
    module = page.split("/", 1)[1].split("__", 1)[0]
    if not module.endswith("_cov") or not module.startswith("ous_"):
        return None
    unit = module[len("ous_"):-len("_cov")]
    scopes = point.get("h", "").split(".")
    instance = "u_" + unit + "_cov"
    inner = scopes[scopes.index(instance) + 1:] if instance in scopes else [point.get("o", "")]
    return ".".join([unit] + inner)


def read_plan(path):
    """Cover points of the plan: the first column of the table in the
    section titled Cover points, and the tops in its second column."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    try:
        start = next(i for i, text in enumerate(lines)
                     if text.strip() == "Cover points" and i + 1 < len(lines)
                     and len(set(lines[i + 1].strip())) == 1
                     and lines[i + 1].strip()[0] in "=-~^")
    except StopIteration:
        return None
    rules = 0
    plan = collections.OrderedDict()
    for text in lines[start + 2:]:
        if re.match(r"^=+( +=+)+$", text):
            rules += 1
            if rules == 3:
                break
            continue
        if rules < 2 or not text.strip() or text.startswith(" "):
            continue
        columns = text.split()
        tops = columns[1].split(",") if len(columns) > 1 else []
        for name in expand(columns[0].strip("`")):
            plan[name] = ["ous_1r", "ous_2r"] if tops == ["both"] else tops
    return plan


def expand(name):
    """Names of a plan row: ctl.zone{0..15} stands for 16 points."""
    match = re.search(r"\{(\d+)\.\.(\d+)\}", name)
    if not match:
        return [name]
    first, last = int(match.group(1)), int(match.group(2))
    return [name[:match.start()] + str(index) + name[match.end():]
            for index in range(first, last + 1)]


def code_figures(points):
    """Line and branch points of the RTL: per instance, and per source
    position (the same line in several instances or tops counts once)."""
    instance = {kind: [0, 0] for kind in ("v_line", "v_branch")}
    source = {kind: {} for kind in ("v_line", "v_branch")}
    for point, count in points:
        if not point.get("f", "").startswith("rtl/"):
            continue
        kind = point.get("page", "").split("/", 1)[0]
        if kind not in instance:
            continue
        instance[kind][0] += count > 0
        instance[kind][1] += 1
        where = (point["f"], point.get("l"), point.get("n"), point.get("o"), point.get("S"))
        source[kind][where] = source[kind].get(where, False) or count > 0
    return instance, source


def share(hit, total):
    return 100.0 * hit / total if total else 0.0


def runs_hitting(folder):
    """For each cover point, the runs whose own coverage file counts it."""
    hits = collections.defaultdict(list)
    for path in sorted(glob.glob(os.path.join(folder, "cov-*.dat"))):
        match = RUN_FILE.search(os.path.basename(path))
        if not match:
            continue
        run = f"{match.group(1)}:{match.group(2)}"
        with open(path, errors="replace") as handle:
            for line in handle:
                if "v_user/" not in line:
                    continue
                parsed = POINT.match(line.rstrip("\n"))
                if not parsed or int(parsed.group(2)) == 0:
                    continue
                name = cover_name(fields(parsed.group(1)))
                if name:
                    hits[name].append(run)
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--plan", required=True, help="verification document with the cover plan")
    parser.add_argument("tops", nargs="+", help="TOP=FOLDER, the folder holding coverage.dat and cov-*.dat")
    args = parser.parse_args()

    passed = 0
    failed = 0
    merged = {kind: {} for kind in ("v_line", "v_branch")}
    covers = {}
    hitters = {}

    for item in args.tops:
        top, _, folder = item.partition("=")
        data = os.path.join(folder, "coverage.dat")
        if not os.path.isfile(data):
            print(f"FAIL {top}: no coverage data ({data})")
            failed += 2
            continue
        points, unread = read_points(data)
        if unread:
            print(f"FAIL {top}: {unread} unreadable lines in {data}")
            failed += 1
        instance, source = code_figures(points)
        for kind in ("v_line", "v_branch"):
            hit, total = instance[kind]
            if total == 0:
                print(f"FAIL {top}: no RTL {kind[2:]} points")
                failed += 1
                continue
            met = share(hit, total) >= args.goal
            passed += met
            failed += not met
            print(f"{'PASS' if met else 'FAIL'} {top} {kind[2:]} points: {hit} of {total}, "
                  f"{share(hit, total):.1f}% (goal {args.goal:.0f}%)")
            for where, covered in source[kind].items():
                merged[kind][where] = merged[kind].get(where, False) or covered
        covers[top] = collections.Counter()
        for point, count in points:
            name = cover_name(point)
            if name:
                covers[top][name] += count
        hitters[top] = runs_hitting(folder)

    for kind in ("v_line", "v_branch"):
        total = len(merged[kind])
        hit = sum(merged[kind].values())
        print(f"merged over both tops, {kind[2:]} points by source position: {hit} of {total}, "
              f"{share(hit, total):.1f}% (reported)")

    plan = read_plan(args.plan)
    if not plan:
        print(f"FAIL no cover plan found in {args.plan}")
        failed += 1
        plan = {}
    for name, tops in plan.items():
        if not tops:
            print(f"FAIL cover {name}: the plan names no top for it")
            failed += 1
        for top in tops:
            if top not in covers:
                print(f"FAIL cover {name} on {top}: top not measured")
                failed += 1
                continue
            count = covers[top].get(name)
            runs = hitters[top].get(name, [])
            shown = " ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            if count is None:
                print(f"FAIL cover {name} on {top}: no such point in the coverage data")
                failed += 1
            elif count == 0:
                print(f"FAIL cover {name} on {top}: 0")
                failed += 1
            else:
                print(f"PASS cover {name} on {top}: {count} ({shown})")
                passed += 1
    for top, counter in covers.items():
        for name in counter:
            if top not in plan.get(name, [top]):
                print(f"note: cover {name} on {top}, not required there: {counter[name]}")
        for name in sorted(set(counter) - set(plan)):
            print(f"note: cover {name} on {top} is not in the plan ({counter[name]})")

    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
