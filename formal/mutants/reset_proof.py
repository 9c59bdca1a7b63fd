"""Proof of a mutant row from reset at the ports of its module or of one that holds it."""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

import numpy as np

# Search limits
SIM_FRAMES = 24
BMC_FRAMES = 12
BMC_SECONDS = 60
PDR_SECONDS = 600
ROUNDS = 40

ONES = np.uint64(0xFFFFFFFFFFFFFFFF)


def lay_copies(row, text, work):
    """Source trees work/gold and work/gate that differ only in the planted file.

    Synthesis names cells after their source path, so both copies are read
    through the same relative paths and their netlists carry the same names.
    """
    names = sorted(name for name in os.listdir("rtl") if name.endswith(".v"))
    for side in ("gold", "gate"):
        folder = os.path.join(work, side, "rtl")
        os.makedirs(folder)
        os.symlink(os.path.abspath(os.path.join("rtl", "include")), os.path.join(folder, "include"))
        for name in names:
            target = os.path.join(folder, name)
            if side == "gate" and name == os.path.basename(row["file"]):
                with open(target, "w") as handle:
                    handle.write(text)
            else:
                os.symlink(os.path.abspath(os.path.join("rtl", name)), target)
    return [os.path.join("rtl", name) for name in names]


def run_yosys(script, folder, log):
    with open(os.path.join(folder, "script.ys"), "w") as handle:
        handle.write(script)
    return subprocess.run(["yosys", "-q", "-l", log, "script.ys"], cwd=folder, capture_output=True, text=True)


def copy_ports(module, sources, work):
    """Port names, directions and widths of a module, as synthesis reads it."""
    folder = os.path.join(work, "gold")
    script = f"read_verilog -I rtl/include {' '.join(sources)}\nhierarchy -top {module}\nproc\nwrite_json ports.json\n"
    if run_yosys(script, folder, os.path.join(work, "ports.log")).returncode != 0:
        return None
    with open(os.path.join(folder, "ports.json")) as handle:
        data = json.load(handle)
    ports = data["modules"][module]["ports"]
    return [(name, info["direction"], len(info["bits"])) for name, info in ports.items()]


def qualifiers(args, outputs):
    """Maps each output that does not count in every cycle to the output whose
    high bit lets it count, or to '' for one left undefined until the start bit."""
    rules = {}
    if args.valid:
        rules.update({name: args.valid for name, _ in outputs if name != args.valid})
    for pair in filter(None, args.qualify.split(",")):
        name, valid = pair.split(":")
        rules[name] = valid
    if args.start:
        rules.update({name: "" for name in filter(None, args.undefined.split(","))})
    markers = [args.start.split(":")[0]] if args.start else []
    names = {name for name, _ in outputs}
    for name in list(rules) + [valid for valid in rules.values() if valid] + markers:
        if name not in names:
            raise ValueError(f"no output {name}")
    for name in [valid for valid in rules.values() if valid] + markers:
        if name in rules:
            raise ValueError(f"{name} qualifies other outputs, so it must count in every cycle")
    return rules


def wrapper_text(scope, ports, rules, start):
    """A top around one copy of the scope that holds it in reset in the first
    cycle and drives each output to 0 in the cycles in which it does not count."""
    inputs = [(n, w) for n, d, w in ports if d == "input" and n not in ("clk", "rst_n")]
    outputs = [(n, w) for n, d, w in ports if d == "output"]
    has_reset = any(name == "rst_n" for name, _, _ in ports)
    declared = [f"    input wire [{w - 1}:0] {n}" for n, w in inputs] + [f"    output wire [{w - 1}:0] q_{n}" for n, w in outputs]
    lines = ["module prove_top (", "    input wire clk,", "    input wire rst_n,", ",\n".join(declared), ");"]
    lines += [f"  wire [{w - 1}:0] {n};" for n, w in outputs]
    lines += ["  reg started = 1'b0;", "  wire reset_n = started && rst_n;", "", "  always @(posedge clk) started <= 1'b1;", ""]
    connections = ["      .clk(clk)"] + (["      .rst_n(reset_n)"] if has_reset else [])
    connections += [f"      .{n}({n})" for n, _ in inputs + outputs]
    lines += [f"  {scope} u_dut (", ",\n".join(connections), "  );", ""]
    if start:
        name, bit, *clear = start.split(":")
        shown = f"{name}[{bit}]" + "".join(f" && !{name}[{other}]" for other in clear)
        lines += [
            "  reg seen = 1'b0;",
            f"  wire seen_now = reset_n && (seen || ({shown}));",
            "",
            "  always @(posedge clk) seen <= seen_now;",
            "",
        ]
    for name, width in outputs:
        if name in rules:
            lines.append(f"  assign q_{name} = {name} & {{{width}{{{rules[name] or 'seen_now'}}}}};")
        else:
            lines.append(f"  assign q_{name} = {name};")
    lines += ["endmodule", ""]
    return "\n".join(lines)


def start_synthesis(folder, sources):
    """Starts synthesis of one copy down to an AIGER netlist of AND gates and
    zero-initialized latches, with a free input for the first value of every
    register without reset.

    The asynchronous resets become synchronous. That is exact here, because
    the synchronized reset moves only just after a rising clock edge.
    """
    script = [
        f"read_verilog -I rtl/include {' '.join(sources)}",
        "read_verilog prove_top.v",
        "hierarchy -top prove_top",
        "prep -top prove_top",
        "peepopt",
        "opt -noff -keepdc -fast",
        "memory_map",
        "opt -noff -keepdc -fast",
        "flatten",
        "async2sync",
        "techmap",
        "setundef -anyseq",
        "dffunmap",
        "select -assert-none t:$_DFF_N_",
        "aigmap",
        "write_aiger -zinit -vmap netlist.map netlist.aig",
    ]
    with open(os.path.join(folder, "script.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    command = ["yosys", "-q", "-l", "synth.log", "script.ys"]
    return subprocess.Popen(command, cwd=folder, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)


def read_aiger(path):
    with open(path, "rb") as handle:
        data = handle.read()
    end = data.index(b"\n")
    inputs, latch_count, output_count, and_count = [int(x) for x in data[:end].split()[2:6]]
    position = end + 1
    rows = []
    for _ in range(latch_count + output_count):
        end = data.index(b"\n", position)
        rows.append(int(data[position:end].split()[0]))
        position = end + 1
    ands = np.zeros((and_count, 2), dtype=np.int64)
    base = 2 * (inputs + latch_count + 1)
    for k in range(and_count):
        deltas = []
        for _ in range(2):
            value = shift = 0
            while True:
                byte = data[position]
                position += 1
                value |= (byte & 0x7F) << shift
                if byte < 0x80:
                    break
                shift += 7
            deltas.append(value)
        first = base + 2 * k - deltas[0]
        ands[k] = (first, first - deltas[1])
    return {"inputs": inputs, "latches": rows[:latch_count], "outputs": rows[latch_count:], "ands": ands}


def write_aiger(path, inputs, latches, outputs, ands):
    count = len(ands)
    out = bytearray(f"aig {inputs + len(latches) + count} {inputs} {len(latches)} {len(outputs)} {count}\n".encode())
    out += "".join(f"{lit}\n" for lit in latches).encode()
    out += "".join(f"{lit}\n" for lit in outputs).encode()
    base = 2 * (inputs + len(latches) + 1)
    for k, (first, second) in enumerate(ands):
        for delta in (base + 2 * k - first, first - second):
            while delta >= 0x80:
                out.append((delta & 0x7F) | 0x80)
                delta >>= 7
            out.append(delta)
    with open(path, "wb") as handle:
        handle.write(bytes(out))


def read_map(path):
    """Input, first-value, latch and output names of a netlist, by index."""
    names = {"input": {}, "init": {}, "latch": {}, "output": {}}
    with open(path) as handle:
        for line in handle:
            if line.startswith("wire"):
                continue
            fields = line.split(maxsplit=3)
            if fields[0] in names:
                kind, index, bit, name = fields
                names[kind].setdefault(int(index), []).append(f"{name.strip()}[{bit}]")
    return names


def port_bits(entries, prefix):
    """(index, port, bit) of the nets that carry a top-level port."""
    result = []
    for index, aliases in sorted(entries.items()):
        for alias in aliases:
            found = re.fullmatch(rf"{prefix}(\w+)\[(\d+)\]", alias)
            if found:
                result.append((index, found.group(1), int(found.group(2))))
                break
    return result


class Simulation:
    """Bit-parallel simulation of an AIGER netlist, 64 runs to a word."""

    def __init__(self, net):
        self.inputs = net["inputs"]
        self.base = self.inputs + len(net["latches"]) + 1
        ands = net["ands"]
        self.vars = ands >> 1
        self.inverted = (ands & 1).astype(bool)
        level = np.zeros(self.base + len(ands), dtype=np.int32)
        first, second = self.vars[:, 0].tolist(), self.vars[:, 1].tolist()
        for k in range(len(ands)):
            level[self.base + k] = max(level[first[k]], level[second[k]]) + 1
        order = np.argsort(level[self.base :], kind="stable")
        cuts = np.flatnonzero(np.diff(level[self.base :][order])) + 1
        self.levels = np.split(order, cuts)
        latches = np.array(net["latches"], dtype=np.int64)
        outputs = np.array(net["outputs"], dtype=np.int64)
        self.latch_vars, self.latch_inverted = latches >> 1, (latches & 1).astype(bool)
        self.output_vars, self.output_inverted = outputs >> 1, (outputs & 1).astype(bool)

    def run(self, frames):
        """Yields the latch values after each frame of inputs, and its output values."""
        words = frames[0].shape[1]
        values = np.zeros((self.base + len(self.vars), words), dtype=np.uint64)
        state = np.zeros((len(self.latch_vars), words), dtype=np.uint64)
        for frame in frames:
            values[1 : self.inputs + 1] = frame
            values[self.inputs + 1 : self.base] = state
            for index in self.levels:
                first = values[self.vars[index, 0]]
                first[self.inverted[index, 0]] ^= ONES
                second = values[self.vars[index, 1]]
                second[self.inverted[index, 1]] ^= ONES
                values[self.base + index] = first & second
            state = values[self.latch_vars]
            state[self.latch_inverted] ^= ONES
            outputs = values[self.output_vars]
            outputs[self.output_inverted] ^= ONES
            yield state, outputs


class Miter:
    """Both copies on the same inputs, the first values of their registers
    without reset included, so that they start from the same state.

    A latch pair that is not loose is merged into the original's latch, and the
    two copies' next values of it are compared like a port. The merge is exact
    up to the first cycle in which such a comparison fails, so a port that
    differs in that cycle differs in the copies too, and a latch that does is
    made loose before the search is repeated.
    """

    def __init__(self, gold, gate, loose):
        self.inputs = gold["inputs"]
        count = len(gold["latches"])
        self.loose = sorted(loose)
        slot = {j: k for k, j in enumerate(self.loose)}
        self.ands = []
        self.table = {}
        self.next_var = self.inputs + count + len(self.loose) + 1
        self.first_and = self.next_var
        first_latch = self.inputs + 1
        gold_map = self.copy(gold, lambda j: first_latch + j)
        gate_map = self.copy(gate, lambda j: first_latch + count + slot[j] if j in slot else first_latch + j)
        self.latches = [gold_map[lit] for lit in gold["latches"]]
        self.latches += [gate_map[gate["latches"][j]] for j in self.loose]
        self.gold_ports = [gold_map[lit] for lit in gold["outputs"]]
        self.gate_ports = [gate_map[lit] for lit in gate["outputs"]]
        self.checks = []
        for k, (a, b) in enumerate(zip(self.gold_ports, self.gate_ports)):
            if a != b:
                self.checks.append((self.xor(a, b), "port", k))
        for j in range(count):
            a, b = gold_map[gold["latches"][j]], gate_map[gate["latches"][j]]
            if j not in slot and a != b:
                self.checks.append((self.differ(a, b), "latch", j))

    def conjoin(self, a, b):
        if a > b:
            a, b = b, a
        if a == 0 or a ^ 1 == b:
            return 0
        if a == 1 or a == b:
            return b
        lit = self.table.get((a, b))
        if lit is None:
            lit = 2 * self.next_var
            self.next_var += 1
            self.ands.append((b, a))
            self.table[(a, b)] = lit
        return lit

    def xor(self, a, b):
        return self.conjoin(self.conjoin(a, b ^ 1) ^ 1, self.conjoin(a ^ 1, b) ^ 1) ^ 1

    def fanins(self, lit):
        """The two inputs of the AND gate of a literal, or None for an input or a latch."""
        index = (lit >> 1) - self.first_and
        return self.ands[index] if index >= 0 else None

    def mux(self, lit):
        """(select, value when low, value when high) of a literal that is a multiplexer."""
        if not lit & 1 or self.fanins(lit) is None:
            return None
        first, second = self.fanins(lit)
        if not first & 1 or not second & 1 or self.fanins(first) is None or self.fanins(second) is None:
            return None
        for one, other in ((first ^ 1, second ^ 1), (second ^ 1, first ^ 1)):
            for select in self.fanins(one):
                if select ^ 1 in self.fanins(other):
                    low = [x for x in self.fanins(one) if x != select]
                    high = [x for x in self.fanins(other) if x != select ^ 1]
                    if len(low) == 1 and len(high) == 1:
                        return select ^ 1, low[0], high[0]
        return None

    def differ(self, a, b):
        """A literal that is high where a and b differ. Where both are a
        multiplexer on the same select with one input in common, as at a
        register's enable or a memory word's write, the common input drops
        out, so that a held value does not pull its register into the check."""
        gold, gate = self.mux(a), self.mux(b)
        if gold and gate and gold[0] == gate[0]:
            select, gold_low, gold_high = gold
            _, gate_low, gate_high = gate
            if gold_low == gate_low:
                return self.conjoin(select, self.differ(gold_high, gate_high))
            if gold_high == gate_high:
                return self.conjoin(select ^ 1, self.differ(gold_low, gate_low))
        return self.xor(a, b)

    def copy(self, net, latch_var):
        """Literals of a copy's nets in the miter, its gates hashed into the shared table."""
        inputs = net["inputs"]
        listed = list(range(2 * (inputs + 1))) + [0] * 2 * (len(net["latches"]) + len(net["ands"]))
        for j in range(len(net["latches"])):
            lit = 2 * latch_var(j)
            listed[2 * (inputs + 1 + j)], listed[2 * (inputs + 1 + j) + 1] = lit, lit + 1
        base = inputs + len(net["latches"]) + 1
        for k, (first, second) in enumerate(net["ands"].tolist()):
            lit = self.conjoin(listed[first], listed[second])
            listed[2 * (base + k)], listed[2 * (base + k) + 1] = lit, lit ^ 1
        return listed

    def write(self, path):
        write_aiger(path, self.inputs, self.latches, [lit for lit, _, _ in self.checks], self.ands)

    def net(self):
        """The miter with the comparisons and then both copies' ports as outputs."""
        ands = np.array(self.ands, dtype=np.int64).reshape(-1, 2)
        outputs = [lit for lit, _, _ in self.checks] + self.gold_ports + self.gate_ports
        return {"inputs": self.inputs, "latches": self.latches, "outputs": outputs, "ands": ands}


def random_frames(inputs, reset_input, frames, seed):
    """64 runs of random inputs, with the reset asserted in one cycle in 16."""
    generator = np.random.default_rng(seed)
    result = []
    for _ in range(frames):
        frame = generator.integers(0, 2**64, size=(inputs, 1), dtype=np.uint64)
        draw = generator.integers(0, 2**64, size=(4, 1), dtype=np.uint64)
        frame[reset_input] = ~(draw[0] & draw[1] & draw[2] & draw[3])
        result.append(frame)
    return result


def run_abc(commands, work):
    """Runs ABC on the miter: 'proved', 'failed' with a counterexample, or 'undecided'."""
    result = subprocess.run(["yosys-abc", "-c", commands], cwd=work, capture_output=True, text=True)
    if re.search(r"Output \d+ of miter .* was asserted in frame \d+", result.stdout):
        return "failed"
    if "Property proved" in result.stdout:
        return "proved"
    return "undecided"


def read_cex(path, inputs, latches):
    """Input frames of a counterexample that ABC wrote, from the all-zero state."""
    with open(path) as handle:
        text = "".join(line.split("#")[0].strip() for line in handle)
    if set(text) - {"0", "1"} or len(text) <= latches or (len(text) - latches) % inputs or "1" in text[:latches]:
        raise ValueError("the counterexample cannot be read")
    body = text[latches:]
    frames = []
    for k in range(0, len(body), inputs):
        bits = np.array([int(c) for c in body[k : k + inputs]], dtype=np.uint64)
        frames.append((bits * ONES).reshape(inputs, 1))
    return frames


class Trace:
    """Replays a run on the miter and writes, for each cycle, the reset, the
    inputs that changed and the ports on which the copies differ."""

    def __init__(self, input_bits, port_bits_list, work):
        self.input_bits = input_bits
        self.port_bits = port_bits_list
        self.path = os.path.join(work, "trace.txt")

    def write(self, miter, frames, run):
        net = miter.net()
        checks = len(miter.checks)
        ports = len(self.port_bits)
        lines, previous, differ = [], {}, {}
        for cycle, (_, outputs) in enumerate(Simulation(net).run(frames)):
            values = ((outputs[:, 0] >> np.uint64(run)) & np.uint64(1)).astype(int)
            frame = ((frames[cycle][:, 0] >> np.uint64(run)) & np.uint64(1)).astype(int)
            driven = {}
            for index, name, bit in self.input_bits:
                driven[name] = driven.get(name, 0) | int(frame[index]) << bit
            changed = " ".join(f"{n}={v:#x}" for n, v in driven.items() if n not in ("clk", "rst_n") and previous.get(n) != v)
            previous = driven
            state = "in reset" if cycle == 0 or not driven.get("rst_n", 1) else "running"
            gold, gate = values[checks : checks + ports], values[checks + ports :]
            for k in np.flatnonzero(gold != gate):
                name, bit = self.port_bits[k]
                pair = differ.setdefault(name, [0, 0])
                pair[0] |= int(gold[k]) << bit
                pair[1] |= int(gate[k]) << bit
            text = " ".join(f"{n} original {a:#x} mutant {b:#x}" for n, (a, b) in differ.items())
            lines.append(f"cycle {cycle}, {state}: {changed}".rstrip() + (f" | {text}" if text else ""))
            if differ:
                break
        with open(self.path, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        if not differ:
            return "the difference does not replay"
        where = ", ".join(f"{n} is {a:#x} in the original and {b:#x} in the mutant" for n, (a, b) in differ.items())
        return f"{where} in cycle {len(lines) - 1}, cycle 0 being the first in reset (trace in {os.path.relpath(self.path)})"


def prove_from_reset(scope, work, sources, args, report):
    """Proves the scope's ports equal from reset in every cycle in which they
    count, with the reset free to come again in any later cycle."""
    ports = copy_ports(scope, sources, work)
    if ports is None:
        return False, f"no module {scope}"
    rules = qualifiers(args, [(name, width) for name, direction, width in ports if direction == "output"])
    wrapper = wrapper_text(scope, ports, rules, args.start)
    for side in ("gold", "gate"):
        with open(os.path.join(work, side, "prove_top.v"), "w") as handle:
            handle.write(wrapper)
    started = time.time()
    jobs = [start_synthesis(os.path.join(work, side), sources) for side in ("gold", "gate")]
    if any(job.wait() != 0 for job in jobs):
        return False, "synthesis of a copy failed"
    report(f"synthesis of both copies: {time.time() - started:.0f} s")
    names = [read_map(os.path.join(work, side, "netlist.map")) for side in ("gold", "gate")]
    gold, gate = (read_aiger(os.path.join(work, side, "netlist.aig")) for side in ("gold", "gate"))
    alike = gold["inputs"] == gate["inputs"] and len(gold["latches"]) == len(gate["latches"])
    if names[0] != names[1] or not alike:
        return False, "the two netlists do not line up"
    input_bits = port_bits(names[0]["input"], "")
    output_bits = port_bits(names[0]["output"], "q_")
    if len(output_bits) != len(gold["outputs"]) or not any(name == "rst_n" for _, name, _ in input_bits):
        return False, "a port of the netlist has no name"
    trace = Trace(input_bits, [(name, bit) for _, name, bit in output_bits], work)
    reset_input = next(index for index, name, _ in input_bits if name == "rst_n")

    # Latches that part in random runs are loose from the start
    frames = random_frames(gold["inputs"], reset_input, SIM_FRAMES, 1)
    parted = np.zeros(len(gold["latches"]), dtype=bool)
    runs = zip(Simulation(gold).run(frames), Simulation(gate).run(frames))
    for cycle, ((gold_state, gold_out), (gate_state, gate_out)) in enumerate(runs):
        differs = np.bitwise_or.reduce(gold_out ^ gate_out, axis=0)[0]
        if differs:
            run = (int(differs) & -int(differs)).bit_length() - 1
            miter = Miter(gold, gate, set(np.flatnonzero(parted).tolist()))
            return False, trace.write(miter, frames[: cycle + 1], run)
        parted |= (gold_state != gate_state).any(axis=1)
    loose = set(np.flatnonzero(parted).tolist())
    report(f"random runs: {len(loose)} latches part, {time.time() - started:.0f} s")

    cex = os.path.join(work, "cex.txt")
    for round_number in range(ROUNDS):
        miter = Miter(gold, gate, loose)
        if not miter.checks:
            return True, f"{len(loose)} latches apart, nothing left to compare"
        miter.write(os.path.join(work, "miter.aig"))
        if os.path.exists(cex):
            os.remove(cex)
        status = run_abc(f"read_aiger miter.aig; strash; bmc3 -F {BMC_FRAMES} -T {BMC_SECONDS}; write_cex cex.txt", work)
        if status != "failed":
            status = run_abc(f"read_aiger miter.aig; strash; pdr -T {PDR_SECONDS}; write_cex cex.txt", work)
        report(f"round {round_number + 1}: {len(loose)} latches apart, {len(miter.checks)} comparisons, {status}, {time.time() - started:.0f} s")
        if status == "proved":
            return True, f"{len(loose)} latches apart, {round_number + 1} rounds"
        if status == "undecided":
            return False, "undecided within the search limits"
        frames = read_cex(cex, miter.inputs, len(miter.latches))
        failing = None
        for cycle, (_, values) in enumerate(Simulation(miter.net()).run(frames)):
            bits = np.flatnonzero(values[: len(miter.checks), 0])
            if len(bits):
                failing = (cycle, [miter.checks[k] for k in bits])
                break
        if failing is None:
            return False, "the counterexample does not replay"
        cycle, checks = failing
        if any(kind == "port" for _, kind, _ in checks):
            return False, trace.write(miter, frames[: cycle + 1], 0)
        loose |= {index for _, _, index in checks}
    return False, "no proof within the search limits"


def plant(row, new=""):
    """The row's file with its fault in place, or None when its line is gone."""
    with open(row["file"]) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].split("//")[0].strip() == row["old"]):
        # Follow a moved line only where its text is found once
        matches = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], new or row["new"], 1)
    return "".join(lines)


def prove_row(row, text, work, args):
    """Proves one planted row from reset and prints its verdict line. The
    options are those of the proof script: scope, valid, qualify, start and
    undefined."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    scope = args.scope or module
    label = [f"{scope} from reset"]
    if args.valid:
        label.append(f"outputs while {args.valid}")
    if args.qualify:
        label.append(args.qualify)
    if args.start:
        label.append(f"{args.undefined} undefined until {args.start}")
    copies = os.path.join(work, "copies")
    shutil.rmtree(copies, ignore_errors=True)
    sources = lay_copies(row, text, copies)
    started = time.time()
    try:
        proved, detail = prove_from_reset(scope, copies, sources, args, lambda line: print(f"  {line}", flush=True))
    except ValueError as error:
        proved, detail = False, str(error)
    verdict = "proved equivalent" if proved else "not proved"
    print(f"mutant {row['id']} ({'; '.join(label)}): {verdict}, {detail}, {time.time() - started:.0f} s")
    return 0 if proved else 1


def main():
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
    import mutants

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=mutants.TABLE, help="mutant table, one for each block")
    parser.add_argument("id")
    parser.add_argument("--scope", default="", help="module whose ports are compared, the row's own by default")
    parser.add_argument("--valid", default="", help="compare the other outputs only while this one is high")
    parser.add_argument("--qualify", default="", help="OUTPUT:VALID,... each output compared only while its valid is high")
    parser.add_argument("--start", default="", help="OUTPUT:BIT[:CLEAR_BIT] after which the undefined outputs count")
    parser.add_argument("--undefined", default="", help="outputs left undefined until the start bit")
    parser.add_argument("--new", default="", help="planted text in place of the row's, to try the proof on another fault")
    args = parser.parse_args()
    mutants.TABLE = args.table
    row = {row["id"]: row for row in mutants.read_table()}[args.id]
    text = plant(row, args.new)
    if text is None:
        print(f"mutant {row['id']}: line gone")
        return 1
    work = os.path.abspath(os.path.join(mutants.work_folder(), f"prove{row['id']}"))
    os.makedirs(work, exist_ok=True)
    return prove_row(row, text, work, args)


if __name__ == "__main__":
    sys.exit(main())
