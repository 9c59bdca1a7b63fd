#!/usr/bin/env python3
"""Draws and runs one-line RTL mutants.

draw: picks lines with shuf from the files of the named units, picks each
line's fault from a fixed list of operators, and appends rows to the table.
run:  applies each row to a copy of the repository and runs its test there.
find: runs each row's whole suite on its mutant and lists the failing runs.
Proofs of equivalent rows are in mutant_prove.py.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
COMPILE = "compile"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(
    r"\b(if|case|else)\b|valid|start|end\b|_end|state|count|cnt|full|empty|pend|"
    r"flag|track|hold|epoch|last|keep|drop|lock|stale|copy|busy|found|miss|ready"
)
SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire\s*\[|reg\s|wire\s|localparam|parameter|module|endmodule|genvar|integer)")


def candidate_lines(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            body = text.split("//")[0].rstrip("\n")
            if not body.strip() or SKIP.match(body):
                continue
            for old, new in OPERATORS:
                if old not in body or (old == "!" and "!=" in body):
                    continue
                rows.append((number, body, old, new))
                break
    return rows


def shuf(items, seed):
    """Orders items with shuf and a fixed random source."""
    source = subprocess.run(
        ["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True, check=True
    ).stdout
    src_path = os.path.join(work_folder(), "random_source")
    os.makedirs(os.path.dirname(src_path), exist_ok=True)
    with open(src_path, "wb") as handle:
        handle.write(source)
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(
        ["shuf", f"--random-source={src_path}"], input=text, capture_output=True, text=True, check=True
    ).stdout
    return [items[int(i)] for i in out.split()]


def work_folder():
    """The build folder of one table's runs, so that two tables can run at once."""
    return os.path.join("build", os.path.splitext(os.path.basename(TABLE))[0])


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    header = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            header = [line for line in handle if line.startswith("#")]
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for spec in args.unit:
        units, count, test = spec.split(":")
        unit = units.split("+")[0]
        pattern = "|".join(units.split("+"))
        files = sorted(
            os.path.join("rtl", name)
            for name in os.listdir("rtl")
            if re.fullmatch(rf"(?:{pattern})(_\w+)?\.v", name)
        )
        pool = {"control": [], "data": []}
        for path in files:
            for number, body, old, new in candidate_lines(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                pool[kind].append((path, number, body, old, new))
        want = int(count)
        picks = []
        control_share = (want + 1) // 2
        for kind, share in (("control", control_share), ("data", want - control_share)):
            ordered = shuf(pool[kind], f"{args.seed}-{unit}-{kind}")
            picks += [(kind, item) for item in ordered[:share]]
        for kind, (path, number, body, old, new) in picks:
            rows.append(
                {
                    "id": str(next_id),
                    "unit": unit,
                    "file": path,
                    "line": str(number),
                    "kind": kind,
                    "old": body.strip(),
                    "new": body.strip().replace(old, new, 1),
                    "test": test,
                    "note": "",
                }
            )
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")


def fresh_copy(root, copy):
    """A copy of the repository without build output or history."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


def make_command(copy, test):
    """make in a copy for a test column: a target, maybe with variables."""
    return ["make", "--no-print-directory", "-C", copy] + shlex.split(test)


def run_bounded(command, timeout):
    """Runs a command in its own process group and ends the whole group on a
    time-out, so that no simulator outlives it. Returns the exit status, or
    None on a time-out."""
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


# A test's own verdict in a simulation log: an error or failed assertion of
# the testbench, a fatal stop, or a failing test or watchdog line
VERDICT = re.compile(r"^(ERROR|FATAL|FAIL)\b")


def bench_failed(copy):
    """True when a simulation log of the copy holds the testbench's own failure."""
    for folder, _, files in os.walk(os.path.join(copy, "build")):
        for name in files:
            if not name.endswith(".log"):
                continue
            with open(os.path.join(folder, name), errors="replace") as handle:
                if any(VERDICT.match(line) for line in handle):
                    return True
    return False


def baseline_check(root, work, test, index, timeout):
    copy = os.path.join(work, f"baseline{index}")
    fresh_copy(root, copy)
    status = run_bounded(make_command(copy, test), timeout)
    shutil.rmtree(copy, ignore_errors=True)
    return status == 0


def run_row(root, work, row, timeout, keep=False):
    """Applies one row to its own copy and runs its test there."""
    copy = os.path.join(work, f"m{row['id']}")
    fresh_copy(root, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        # The file moved on: follow the line if its text is still there once
        matches = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return "stale", ""
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    build = subprocess.run(make_command(copy, COMPILE), capture_output=True, text=True)
    if build.returncode != 0:
        return "no-build", ""
    start = time.time()
    result = run_bounded(make_command(copy, row["test"]), timeout)
    if result is None:
        status = "survived (time-out)"
    elif result == 0:
        status = "survived"
    elif bench_failed(copy):
        status = "killed"
    else:
        # A failed build or a crash is no verdict of the testbench
        status = "survived (no verdict)"
    took = time.time() - start
    if status == "killed" and not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return status, f"{took:.0f}s"


def find(args):
    """Runs each row's whole suite on its mutant and lists the runs that fail.

    A row's test can then name one of those runs, such as
    ``test-top TB_RUNS=hold:20 TB_RAND_RUNS=``, so that ``run`` needs only
    that run.
    """
    rows = [row for row in read_table() if row["id"] in set(args.ids.split(","))]
    root = os.getcwd()
    work = os.path.join(root, work_folder())
    os.makedirs(work, exist_ok=True)
    jobs = args.jobs or max(1, (os.cpu_count() or 2) // 2)

    def failing_runs(row):
        status, _ = run_row(root, work, row, args.timeout, keep=True)
        copy = os.path.join(work, f"m{row['id']}")
        verdicts = []
        for folder, _, files in os.walk(os.path.join(copy, "build")):
            if "verdicts.txt" in files:
                with open(os.path.join(folder, "verdicts.txt")) as handle:
                    verdicts += [line.split()[1] + ":" + line.split()[3] for line in handle if line.startswith("FAIL")]
        shutil.rmtree(copy, ignore_errors=True)
        return status, verdicts

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [(row, pool.submit(failing_runs, row)) for row in rows]
        for row, future in futures:
            status, verdicts = future.result()
            print(f"mutant {row['id']} ({row['test']}): {status}; failing runs: {' '.join(verdicts) or 'none'}")
    return 0


def run(args):
    rows = read_table()
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("mutants: no row selected")
        return 1
    root = os.getcwd()
    work = os.path.join(root, work_folder())
    os.makedirs(work, exist_ok=True)
    jobs = args.jobs or max(1, (os.cpu_count() or 2) // 2)
    killed = survived = waived = 0
    results = []

    # Every test must pass on an unmutated copy, or its kills mean nothing
    settled = ("waived", "equivalent")
    tests = sorted({row["test"] for row in rows if not row["note"].startswith(settled)})
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        checks = {
            test: pool.submit(baseline_check, root, work, test, index, args.timeout) for index, test in enumerate(tests)
        }
        baseline = {test: future.result() for test, future in checks.items()}
    for test in tests:
        print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS'}")

    judged = []
    for row in rows:
        if row["note"].startswith("waived") or row["note"].startswith("equivalent"):
            waived += 1
            results.append((row["id"], "waived", row["note"]))
            print(f"mutant {row['id']}: {row['note']}")
        elif not baseline[row["test"]]:
            print(f"mutant {row['id']}: {row['test']} fails unmutated, not judged")
            results.append((row["id"], "not judged", ""))
            survived += 1
        else:
            judged.append(row)

    # The rows side by side, each in a copy of its own
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [(row, pool.submit(run_row, root, work, row, args.timeout)) for row in judged]
        for row, future in futures:
            status, took = future.result()
            if status == "killed":
                killed += 1
            else:
                survived += 1
            results.append((row["id"], status, took))
            print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {status} {took}".rstrip())

    with open(os.path.join(work, "results.tsv"), "w") as handle:
        for result in results:
            handle.write("\t".join(result) + "\n")
    print(f"mutants: {killed + waived} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    global TABLE, COMPILE
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE, help="mutant table, one for each block")
    parser.add_argument("--compile", default=COMPILE, help="make target that tells a mutant that does not build")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", default="ouessant")
    draw_parser.add_argument("unit", nargs="+", help="UNIT[+UNIT..]:COUNT:MAKE_TARGET")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--units", default="", help="only the rows of these units, comma separated")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=0, help="rows at once, half the cores by default")
    find_parser = sub.add_parser("find")
    find_parser.add_argument("--ids", required=True)
    find_parser.add_argument("--timeout", type=int, default=1800)
    find_parser.add_argument("--jobs", type=int, default=0)
    args = parser.parse_args()
    TABLE = args.table
    COMPILE = args.compile
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "find":
        return find(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
