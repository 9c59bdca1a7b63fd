"""Detector constants from the include files, profile words and replay files."""

import os
import re

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
INCLUDE = os.path.join(REPO, "rtl", "include")

_LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer|\[\d+:0\])\s+(\w+)\s*=\s*([^;]+);")


class ParseError(Exception):
    pass


def _value(text, known):
    text = text.strip()
    match = re.fullmatch(r"(\d+)'h([0-9a-fA-F_]+)", text)
    if match:
        return int(match.group(2).replace("_", ""), 16)
    expression = re.sub(r"\b([A-Z_][A-Z0-9_]*)\b", lambda m: str(known[m.group(1)]), text)
    if not re.fullmatch(r"[0-9+\-*/() ]+", expression):
        raise ParseError("cannot read localparam value %r" % text)
    return int(eval(expression.replace("/", "//")))


def read_localparams(*names):
    known = {}
    for name in names:
        with open(os.path.join(INCLUDE, name)) as handle:
            for line in handle:
                match = _LOCALPARAM.match(line)
                if match:
                    known[match.group(1)] = _value(match.group(2), known)
    return known


P = read_localparams("ous_det_defs.vh", "ous_det_regs.vh")

LANES = P["OUS_DET_LANES"]
STATES = P["OUS_DET_STATES"]
BRANCHES = P["OUS_DET_BRANCHES"]
CLASSES = P["OUS_DET_CLASSES"]
WIN = P["OUS_DET_WIN"]
WARM = P["OUS_DET_WARM"]
PROFILES = P["OUS_DET_PROFILES"]
PROF_WORDS = P["OUS_DET_PROF_WORDS"]
PROF_STRIDE = P["OUS_DET_PROF_STRIDE_WORDS"]
WORD_CLASS = P["OUS_DET_PROF_WORD_CLASS"]
WORD_MEAN = P["OUS_DET_PROF_WORD_MEAN"]
WORD_SHIFT = P["OUS_DET_PROF_WORD_SHIFT"]
BAD_BIT = P["OUS_DET_BAD_BIT"]
COUNT_W = P["OUS_DET_COUNT_W"]
SAT_CNT_W = P["OUS_DET_SAT_CNT_W"]
Z_W = P["OUS_DET_Z_W"]

# Widths the word-length study varies, named as in the include file
WIDTH_NAMES = ("Z_W", "TAP_W", "F_W", "MEAN_W", "LAMBDA_W", "E_W", "BM_W", "SM_W", "LLR_W",
               "SHIFT_E_W", "SHIFT_LLR_W")


def widths(**override):
    values = {name: P["OUS_DET_" + name] for name in WIDTH_NAMES}
    for name, value in override.items():
        if name not in values:
            raise KeyError(name)
        values[name] = int(value)
    return values


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def field(value, width):
    return int(value) & ((1 << width) - 1)


# Profile words

def pack_profile(profile, w=None):
    """The 25 words of a profile from integer tables.

    profile: taps[c] = (w0, w1, w2), lam[c], mean[b], shift_e, shift_llr.
    """
    w = w or widths()
    words = [0] * PROF_WORDS
    for c in range(CLASSES):
        taps = profile["taps"][c]
        words[WORD_CLASS + c] = (field(taps[0], w["TAP_W"]) | field(taps[1], w["TAP_W"]) << 8
                                 | field(taps[2], w["TAP_W"]) << 16 | field(profile["lam"][c], w["LAMBDA_W"]) << 24)
    for i in range(BRANCHES // 2):
        words[WORD_MEAN + i] = (field(profile["mean"][2 * i], w["MEAN_W"])
                                | field(profile["mean"][2 * i + 1], w["MEAN_W"]) << 16)
    words[WORD_SHIFT] = (field(profile["shift_e"], w["SHIFT_E_W"]) << P["OUS_DET_SHIFT_E_LSB"]
                         | field(profile["shift_llr"], w["SHIFT_LLR_W"]) << P["OUS_DET_SHIFT_LLR_LSB"])
    return words


def unpack_profile(words, w=None):
    """Integer tables of a profile; a field narrower than its space takes the low bits."""
    w = w or widths()
    taps = []
    lam = []
    for c in range(CLASSES):
        word = words[WORD_CLASS + c]
        taps.append(tuple(signed(word >> (8 * i), w["TAP_W"]) for i in range(3)))
        lam.append(field(word >> 24, w["LAMBDA_W"]))
    mean = []
    for i in range(BRANCHES // 2):
        word = words[WORD_MEAN + i]
        mean += [signed(word, w["MEAN_W"]), signed(word >> 16, w["MEAN_W"])]
    shift = words[WORD_SHIFT]
    return {
        "taps": taps,
        "lam": lam,
        "mean": mean,
        "shift_e": field(shift >> P["OUS_DET_SHIFT_E_LSB"], w["SHIFT_E_W"]),
        "shift_llr": field(shift >> P["OUS_DET_SHIFT_LLR_LSB"], w["SHIFT_LLR_W"]),
    }


def profile_writes(index, words):
    """APB writes of a profile into its shadow bank, then its commit."""
    base = P["OUS_DET_PROF_BASE"] + 4 * PROF_STRIDE * index
    writes = [(base + 4 * w, words[w]) for w in range(PROF_WORDS)]
    writes.append((P["OUS_DET_REG_PROF_COMMIT"], index))
    return writes


# Replay files

def beat_line(data, user, keep, last, dest):
    return "B %016x %03x %02x %x %x" % (data, user, keep, last, dest)


def write_stimulus(path, records):
    """records: ("W", addr, data), ("B", data, user, keep, last, dest), ("G", n), ("Y", percent)."""
    with open(path, "w") as handle:
        for record in records:
            kind = record[0]
            if kind == "W":
                handle.write("W %03x %08x\n" % (record[1], record[2]))
            elif kind == "B":
                handle.write(beat_line(*record[1:]) + "\n")
            elif kind in ("G", "Y"):
                handle.write("%s %d\n" % (kind, record[1]))
            else:
                raise ValueError("unknown record %r" % (record,))
        handle.write("E\n")


def _hex(text, digits, exact=True):
    if (len(text) != digits if exact else len(text) > digits) or not re.fullmatch(r"[0-9a-fA-F]+", text):
        raise ParseError("expected %s%d hex digits, got %r" % ("" if exact else "up to ", digits, text))
    return int(text, 16)


def read_stimulus(path):
    records = []
    ended = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if ended:
                    raise ParseError("record after E")
                if fields[0] == "W" and len(fields) == 3:
                    records.append(("W", _hex(fields[1], 3, False), _hex(fields[2], 8, False)))
                elif fields[0] == "B" and len(fields) == 6:
                    records.append(("B", _hex(fields[1], 16), _hex(fields[2], 3), _hex(fields[3], 2),
                                    _hex(fields[4], 1), _hex(fields[5], 1)))
                elif fields[0] in ("G", "Y") and len(fields) == 2 and fields[1].isdigit():
                    records.append((fields[0], int(fields[1])))
                elif fields[0] == "E" and len(fields) == 1:
                    ended = True
                else:
                    raise ParseError("unknown record")
            except ParseError as error:
                raise ParseError("%s:%d: %s: %r" % (path, number, error, line.strip())) from None
    if not ended:
        raise ParseError("%s: no E record" % path)
    return records


def read_dump(path):
    """Output beats and sector reports of a replay run, as the bench writes them."""
    beats = []
    infos = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "O" and len(fields) == 5:
                    beats.append((_hex(fields[1], 16), _hex(fields[2], 3), _hex(fields[3], 2), _hex(fields[4], 1)))
                elif fields[0] == "I" and len(fields) == 3:
                    infos.append((_hex(fields[1], 8), _hex(fields[2], 4)))
                else:
                    raise ParseError("unknown line")
            except ParseError as error:
                raise ParseError("%s:%d: %s: %r" % (path, number, error, line.strip())) from None
    return beats, infos


def write_dump(path, beats, infos):
    """The dump the bench would write: sector reports after each TLAST beat."""
    with open(path, "w") as handle:
        sector = 0
        for data, user, keep, last in beats:
            handle.write("O %016x %03x %02x %x\n" % (data, user, keep, last))
            if last:
                handle.write("I %08x %04x\n" % infos[sector])
                sector += 1
