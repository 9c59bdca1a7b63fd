#!/usr/bin/env python3
"""Draws and runs one-line RTL mutants.

draw: picks lines with shuf from the files of the named units, picks each
line's fault from a fixed list of operators, and appends rows to the table.
run:  judges every row of the table by its note and ends with its count line.
find: runs each row's whole suite on its mutant and lists the failing runs.
Proofs of equivalent rows are in mutant_prove.py.

A row with an empty note is killed when its test, which must pass
unmutated, fails on the mutant with the testbench's own verdict. A row whose
note reads "equivalent: proved by make TARGET ID=n [VAR=value ...], because
..." is proved when exactly that command, in a fresh copy and within the
proof time limit, exits 0 and prints "proved equivalent". A row whose note
starts with "waived:" is waived, at most two in a table. Every other row
fails: one that survives, does not build or runs out of time, one whose
text is gone or on more than one line, and one with a note of any other
form.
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


def run_bounded(command, timeout, log=None, cwd=None):
    """Runs a command in its own process group and ends the whole group on a
    time-out, so that no simulator outlives it. Returns the exit status, or
    None on a time-out. The output goes to log when one is named."""
    sink = open(log, "w") if log else subprocess.DEVNULL
    try:
        process = subprocess.Popen(
            command, cwd=cwd, stdout=sink, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
    finally:
        if log:
            sink.close()


def default_jobs():
    """Half the cores this process may run on, but two at least, so that on
    two cores a single-threaded lint or simulation leaves no core idle."""
    return max(2, len(os.sched_getaffinity(0)) // 2)


# A test's own verdict in a simulation log: an error or failed assertion of
# the testbench, a fatal stop, or a failing test or watchdog line
VERDICT = re.compile(r"^(ERROR|FATAL|FAIL)\b")

# The two notes that settle a row without a kill
PROOF_NOTE = re.compile(
    r"^equivalent: proved by make (?P<target>[A-Za-z0-9_.-]+)(?P<variables>(?: [A-Z][A-Z0-9_]*=\S+)+), because \S"
)
WAIVED_NOTE = re.compile(r"^waived: *(?P<reason>\S.*)$")
MAX_WAIVED = 2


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


def source_text(line):
    return line.split("//")[0].strip()


def locate(root, row):
    """The index of a row's line in its file, and why it is stale if it is.

    A line that no longer holds the row's text is followed to the one other
    line that does.
    """
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None, f"stale, {row['file']} is gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and source_text(lines[index]) == row["old"]:
        return index, ""
    matches = [i for i, text in enumerate(lines) if source_text(text) == row["old"]]
    if not matches:
        return None, f"stale, its text is gone from {row['file']}"
    if len(matches) > 1:
        return None, f"stale, its text is on {len(matches)} lines of {row['file']}"
    return matches[0], ""


def judgement(row):
    """How a row's note says it is judged: test, proof, waived or unparsed,
    with the proof command or the waiver's reason."""
    note = row["note"].strip()
    if not note:
        return "test", row["test"]
    proof = PROOF_NOTE.match(note)
    if proof:
        command = proof.group("target") + proof.group("variables")
        if f" ID={row['id']} " not in command + " ":
            return "unparsed", f"the proof names no ID={row['id']}"
        return "proof", command
    waiver = WAIVED_NOTE.match(note)
    if waiver:
        return "waived", waiver.group("reason")
    return "unparsed", "the note is neither a proof nor a waiver"


def baseline_check(root, work, test, index, timeout):
    copy = os.path.join(work, f"baseline{index}")
    fresh_copy(root, copy)
    start = time.time()
    status = run_bounded(make_command(copy, test), timeout)
    shutil.rmtree(copy, ignore_errors=True)
    return status == 0, f"{time.time() - start:.0f}s"


def run_row(root, work, row, index, timeout, keep=False):
    """Applies one row at line index of its file to its own copy and runs its
    test there."""
    copy = os.path.join(work, f"m{row['id']}")
    fresh_copy(root, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    if index >= len(lines) or source_text(lines[index]) != row["old"]:
        return "stale, its file changed during the run", ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    if run_bounded(make_command(copy, COMPILE), timeout) != 0:
        return "does not build", ""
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


def run_proof(root, work, row, command, timeout):
    """Runs a row's proof command in a fresh copy, whose own work folder
    keeps the proof's files. The log stays beside the copy."""
    copy = os.path.join(work, f"p{row['id']}")
    log = os.path.join(work, f"p{row['id']}.log")
    fresh_copy(root, copy)
    start = time.time()
    result = run_bounded(make_command(copy, command), timeout, log)
    took = f"{time.time() - start:.0f}s"
    with open(log, errors="replace") as handle:
        output = handle.read()
    if result is None:
        return "not proved (time-out)", took
    if "not proved" in output:
        return "not proved", took
    if result != 0:
        return f"not proved (exit {result})", took
    if "proved equivalent" not in output:
        return "not proved (no verdict)", took
    shutil.rmtree(copy, ignore_errors=True)
    return "proved", took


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
    jobs = args.jobs or default_jobs()

    def failing_runs(row):
        index, stale = locate(root, row)
        if index is None:
            return stale, []
        status, _ = run_row(root, work, row, index, args.timeout, keep=True)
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
    table = read_table()
    name = os.path.splitext(os.path.basename(TABLE))[0]
    rows = table
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print(f"{name}: no row selected")
        return 1
    root = os.getcwd()
    work = os.path.join(root, work_folder())
    os.makedirs(work, exist_ok=True)
    jobs = args.jobs or default_jobs()

    # The waiver limit holds for the whole table, whichever rows run
    waivers = sum(judgement(row)[0] == "waived" for row in table)
    over_limit = waivers > MAX_WAIVED
    if over_limit:
        print(f"{name}: {waivers} waived rows, at most {MAX_WAIVED} allowed, so every waiver fails")

    # Where each row stands and how it is judged
    plans = []
    for row in rows:
        index, stale = locate(root, row)
        kind, detail = judgement(row)
        moved = ""
        if index is not None and index != int(row["line"]) - 1:
            moved = f", moved to line {index + 1}"
        plans.append((row, index, stale, kind, detail, moved))

    # Every test must pass on an unmutated copy, or its kills mean nothing.
    # The baselines go first, so that their rows can start while the proofs run.
    tests = sorted({detail for _, index, _, kind, detail, _ in plans if kind == "test" and index is not None})
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        baselines = {}
        for number, test in enumerate(tests):
            baselines[pool.submit(baseline_check, root, work, test, number, args.timeout)] = test
        for row, index, _, kind, detail, _ in plans:
            if kind == "proof" and index is not None:
                outcomes[row["id"]] = pool.submit(run_proof, root, work, row, detail, args.proof_timeout)
        passing = {}
        for future in concurrent.futures.as_completed(baselines):
            test = baselines[future]
            passing[test], took = future.result()
            print(f"baseline {test}: {'passes' if passing[test] else 'FAILS'} {took}", flush=True)
            if not passing[test]:
                continue
            for row, index, _, kind, detail, _ in plans:
                if kind == "test" and index is not None and detail == test:
                    outcomes[row["id"]] = pool.submit(run_row, root, work, row, index, args.timeout)

        # Verdicts in table order
        counts = {"killed": 0, "proved": 0, "waived": 0, "failed": 0}
        results = []
        for row, index, stale, kind, detail, moved in plans:
            label = f"mutant {row['id']} ({row['unit']}, {row['test'] if kind != 'proof' else 'make ' + detail})"
            if index is None:
                status, took = stale, ""
            elif kind == "unparsed":
                status, took = f"unparsed note, {detail}", ""
            elif kind == "waived":
                status, took = ("waived over the limit" if over_limit else "waived"), ""
            elif kind == "test" and not passing[detail]:
                status, took = "not judged, its test fails unmutated", ""
            else:
                status, took = outcomes[row["id"]].result()
            if status in ("killed", "proved", "waived"):
                counts[status] += 1
            else:
                counts["failed"] += 1
            verdict = f"{status} {took}".rstrip() + moved
            if kind == "waived":
                verdict += f": {detail}"
            print(f"{label}: {verdict}", flush=True)
            results.append((row["id"], status, took, moved.lstrip(", ")))

    with open(os.path.join(work, "results.tsv"), "w") as handle:
        for result in results:
            handle.write("\t".join(result) + "\n")
    print(
        f"{name}: {len(rows)} rows, {counts['killed']} killed, {counts['proved']} proved, "
        f"{counts['waived']} waived, {counts['failed']} failed"
    )
    return 0 if counts["failed"] == 0 else 1


def main():
    global TABLE, COMPILE
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default=TABLE, help="mutant table, one for each block")
    parser.add_argument("--compile", default=COMPILE, help="make target that tells a mutant that does not build")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", default="ouessant")
    draw_parser.add_argument("unit", nargs="+", help="UNIT[+UNIT..]:COUNT:MAKE_TARGET")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--units", default="", help="only the rows of these units, comma separated")
    run_parser.add_argument("--timeout", type=int, default=900, help="seconds for a baseline, a build or a test")
    run_parser.add_argument("--proof-timeout", type=int, default=3600, help="seconds for a proof command")
    run_parser.add_argument(
        "--jobs", type=int, default=0, help="rows and proofs at once, half the cores and two at least by default"
    )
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
