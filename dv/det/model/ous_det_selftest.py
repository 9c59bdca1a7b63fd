#!/usr/bin/env python3
"""Directed checks of the detector models against independent scalar code."""

import itertools
import math
import os
import sys
import tempfile

import numpy as np

import ous_det_bittrue as bt
import ous_det_channel as ch
import ous_det_common as dc
import ous_det_float as fl
import ous_det_train as tr

W = dc.widths()
BM_MAX = (1 << W["BM_W"]) - 1
LLR_MAX = (1 << (W["LLR_W"] - 1)) - 1


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL %s %s" % (name, detail))


# Scalar reference, written from the datapath rules one baud and one branch at a time

def scalar_metrics(z, profile):
    n = len(z)
    metrics = []
    for k in range(n):
        row = []
        for b in range(32):
            if k < 2:
                row.append(0)
                continue
            c = b >> 2
            w0, w1, w2 = profile["taps"][c]
            f = w0 * int(z[k]) + w1 * int(z[k - 1]) + w2 * int(z[k - 2])
            x = f - profile["mean"][b]
            shift = profile["shift_e"]
            if shift:
                x = (x + (1 << (shift - 1))) >> shift
            limit = (1 << (W["E_W"] - 1)) - 1
            e = max(-limit, min(limit, x))
            row.append(min(e * e + profile["lam"][c], BM_MAX))
        metrics.append(row)
    return metrics


def scalar_window_llrs(metrics):
    """Raw LLRs by the window rules, with explicit warm-up start points."""
    n = len(metrics)
    padded = n + (n & 1)
    bm = [list(row) for row in metrics] + [[0] * 32] * (padded - n)
    out = [None] * n
    for s in range(0, n, dc.WIN):
        length = min(dc.WIN, n - s)
        length_p = length + (1 if s + length == n and n & 1 else 0)
        eb = min(padded, s + dc.WIN + dc.WARM)
        fs = max(0, s - dc.WARM)
        alpha = {fs: [0] * 16}
        for k in range(fs, s + length_p):
            alpha[k + 1] = [min(alpha[k][b & 15] + bm[k][b] for b in range(32) if b >> 1 == t) for t in range(16)]
        beta = {eb: [0] * 16}
        for k in range(eb - 1, s, -1):
            beta[k] = [min(bm[k][b] + beta[k + 1][b >> 1] for b in range(32) if b & 15 == t) for t in range(16)]
        for k in range(s, s + length):
            totals = [alpha[k][b & 15] + bm[k][b] + beta[k + 1][b >> 1] for b in range(32)]
            out[k] = min(totals[:16]) - min(totals[16:])
    return out


def brute_force_llrs(metrics):
    """Min over every path of four start bits and n data bits."""
    n = len(metrics)
    best = [[math.inf, math.inf] for _ in range(n)]
    for path in itertools.product((0, 1), repeat=n + 4):
        cost = 0
        for k in range(n):
            b = 16 * path[k + 4] + 8 * path[k + 3] + 4 * path[k + 2] + 2 * path[k + 1] + path[k]
            cost += metrics[k][b]
        for k in range(n):
            bit = path[k + 4]
            if cost < best[k][bit]:
                best[k][bit] = cost
    return [zero - one for zero, one in best]


def random_profile(rng):
    return {
        "taps": [tuple(int(v) for v in rng.integers(-128, 128, 3)) for _ in range(8)],
        "lam": [int(v) for v in rng.integers(0, 256, 8)],
        "mean": [int(v) for v in rng.integers(-20000, 20000, 32)],
        "shift_e": int(rng.integers(0, 16)),
        "shift_llr": int(rng.integers(0, 8)),
    }


def gentle_profile(rng):
    """Metrics that mostly stay below saturation, so the trellis decides something."""
    taps = [(int(rng.integers(40, 70)), int(rng.integers(-20, 20)), int(rng.integers(-20, 20))) for _ in range(8)]
    return {"taps": taps, "lam": [int(v) for v in rng.integers(0, 12, 8)],
            "mean": [int(v) for v in rng.integers(-3000, 3000, 32)], "shift_e": 6, "shift_llr": 2}


def check_metrics(checks, rng):
    for trial in range(6):
        profile = random_profile(rng) if trial % 2 else gentle_profile(rng)
        n = int(rng.integers(3, 40))
        z = rng.integers(-128, 128, n)
        want = np.array(scalar_metrics(z, profile))
        got = bt.branch_metrics(z[None, :], [n], profile)[0]
        checks.check("branch metrics, trial %d" % trial, np.array_equal(got, want))


def check_brute_force(checks, rng):
    for trial in range(8):
        n = int(rng.integers(2, 11))
        if trial < 4:
            metrics = rng.integers(0, BM_MAX + 1, (n, 32))
            metrics[:2] = 0
        else:
            profile = gentle_profile(rng)
            metrics = np.array(scalar_metrics(rng.integers(-60, 60, n), profile))
        want = brute_force_llrs(metrics.tolist())
        got = bt.raw_llrs(metrics[None].astype(np.int64))[0]
        checks.check("bit-true against every path, %d bauds" % n, list(got) == want, "%s %s" % (list(got), want))
        got_float = fl.raw_llrs(metrics[None].astype(float))[0]
        checks.check("float against every path, %d bauds" % n, np.allclose(got_float, want))


def check_windows(checks, rng):
    for n in (129, 160, 161, 257, 288, 301, 302, 415):
        metrics = rng.integers(0, BM_MAX + 1, (n, 32))
        want = scalar_window_llrs(metrics.tolist())
        got = bt.raw_llrs(metrics[None].astype(np.int64))[0]
        checks.check("windows of a %d-baud sector" % n, list(got) == want)
        modulo = bt.raw_llrs(metrics[None].astype(np.int64), modulo=W["SM_W"])[0]
        checks.check("modulo state metrics, %d bauds" % n, np.array_equal(modulo, got))

    # Extreme metrics, where the modulo spread bound is tight
    metrics = rng.choice([0, BM_MAX], (600, 32))
    plain = bt.raw_llrs(metrics[None].astype(np.int64))[0]
    modulo = bt.raw_llrs(metrics[None].astype(np.int64), modulo=W["SM_W"])[0]
    checks.check("modulo state metrics at 0 and BM_MAX", np.array_equal(plain, modulo))

    # A chain that only keeps a_k = a_(k-1) cheap carries the preference of
    # one baud along the whole sector, so a window sees that baud exactly
    # when its recursions reach it
    n = 600
    bits = fl.pattern_bits()
    chain = np.where(bits[:, 0] == bits[:, 1], 0, BM_MAX)
    for j, edge, inside in ((1, 128 + dc.WIN + dc.WARM, False), (1, 128 + dc.WIN + dc.WARM - 1, True),
                            (2, 256 - dc.WARM - 1, False), (2, 256 - dc.WARM, True)):
        metrics = np.tile(chain, (n, 1))
        metrics[:2] = 0
        metrics[edge] = chain + np.where(bits[:, 0] == 1, 0, 10)
        got = bt.raw_llrs(metrics[None].astype(np.int64))[0]
        window = got[128 * j:128 * j + 128]
        want = 10 if inside else 0
        checks.check("baud %d %s window %d" % (edge, "inside" if inside else "outside", j), np.all(window == want),
                     str(window[:8]))
        full = fl.raw_llrs(metrics[None].astype(float))[0]
        checks.check("whole-sector recursion sees baud %d" % edge, np.all(full[2:] == 10))

    # Odd sector: the pad baud has metrics 0 and its LLR is not delivered
    n = 301
    profile = gentle_profile(rng)
    z = rng.integers(-60, 60, n)
    metrics = np.array(scalar_metrics(z, profile))
    want = scalar_window_llrs(metrics.tolist())
    llr, bits, _ = bt.detect(z[None], [n], profile)
    checks.check("odd sector delivers %d LLRs" % n, llr.shape[1] == n)
    expect = [int(np.sign(v)) * min(abs(v) >> profile["shift_llr"], LLR_MAX) for v in want]
    checks.check("odd sector LLRs", list(llr[0]) == expect)
    checks.check("odd sector decisions", list(bits[0]) == [int(v > 0) for v in want])


def check_delivery(checks):
    raw = np.array([-3000, -2295, -129, -128, -8, -7, -1, 0, 1, 7, 8, 128, 129, 2295, 3000])
    for shift in range(8):
        llr, bits, sat = bt.deliver(raw, shift)
        want = [int(np.sign(v)) * min(abs(int(v)) >> shift, LLR_MAX) for v in raw]
        checks.check("delivered LLR, shift %d" % shift, list(llr) == want and llr.min() >= -LLR_MAX)
        checks.check("saturation, shift %d" % shift, list(sat) == [(abs(int(v)) >> shift) > LLR_MAX for v in raw])
        checks.check("hard decision, shift %d" % shift, list(bits) == [int(v > 0) for v in raw])


def beat_of(samples, keep, last, dest=0, bad=0):
    data = 0
    for lane, value in enumerate(samples):
        data |= (int(value) & 0xFF) << (8 * lane)
    return ("B", data, bad << dc.BAD_BIT, keep, last, dest)


def lanes(data):
    return [dc.signed(data >> (8 * i), 8) for i in range(8)]


def check_framing(checks, rng):
    profile = gentle_profile(rng)
    words = dc.pack_profile(profile)
    checks.check("profile words round trip", dc.unpack_profile(words) == profile)
    records = [("W", a, d) for a, d in dc.profile_writes(3, words)]

    def sector(beats_keep, dest=3, bad=0):
        out = []
        values = []
        for index, keep in enumerate(beats_keep):
            samples = rng.integers(-60, 60, 8)
            last = int(index == len(beats_keep) - 1)
            out.append(beat_of(samples, keep, last, dest, bad))
            values.append(samples)
        return out, values

    shapes = [
        ("first after reset", [0xFF, 0x07], 0, 3),
        ("empty", [0x00], 0, 3),
        ("one baud", [0x01], 0, 3),
        ("odd, 21 bauds", [0xFF, 0xFF, 0x1F], 0, 3),
        ("multiple of 8 closed by TKEEP 0", [0xFF, 0xFF, 0x00], 0, 3),
        ("hole in the last TKEEP", [0xFF, 0xFF, 0x0B], 0, 3),
        ("partial beat before TLAST", [0xFF, 0x0F, 0xFF, 0x03], 0, 3),
        ("input bad", [0xFF, 0x7F], 1, 3),
        ("invalid profile", [0xFF, 0xFF, 0x3F], 0, 5),
        ("two windows and odd", [0xFF] * 20 + [0x7F], 0, 3),
    ]
    sent = []
    for name, keeps, bad, dest in shapes:
        beats, values = sector(keeps, dest, bad)
        records += beats
        sent.append((name, keeps, bad, dest, values))
    out_beats, infos = bt.Detector().run(records)
    checks.check("one output beat per input beat", len(out_beats) == sum(len(s[1]) for s in sent))
    checks.check("one report per sector", len(infos) == len(sent))
    position = 0
    for index, (name, keeps, bad, dest, values) in enumerate(sent):
        mine = out_beats[position:position + len(keeps)]
        position += len(keeps)
        taken = []
        frame = 0
        for beat_index, keep in enumerate(keeps):
            if beat_index < len(keeps) - 1:
                taken.append(8)
                frame |= keep != 0xFF
            else:
                r = 0
                while r < 8 and keep >> r & 1:
                    r += 1
                taken.append(r)
                frame |= keep != (1 << r) - 1
        z = np.concatenate([v[:t] for v, t in zip(values, taken)]).astype(np.int64)
        zero = int(dest != 3)
        first = int(index == 0)
        delivered_bad = bad | frame | zero | first
        if zero or len(z) == 0:
            llr = np.zeros(len(z), dtype=np.int64)
            bits = llr
            sat = 0
        else:
            raw = scalar_window_llrs(scalar_metrics(z, profile))
            llr = np.array([int(np.sign(v)) * min(abs(v) >> profile["shift_llr"], LLR_MAX) for v in raw])
            bits = np.array([int(v > 0) for v in raw])
            sat = sum((abs(v) >> profile["shift_llr"]) > LLR_MAX for v in raw)
        ok = True
        at = 0
        for beat_index, ((data, user, keep, last), t) in enumerate(zip(mine, taken)):
            ok &= keep == (1 << t) - 1
            ok &= last == int(beat_index == len(keeps) - 1)
            ok &= lanes(data)[:t] == list(llr[at:at + t]) and all(v == 0 for v in lanes(data)[t:])
            ok &= [user >> i & 1 for i in range(t)] == list(bits[at:at + t]) and (user & 0xFF) >> t == 0
            ok &= (user >> dc.BAD_BIT) == (delivered_bad if last else 0)
            at += t
        checks.check("framing and LLRs: %s" % name, ok)
        info = (len(z) | delivered_bad << 16 | zero << 17 | frame << 18 | first << 19 | dest << 20 | bad << 24)
        checks.check("SECTOR_INFO and SAT_COUNT: %s" % name, infos[index] == (info, sat),
                     "%08x %d against %08x %d" % (infos[index] + (info, sat)))


def check_profiles(checks, rng):
    old = gentle_profile(rng)
    new = gentle_profile(rng)
    samples = rng.integers(-60, 60, 8)

    def run(records):
        return bt.Detector().run(records)

    def sector(dest):
        return [beat_of(samples, 0xFF, 1, dest)]

    commit = dc.P["OUS_DET_REG_PROF_COMMIT"]
    inval = dc.P["OUS_DET_REG_PROF_INVAL"]
    write_old = [("W", a, d) for a, d in dc.profile_writes(2, dc.pack_profile(old))]
    write_new = [("W", a, d) for a, d in dc.profile_writes(2, dc.pack_profile(new))[:-1]]
    with_old = bt.detect(samples[None], [8], old)[0][0]
    with_new = bt.detect(samples[None], [8], new)[0][0]
    checks.check("two test profiles differ", not np.array_equal(with_old, with_new))

    beats, infos = run(sector(2) + write_old + sector(2) + write_new + sector(2) + [("W", commit, 2)] + sector(2))
    got = [np.array(lanes(b[0])) for b in beats]
    checks.check("profile invalid after reset", infos[0][0] >> 17 & 1 == 1 and not got[0].any())
    checks.check("commit makes a profile live", np.array_equal(got[1], with_old) and infos[1][0] >> 17 & 1 == 0)
    checks.check("shadow writes wait for the commit", np.array_equal(got[2], with_old))
    checks.check("second commit switches whole", np.array_equal(got[3], with_new))

    # After a commit the shadow holds the old words: rewriting only the
    # shift word and committing gives the old tables with the new shift
    mixed = dict(old, shift_llr=(old["shift_llr"] + 1) % 8)
    shift_word = dc.pack_profile(mixed)[dc.WORD_SHIFT]
    base = dc.P["OUS_DET_PROF_BASE"] + 4 * dc.PROF_STRIDE * 2 + 4 * dc.WORD_SHIFT
    beats, _ = run(write_old + write_new + [("W", commit, 2), ("W", base, shift_word), ("W", commit, 2)] + sector(2))
    checks.check("shadow keeps the old bank after a commit",
                 np.array_equal(np.array(lanes(beats[0][0])), bt.detect(samples[None], [8], mixed)[0][0]))

    beats, infos = run(write_old + sector(2) + [("W", inval, 1 << 2)] + sector(2) + write_new + [("W", commit, 2)] + sector(2))
    checks.check("PROF_INVAL makes later sectors invalid", infos[1][0] >> 17 & 1 == 1 and infos[2][0] >> 17 & 1 == 0)

    raised = False
    try:
        run([("W", commit, 4)] + sector(4))
    except bt.ModelError:
        raised = True
    checks.check("a profile with unwritten words is refused", raised)

    unmapped = dc.P["OUS_DET_PROF_BASE"] + 4 * dc.PROF_STRIDE * 2 + 4 * dc.PROF_WORDS
    beats, _ = run(write_old + [("W", unmapped, 0xFFFFFFFF)] + sector(2))
    checks.check("unmapped profile word has no effect", np.array_equal(np.array(lanes(beats[0][0])), with_old))


def check_files(checks, rng):
    profile = gentle_profile(rng)
    records = [("W", a, d) for a, d in dc.profile_writes(1, dc.pack_profile(profile))]
    records += [("Y", 40), beat_of(rng.integers(-60, 60, 8), 0xFF, 0, 1), ("G", 7), beat_of(rng.integers(-60, 60, 8), 0x3F, 1, 1)]
    with tempfile.TemporaryDirectory() as folder:
        stim = os.path.join(folder, "stim.txt")
        dump = os.path.join(folder, "dump.txt")
        dc.write_stimulus(stim, records)
        checks.check("stimulus file round trip", dc.read_stimulus(stim) == records)
        result = bt.expected(stim)
        dc.write_dump(dump, *result)
        checks.check("dump of the model matches the model", bt.compare(result, dc.read_dump(dump)) == [])
        beats, infos = dc.read_dump(dump)
        beats[1] = (beats[1][0] ^ 1,) + beats[1][1:]
        checks.check("a flipped LLR bit is found", len(bt.compare(result, (beats, infos))) == 1)
        checks.check("a missing report is found", bt.compare(result, (beats, [])) != [])
        with open(dump, "a") as handle:
            handle.write("X 1\n")
        failed = False
        try:
            dc.read_dump(dump)
        except dc.ParseError:
            failed = True
        checks.check("an unknown dump line is an error", failed)


def check_training(checks, rng):
    """Class-dependent AR(2) noise with a known predictor and variances."""
    predictor = (0.5, -0.2)
    sigma = np.array([1.0, 1.5, 2.0, 1.2, 1.2, 2.0, 1.5, 1.0]) * 3.0
    count, n = 40, 4096
    bits = rng.integers(0, 2, (count, n))
    levels = 2.0 * bits - 1.0
    clean = 30 * levels
    clean[:, 1:] -= 10 * levels[:, :-1]
    clean[:, 2:] -= 20 * levels[:, :-2]
    classes = np.zeros((count, n), dtype=np.int64)
    classes[:, 2:] = 4 * bits[:, 2:] + 2 * bits[:, 1:-1] + bits[:, :-2]
    noise = np.zeros((count, n))
    innovation = rng.standard_normal((count, n)) * sigma[classes]
    for k in range(n):
        noise[:, k] = innovation[:, k]
        if k >= 2:
            noise[:, k] += predictor[0] * noise[:, k - 1] + predictor[1] * noise[:, k - 2]
    tables = tr.train(bits, clean + noise)
    taps = tables["taps"] * np.sqrt(tables["variance"])[:, None]
    checks.check("trained predictor", np.allclose(taps[:, 1:], [-predictor[0], -predictor[1]], atol=0.03),
                 str(taps[:, 1:]))
    checks.check("trained prediction error variance", np.allclose(np.sqrt(tables["variance"]), sigma, rtol=0.03),
                 str(np.sqrt(tables["variance"])))
    profile = tr.quantize(tables)
    limit = (1 << (W["TAP_W"] - 1)) - 1
    largest = max(abs(v) for row in profile["taps"] for v in row)
    checks.check("quantized taps use the tap range", limit // 2 < largest <= limit, str(largest))
    checks.check("lambda is 0 for the quietest class", min(profile["lam"]) == 0)


def check_channel(checks, rng):
    """The jitter's noise power against the first-order figure of the SNR definition."""
    for pw50_t in (1.6, 2.6):
        snr = 20.0
        white, jitter = ch.noise_mix(pw50_t, snr)
        total = ch.PEAK * ch.PEAK / 10.0 ** (snr / 10.0)
        checks.check("noise mix adds up at PW50/T %.1f" % pw50_t, abs(white / total - (1.0 - ch.JITTER_SHARE)) < 1e-9)
        small = 0.03
        bits = rng.integers(0, 2, 40000)
        samples = 2 * len(bits)
        moved = ch.head_signal(bits, 2, 0.3, 2 * pw50_t, small, np.random.default_rng(5), samples)
        still = ch.head_signal(bits, 2, 0.3, 2 * pw50_t, 0.0, np.random.default_rng(5), samples)
        power = np.mean((moved - still)[1000:-1000] ** 2)
        expect = small * small * math.pi / (4.0 * pw50_t)
        checks.check("jitter noise power at PW50/T %.1f" % pw50_t, abs(power / expect - 1.0) < 0.05,
                     "%.3e against %.3e" % (power, expect))
        zone = ch.Zone(pw50_t)
        clean_bits, clean = ch.sectors(zone, 99.0, 2, 2000, 9, share=0.0, preamble=32)
        checks.check("preamble in the first bauds", np.array_equal(clean_bits[0, :32], (np.arange(32) % 4) < 2))
        levels = fl.target_levels(zone.target, ch.STREAM_SCALE)
        branch = tr.branches_of(clean_bits)
        residual = clean[:, 4:] - levels[branch]
        checks.check("noiseless stream follows the target at PW50/T %.1f" % pw50_t,
                     abs(residual.mean()) < 1.0 and np.abs(residual).max() < 0.6 * np.abs(levels).max(),
                     "mean %.2f max %.2f" % (residual.mean(), np.abs(residual).max()))


def main():
    rng = np.random.default_rng(20)
    checks = Checks()
    check_metrics(checks, rng)
    check_brute_force(checks, rng)
    check_windows(checks, rng)
    check_delivery(checks)
    check_framing(checks, rng)
    check_profiles(checks, rng)
    check_files(checks, rng)
    check_training(checks, rng)
    check_channel(checks, rng)
    print("%d passed, %d failed" % (checks.passed, checks.failed))
    return 0 if checks.failed == 0 and checks.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
