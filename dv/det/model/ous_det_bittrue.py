#!/usr/bin/env python3
"""Bit-true model of the soft detector, from input beats and APB writes to output beats."""

import argparse
import sys

import numpy as np

import ous_det_common as dc

# Sectors detected together; bounds the memory of the window arrays
BATCH = 64


def round_shift(x, k):
    return x if k == 0 else (x + (1 << (k - 1))) >> k


def ssat(x, n):
    limit = (1 << (n - 1)) - 1
    return np.clip(x, -limit, limit)


def usat(x, n):
    return np.clip(x, 0, (1 << n) - 1)


def tables(profile):
    """Integer arrays of a profile: taps (8, 3), lam (8), mean (32)."""
    return (np.array(profile["taps"], dtype=np.int64), np.array(profile["lam"], dtype=np.int64),
            np.array(profile["mean"], dtype=np.int64))


def requantize(z, w):
    """Stream samples on a sample path of Z_W bits, kept on the 8-bit scale."""
    drop = dc.Z_W - w["Z_W"]
    if drop <= 0:
        return z
    return ssat(round_shift(z, drop), w["Z_W"]) << drop


def branch_metrics(z, lengths, profile, w=None):
    """BM (sectors, bauds, 32) for samples z (sectors, bauds), zero outside each sector.

    Bauds 0 and 1 and every baud at or past a sector's length get metrics 0.
    """
    w = w or dc.widths()
    if w["F_W"] < w["Z_W"] + w["TAP_W"] + 2:
        raise ValueError("F_W of %d bits cannot hold the whitened sample exactly" % w["F_W"])
    taps, lam, mean = tables(profile)
    z = requantize(np.asarray(z, dtype=np.int64), w)
    count, size = z.shape
    previous = np.zeros_like(z)
    previous[:, 1:] = z[:, :-1]
    before = np.zeros_like(z)
    before[:, 2:] = z[:, :-2]
    whitened = z[:, :, None] * taps[:, 0] + previous[:, :, None] * taps[:, 1] + before[:, :, None] * taps[:, 2]
    classes = np.arange(dc.BRANCHES) >> 2
    error = ssat(round_shift(whitened[:, :, classes] - mean, profile["shift_e"]), w["E_W"])
    metric = usat(error * error + lam[classes], w["BM_W"])
    bauds = np.arange(size)
    live = (bauds[None, :] >= 2) & (bauds[None, :] < np.asarray(lengths)[:, None])
    return np.where(live[:, :, None], metric, 0)


def _signed(x, width):
    half = 1 << (width - 1)
    return ((x + half) & ((1 << width) - 1)) - half


def _pick(first, second, modulo):
    if modulo is None:
        return np.minimum(first, second)
    take = _signed(first - second, modulo) <= 0
    return np.where(take, first, second)


def _forward(alpha, metrics, modulo):
    candidates = alpha[..., np.arange(dc.BRANCHES) & 15] + metrics
    result = _pick(candidates[..., 0::2], candidates[..., 1::2], modulo)
    return result if modulo is None else result & ((1 << modulo) - 1)


def _backward(beta, metrics, modulo):
    candidates = metrics + beta[..., np.arange(dc.BRANCHES) >> 1]
    result = _pick(candidates[..., :16], candidates[..., 16:], modulo)
    return result if modulo is None else result & ((1 << modulo) - 1)


def raw_llrs(metrics, modulo=None):
    """Windowed max-log-MAP raw LLRs L_k (sectors, bauds) from BM (sectors, bauds, 32).

    Metrics past a sector's end must be 0. With modulo set to a width, state
    metrics are held modulo 2^width and compared by the sign of their
    difference, and the LLR is formed from metrics relative to state 0.
    """
    count, size, _ = metrics.shape
    windows = max(1, -(-size // dc.WIN))
    span = dc.WIN + dc.WARM
    padded = np.zeros((count, dc.WARM + windows * dc.WIN + dc.WARM, dc.BRANCHES), dtype=np.int64)
    padded[:, dc.WARM:dc.WARM + size] = metrics
    starts = np.arange(windows) * dc.WIN

    # Forward, from s - D with all-equal metrics
    alpha = np.zeros((count, windows, dc.STATES), dtype=np.int64)
    alphas = np.zeros((count, windows, dc.WIN, dc.STATES), dtype=np.int64)
    for t in range(span):
        if t >= dc.WARM:
            alphas[:, :, t - dc.WARM] = alpha
        if t < span - 1:
            alpha = _forward(alpha, padded[:, starts + t], modulo)

    # Backward, from s + W + D with all-equal metrics
    beta = np.zeros((count, windows, dc.STATES), dtype=np.int64)
    betas = np.zeros((count, windows, dc.WIN, dc.STATES), dtype=np.int64)
    for t in range(span + dc.WARM - 1, dc.WARM, -1):
        if t < dc.WARM + dc.WIN:
            betas[:, :, t - dc.WARM] = beta
        beta = _backward(beta, padded[:, starts + t], modulo)
    betas[:, :, 0] = beta

    # Per baud, pairs of branch sums
    index = starts[:, None] + dc.WARM + np.arange(dc.WIN)[None, :]
    local = padded[:, index]
    if modulo is not None:
        alphas = _signed(alphas - alphas[..., :1], modulo)
        betas = _signed(betas - betas[..., :1], modulo)
    total = alphas[..., np.arange(dc.BRANCHES) & 15] + local + betas[..., np.arange(dc.BRANCHES) >> 1]
    raw = total[..., :16].min(axis=-1) - total[..., 16:].min(axis=-1)
    return raw.reshape(count, windows * dc.WIN)[:, :size]


def deliver(raw, shift_llr, w=None):
    """Delivered LLR, hard decision and saturation flag of each raw LLR."""
    w = w or dc.widths()
    limit = (1 << (w["LLR_W"] - 1)) - 1
    magnitude = np.abs(raw) >> shift_llr
    llr = np.sign(raw) * np.minimum(magnitude, limit)
    return llr, (raw > 0).astype(np.int64), magnitude > limit


def detect(z, lengths, profile, w=None, modulo=None):
    """LLR, hard decision and saturation of sectors sharing one valid profile."""
    w = w or dc.widths()
    lengths = np.asarray(lengths)
    raw = raw_llrs(branch_metrics(z, lengths, profile, w), modulo)
    return deliver(raw, profile["shift_llr"], w)


def detect_many(samples, profiles, w=None, modulo=None):
    """Per sector (llr, bits, saturated), for lists of sample arrays and
    profiles (None for an invalid profile)."""
    w = w or dc.widths()
    results = [None] * len(samples)
    groups = {}
    for index, (z, profile) in enumerate(zip(samples, profiles)):
        n = len(z)
        if profile is None or n == 0:
            zeros = np.zeros(n, dtype=np.int64)
            results[index] = (zeros, zeros, np.zeros(n, dtype=bool))
            continue
        key = repr(sorted(profile.items()))
        groups.setdefault(key, (profile, []))[1].append(index)
    for profile, members in groups.values():
        members = sorted(members, key=lambda i: len(samples[i]))
        for first in range(0, len(members), BATCH):
            chunk = members[first:first + BATCH]
            lengths = [len(samples[i]) for i in chunk]
            size = max(lengths) + (max(lengths) & 1)
            z = np.zeros((len(chunk), size), dtype=np.int64)
            for row, i in enumerate(chunk):
                z[row, :lengths[row]] = samples[i]
            llr, bits, sat = detect(z, lengths, profile, w, modulo)
            for row, i in enumerate(chunk):
                n = lengths[row]
                results[i] = (llr[row, :n], bits[row, :n], sat[row, :n])
    return results


class ModelError(Exception):
    pass


class Detector:
    """The detector seen at its ports, from reset on.

    Records are taken in file order, so a sector uses the live bank of its
    profile as it stands when its first beat is taken. That is also what a
    shared set or a new copy holds, unless a commit of the profile lands
    while the first beat waits for a set, so stimulus leaves a gap before
    such a commit.
    """

    def __init__(self, w=None):
        self.w = w or dc.widths()
        self.banks = [[[None] * dc.PROF_WORDS for _ in range(2)] for _ in range(dc.PROFILES)]
        self.active = [0] * dc.PROFILES
        self.valid = [0] * dc.PROFILES
        self.first = 1
        self.frame_status = 0
        self.open = None
        self.sectors = []

    # APB
    def write(self, addr, data):
        base = dc.P["OUS_DET_PROF_BASE"]
        if addr & 3:
            return
        if addr >= base:
            offset = (addr - base) >> 2
            profile, word = divmod(offset, dc.PROF_STRIDE)
            if profile < dc.PROFILES and word < dc.PROF_WORDS:
                self.banks[profile][1 - self.active[profile]][word] = data & 0xFFFFFFFF
        elif addr == dc.P["OUS_DET_REG_PROF_COMMIT"]:
            profile = data & ((1 << dc.P["OUS_DET_PROF_W"]) - 1)
            self.active[profile] ^= 1
            self.valid[profile] = 1
        elif addr == dc.P["OUS_DET_REG_PROF_INVAL"]:
            for profile in range(dc.PROFILES):
                if data >> profile & 1:
                    self.valid[profile] = 0

    # Input stream
    def beat(self, data, user, keep, last, dest):
        if self.open is None:
            profile = dest & ((1 << dc.P["OUS_DET_TDEST_W"]) - 1)
            words = None
            if self.valid[profile]:
                words = list(self.banks[profile][self.active[profile]])
            self.open = {"prof": profile, "words": words, "first": self.first, "frame": 0, "samples": [], "beats": []}
            self.first = 0
        sector = self.open
        if not last:
            taken = dc.LANES
            if keep != (1 << dc.LANES) - 1:
                sector["frame"] = 1
        else:
            taken = 0
            while taken < dc.LANES and keep >> taken & 1:
                taken += 1
            if keep != (1 << taken) - 1:
                sector["frame"] = 1
        for lane in range(taken):
            sector["samples"].append(dc.signed(data >> (8 * lane), 8))
        sector["beats"].append(taken)
        if last:
            sector["in_bad"] = user >> dc.BAD_BIT & 1
            self.sectors.append(sector)
            self.open = None

    def run(self, records):
        for record in records:
            if record[0] == "W":
                self.write(record[1], record[2])
            elif record[0] == "B":
                self.beat(*record[1:])
        if self.open is not None:
            raise ModelError("stimulus ends inside a sector")
        return self.output()

    def output(self):
        """Output beats (data, user, keep, last) and (SECTOR_INFO, SAT_COUNT) per sector."""
        samples = [np.array(s["samples"], dtype=np.int64) for s in self.sectors]
        profiles = []
        for s in self.sectors:
            if s["words"] is None:
                profiles.append(None)
                continue
            if any(word is None for word in s["words"]):
                raise ModelError("a sector on profile %d uses a word that was never written" % s["prof"])
            profiles.append(dc.unpack_profile(s["words"], self.w))
        results = detect_many(samples, profiles, self.w)
        beats = []
        infos = []
        p = dc.P
        for s, (llr, bits, sat) in zip(self.sectors, results):
            zero = int(s["words"] is None)
            bad = s["in_bad"] | s["frame"] | zero | s["first"]
            position = 0
            for index, taken in enumerate(s["beats"]):
                data = 0
                user = 0
                for lane in range(taken):
                    data |= dc.field(llr[position + lane], 8) << (8 * lane)
                    user |= int(bits[position + lane]) << lane
                position += taken
                last = int(index == len(s["beats"]) - 1)
                if last:
                    user |= bad << dc.BAD_BIT
                beats.append((data, user, (1 << taken) - 1, last))
            count = len(llr)
            info = (dc.field(count, dc.COUNT_W) << p["OUS_DET_SI_COUNT_LSB"] | bad << p["OUS_DET_SI_BAD"]
                    | zero << p["OUS_DET_SI_PROF_ERR"] | s["frame"] << p["OUS_DET_SI_FRAME_ERR"]
                    | s["first"] << p["OUS_DET_SI_FIRST"] | s["prof"] << p["OUS_DET_SI_PROF_LSB"]
                    | s["in_bad"] << p["OUS_DET_SI_IN_BAD"])
            infos.append((info, min(int(sat.sum()), (1 << dc.SAT_CNT_W) - 1)))
        return beats, infos


def expected(stimulus_path):
    return Detector().run(dc.read_stimulus(stimulus_path))


def compare(expected_out, dump_out, limit=10):
    """Mismatch lines between the model's output and a dump's, empty when equal."""
    lines = []
    beats, infos = expected_out
    got_beats, got_infos = dump_out
    if len(got_beats) != len(beats):
        lines.append("%d output beats, expected %d" % (len(got_beats), len(beats)))
    for index, (want, got) in enumerate(zip(beats, got_beats)):
        if want != got:
            lines.append("beat %d: got O %016x %03x %02x %x, expected O %016x %03x %02x %x" % ((index,) + got + want))
    if len(got_infos) != len(infos):
        lines.append("%d sector reports, expected %d" % (len(got_infos), len(infos)))
    for index, (want, got) in enumerate(zip(infos, got_infos)):
        if want != got:
            lines.append("sector %d: got I %08x %04x, expected I %08x %04x" % ((index,) + got + want))
    if len(lines) > limit:
        lines = lines[:limit] + ["... %d more" % (len(lines) - limit)]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stimulus")
    parser.add_argument("--out", help="write the expected dump here")
    parser.add_argument("--check", help="compare this bench dump with the model")
    args = parser.parse_args()
    result = expected(args.stimulus)
    if args.out:
        dc.write_dump(args.out, *result)
    if args.check:
        mismatches = compare(result, dc.read_dump(args.check))
        for line in mismatches:
            print(line)
        print("%d sectors, %d output beats: %s" % (len(result[1]), len(result[0]), "mismatch" if mismatches else "match"))
        return 1 if mismatches else 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
