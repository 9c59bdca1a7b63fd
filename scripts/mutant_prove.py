#!/usr/bin/env python3
"""Proves a mutant row of a table equivalent to the RTL of its module."""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys

from mutants import read_table, work_folder
import mutants


def prove(args):
    """Proves one row's mutant equivalent to the RTL of its module."""
    rows = {row["id"]: row for row in read_table()}
    row = rows[args.id]
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    work = os.path.abspath(os.path.join(work_folder(), f"prove{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gate"))
    with open(row["file"]) as handle:
        text = handle.read()
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].split("//")[0].strip() == row["old"]):
        # Follow a moved line only where its text is found once
        matches = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            print(f"mutant {row['id']}: line gone")
            return 1
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    gate_file = os.path.join(work, "gate", os.path.basename(row["file"]))
    with open(gate_file, "w") as handle:
        handle.writelines(lines)
    if args.valid or args.start or args.qualify:
        return prove_qualified(row, module, work, gate_file, args.valid, args.start, args.undefined, args.qualify)
    root = os.getcwd()
    sources = sorted(os.path.join(root, "rtl", name) for name in os.listdir("rtl") if name.endswith(".v"))
    gate_sources = [gate_file if os.path.basename(path) == os.path.basename(row["file"]) else path for path in sources]
    include = os.path.join(root, "rtl", "include")
    if args.method == "cells":
        return prove_cells(row, module, work, sources, gate_sources, include)
    job = os.path.join(work, "job.eqy")
    with open(job, "w") as handle:
        for side, files in (("gold", sources), ("gate", gate_sources)):
            handle.write(f"[{side}]\nread_verilog -I {include} {' '.join(files)}\n")
            handle.write(f"prep -top {module}\nmemory_map\nopt_clean\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    result = subprocess.run(
        ["eqy", "-j", str(os.cpu_count() or 1), "-f", job, "-d", os.path.join(work, "run")],
        capture_output=True,
        text=True,
    )
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"mutant {row['id']} ({module}): {'proved equivalent' if proved else 'not proved'}")
    return 0 if proved else 1


def prove_cells(row, module, work, sources, gate_sources, include):
    """Proves the mutant equal with the synthesis tool's equivalence cells.

    Both copies are flattened, every net of the same name gets an
    equivalence cell, and the cells are proved by SAT over a few cycles and
    then by induction over any state in which the matched registers agree.
    That is a stronger claim than equality from reset, and it closes at once
    where a fault leaves every register's next value unchanged, such as a
    sign or zero extension that the assignment cuts back.
    """
    script = os.path.join(work, "equiv.ys")
    with open(script, "w") as handle:
        for side, files in (("gold", sources), ("gate", gate_sources)):
            handle.write(f"read_verilog -I {include} {' '.join(files)}\n")
            handle.write(f"prep -top {module}\nmemory_map\nflatten\nopt_clean\n")
            handle.write(f"rename {module} {side}\ndesign -stash {side}\n")
        handle.write("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n")
        handle.write("equiv_make gold gate equiv\nhierarchy -top equiv\nasync2sync\n")
        handle.write("equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n")
    log = os.path.join(work, "equiv.log")
    result = subprocess.run(["yosys", "-q", "-l", log, "-s", script], capture_output=True, text=True)
    with open(log, errors="replace") as handle:
        proved = result.returncode == 0 and "Equivalence successfully proven!" in handle.read()
    print(f"mutant {row['id']} ({module}, equivalence cells): {'proved equivalent' if proved else 'not proved'}")
    return 0 if proved else 1


def module_ports(module, sources, include):
    """Port names, directions and widths of a module, as synthesis reads it."""
    out = os.path.abspath(os.path.join(work_folder(), f"{module}_ports.json"))
    script = f"read_verilog -I {include} {' '.join(sources)}; hierarchy -top {module}; proc; write_json {out}"
    subprocess.run(["yosys", "-q", "-p", script], check=True, capture_output=True)
    with open(out) as handle:
        data = json.load(handle)
    ports = data["modules"][module]["ports"]
    return [(name, info["direction"], len(info["bits"])) for name, info in ports.items()]


def prove_qualified(row, module, work, gate_file, valid, start="", undefined="", qualify=""):
    """Proves the mutant equal at the ports where the data outputs count.

    With a valid output, that output must match in every cycle after reset,
    and the other outputs must match whenever it is high, which is how the
    module's one user reads them. With a start bit (OUTPUT:BIT, or
    OUTPUT:BIT:CLEAR_BIT for a bit that must be clear beside it) instead, the
    outputs named undefined may differ until the gold copy first shows that
    bit, as the specification leaves them undefined until then, and every
    other output must match in every cycle. With a list of OUTPUT:VALID
    pairs, each named output must match only while its valid output is high
    in the gold copy, and every other output in every cycle. The proof is unbounded from a
    reset: k-induction to depth 24, which closes on a pipeline without
    feedback, with PDR beside it, after the logic the two copies share is
    merged.
    """
    root = os.getcwd()
    include = os.path.join(root, "rtl", "include")
    gold_file = os.path.join(root, row["file"])
    # The modules it instantiates, such as the shared adder, read once for both copies
    others = sorted(
        os.path.join(root, "rtl", name)
        for name in os.listdir(os.path.join(root, "rtl"))
        if name.endswith(".v") and name != os.path.basename(row["file"])
    )
    ports = module_ports(module, [gold_file] + others, include)
    pairs = dict(pair.split(":") for pair in filter(None, qualify.split(",")))
    markers = [valid or start.split(":")[0]] if (valid or start) else []
    for marker in markers + list(pairs) + list(pairs.values()):
        if not any(name == marker and direction == "output" for name, direction, _ in ports):
            print(f"mutant {row['id']}: {module} has no output {marker}")
            return 1
    loose = set(filter(None, undefined.split(",")))
    with open(gate_file) as handle:
        gate_text = handle.read()
    renamed = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_gate", gate_text, count=1)
    with open(gate_file, "w") as handle:
        handle.write(renamed)
    lines = ["module mutant_miter (", "    input wire clk,"]
    inputs = [(n, w) for n, d, w in ports if d == "input" and n != "clk"]
    outputs = [(n, w) for n, d, w in ports if d == "output"]
    lines.append(",\n".join(f"    input wire [{w - 1}:0] {n}" for n, w in inputs))
    lines.append(");")
    for side in ("gold", "gate"):
        for name, width in outputs:
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
    for side, name in (("gold", module), ("gate", f"{module}_gate")):
        connections = [f"      .clk(clk)"] + [f"      .{n}({n})" for n, _ in inputs]
        connections += [f"      .{n}({side}_{n})" for n, _ in outputs]
        lines.append(f"  {name} u_{side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines += [
        "  reg started = 1'b0;",
        "  always @(posedge clk) started <= 1'b1;",
    ]
    if valid:
        lines += [
            "  always @* begin",
            "    if (!started) assume (!rst_n);",
            f"    if (started) assert (gold_{valid} == gate_{valid});",
        ]
        for name, _ in outputs:
            if name != valid:
                lines.append(f"    if (started && gold_{valid}) assert (gold_{name} == gate_{name});")
    elif pairs:
        lines += [
            "  always @* begin",
            "    if (!started) assume (!rst_n);",
        ]
        for name, _ in outputs:
            guard = f"started && gold_{pairs[name]}" if name in pairs else "started"
            lines.append(f"    if ({guard}) assert (gold_{name} == gate_{name});")
    else:
        name, bit, *clear = start.split(":")
        shown = f"gold_{name}[{bit}]" + "".join(f" && !gold_{name}[{other}]" for other in clear)
        lines += [
            "  reg seen = 1'b0;",
            f"  wire now_seen = seen || ({shown});",
            "  always @(posedge clk) seen <= rst_n && now_seen;",
            "  always @* begin",
            "    if (!started) assume (!rst_n);",
        ]
        for output, _ in outputs:
            guard = "started && now_seen" if output in loose else "started"
            lines.append(f"    if ({guard}) assert (gold_{output} == gate_{output});")
    lines += ["  end", "endmodule", ""]
    miter = os.path.join(work, "mutant_miter.sv")
    with open(miter, "w") as handle:
        handle.write("\n".join(lines))
    job = os.path.join(work, "job.sby")
    with open(job, "w") as handle:
        handle.write("[options]\nmode prove\ndepth 24\n\n[engines]\nsmtbmc bitwuzla\nabc pdr\n\n[script]\n")
        handle.write(f"read_verilog -I {include} {gold_file} {gate_file} {' '.join(others)}\n")
        handle.write(f"read_verilog -formal -sv {miter}\n")
        # Logic the two copies share is merged first, so the solvers see only
        # the cone that the mutant changed
        handle.write("prep -top mutant_miter\nflatten\nasync2sync\nopt_merge -share_all\nopt_clean\n")
    result = subprocess.run(["sby", "-f", job, "-d", os.path.join(work, "sby")], capture_output=True, text=True)
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    qualifier = valid or (qualify if pairs else f"{start} for {undefined}")
    print(f"mutant {row['id']} ({module}, outputs qualified by {qualifier}): {'proved equivalent' if proved else 'not proved'}")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=mutants.TABLE, help="mutant table, one for each block")
    parser.add_argument("id")
    parser.add_argument("--valid", default="", help="compare the other outputs only while this one is high")
    parser.add_argument("--start", default="", help="OUTPUT:BIT[:CLEAR_BIT] after which the undefined outputs count")
    parser.add_argument("--undefined", default="", help="outputs left undefined until the start bit")
    parser.add_argument("--qualify", default="", help="OUTPUT:VALID pairs, each output compared only while its valid is high")
    parser.add_argument(
        "--method", choices=("eqy", "cells"), default="eqy", help="for an unqualified proof: eqy, or equivalence cells"
    )
    args = parser.parse_args()
    mutants.TABLE = args.table
    return prove(args)


if __name__ == "__main__":
    sys.exit(main())
