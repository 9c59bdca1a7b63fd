#!/usr/bin/env python3
"""Runs each planted fault of formal/twins.tsv against its proof and against
the proof's bound checker in simulation, each in a copy of the repository."""
import argparse
import collections
import csv
import os
import re
import shlex
import shutil
import sys

from mutants import run_bounded

TABLE = "formal/twins.tsv"
WORK = os.path.join("build", "twins")

# A failed concurrent assertion and the line with its scope after it
ASSERT_FAIL = re.compile(r"^ERROR: .*concurrent assertion failed")
SCOPE = re.compile(r"Scope: (\S+)")
OWN_ERROR = re.compile(r"^(ERROR|FATAL|FAIL)\b")


def read_table(path):
    with open(path) as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def fresh_copy(root, copy):
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


def plant(copy, row):
    """Replaces the row's old text, which must occur exactly once. A \\n in
    the table stands for a line break."""
    path = os.path.join(copy, row["file"])
    old, new = (row[key].replace("\\n", "\n") for key in ("old", "new"))
    with open(path) as handle:
        text = handle.read()
    if text.count(old) != 1:
        return False
    with open(path, "w") as handle:
        handle.write(text.replace(old, new))
    return True


def run_proof(copy, proof, timeout):
    """Status word of one proof task in the copy: PASS, FAIL, UNKNOWN and so
    on, or NONE when the proof left no status."""
    folder, _, task = proof.partition(":")
    out = os.path.abspath(os.path.join(copy, "build", "formal", folder))
    os.makedirs(os.path.dirname(out), exist_ok=True)
    command = ["sby", "-f", "--prefix", out, f"{folder}.sby"] + ([task] if task else [])
    log = out + (f"_{task}" if task else "") + ".log"
    run_bounded(command, timeout, log, cwd=os.path.join(copy, "formal", folder))
    status = out + (f"_{task}" if task else "") + "/status"
    if not os.path.exists(status):
        return "NONE", ""
    with open(status) as handle:
        words = handle.read().split()
    step = ""
    with open(log, errors="replace") as handle:
        for line in handle:
            found = re.search(r"(?:failed|[Cc]ounterexample).*?step (\d+)", line)
            if found:
                step = found.group(1)
                break
    return (words[0] if words else "NONE"), step


def run_benches(copy, runs, jobs, timeout):
    """Runs the row's make command in the copy. Returns its exit status, the
    runs in which each assertion failed, and the bench's own errors."""
    # Every target of the row runs, also after one has failed
    command = ["make", "-k", "--no-print-directory"] + shlex.split(runs) + [f"TB_JOBS={jobs}"]
    log = os.path.join(copy, "build", "twin_runs.txt")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    status = run_bounded(command, timeout, log, cwd=copy)
    fired = collections.defaultdict(set)
    own = 0
    for folder, _, files in os.walk(os.path.join(copy, "build")):
        for name in files:
            if not name.endswith(".log") or folder.startswith(os.path.join(copy, "build", "formal")):
                continue
            with open(os.path.join(folder, name), errors="replace") as handle:
                lines = handle.readlines()
            for index, line in enumerate(lines):
                if ASSERT_FAIL.match(line):
                    scope = SCOPE.search(lines[index + 1]) if index + 1 < len(lines) else None
                    label = scope.group(1).split(".")[-1] if scope else "unnamed"
                    fired[label].add(os.path.splitext(name)[0])
                elif OWN_ERROR.match(line):
                    own += 1
    return status, fired, own


def summary(fired):
    return ", ".join(f"{label} ({' '.join(sorted(runs))})" for label, runs in sorted(fired.items())) or "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--ids", default="", help="only these rows, comma separated")
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once within a row")
    parser.add_argument("--proof-timeout", type=int, default=900)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("formal-twins: no row selected")
        return 1
    root = os.getcwd()
    os.makedirs(WORK, exist_ok=True)

    # Every bench must pass unfaulted, with no assertion of a twin failing
    baseline = {}
    for index, runs in enumerate(sorted({row["runs"] for row in rows})):
        copy = os.path.join(WORK, f"baseline{index}")
        fresh_copy(root, copy)
        status, fired, own = run_benches(copy, runs, args.jobs, args.timeout)
        baseline[runs] = status == 0 and not fired and not own
        print(f"baseline {runs}: {'passes' if baseline[runs] else 'FAILS'} (assertions failed: {summary(fired)})")
        shutil.rmtree(copy, ignore_errors=True)

    passed = failed = 0
    results = []
    for row in rows:
        twins = set(row["twin"].split(","))
        copy = os.path.join(WORK, row["id"])
        fresh_copy(root, copy)
        if not plant(copy, row):
            print(f"FAIL {row['id']}: fault text not found once in {row['file']}")
            failed += 1
            results.append((row["id"], "stale", "", "", ""))
            continue
        proof, step = run_proof(copy, row["proof"], args.proof_timeout)
        status, fired, own = run_benches(copy, row["runs"], args.jobs, args.timeout)
        caught = {label: runs for label, runs in fired.items() if label in twins}
        others = {label: runs for label, runs in fired.items() if label not in twins}
        proof_text = proof + (f" at step {step}" if step else "")
        bench_text = "time-out" if status is None else ("passes" if status == 0 else "fails")
        # A proof that errs, times out or leaves no status has not refuted
        # the fault. UNKNOWN is a failed induction step.
        good = proof in ("FAIL", "UNKNOWN") and bool(caught) and baseline[row["runs"]]
        verdict = "pass" if good else "FAIL"
        print(
            f"{verdict} {row['id']}: proof {row['proof']} {proof_text}; twin "
            f"{'caught by ' + summary(caught) if caught else 'missed'}; other assertions "
            f"{summary(others)}; bench {bench_text}, {own} error lines"
        )
        results.append((row["id"], proof_text, summary(caught) if caught else "missed", summary(others), bench_text))
        if good:
            passed += 1
            shutil.rmtree(copy, ignore_errors=True)
        else:
            failed += 1

    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        for result in results:
            handle.write("\t".join(result) + "\n")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
