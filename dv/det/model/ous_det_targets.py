#!/usr/bin/env python3
"""Detector BER and word-length studies, and the bench's replay files."""

import argparse
import json
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_det_bittrue as bt
import ous_det_channel as ch
import ous_det_common as dc
import ous_det_float as fl
import ous_det_train as tr

BAUDS = 4096
PREAMBLE = ch.PREAMBLE_BITS
TRAIN_SECTORS = 100
CHUNK = 100
BER_POINT = 1e-4
BITTRUE_MARGIN_DB = 0.2
PW50_SET = (1.6, 2.0, 2.6)

# Coarse scan that places the full runs around each crossing
SCAN_SECTORS = 100
SCAN_START = 18.0
SCAN_STOP = 32.0
SCAN_STEP = 2.0

# Word-length study: each width in turn, the others at their include values
STUDY = (
    ("Z_W", (7, 6, 5)),
    ("TAP_W", (7, 6, 5)),
    ("MEAN_W", (14, 13, 12)),
    ("LAMBDA_W", (6, 4, 2)),
    ("E_W", (5, 4)),
    ("BM_W", (10, 9, 7, 6)),
    ("SM_W", (11, 10, 9)),
    ("LLR_W", (7, 6, 5)),
    ("METRIC_SIGMA", (4, 5, 8)),
)


def seed_of(seed, pw50, snr, role):
    return [seed, int(round(pw50 * 100)), int(round(snr * 100)), role]


def trained(zone, snr, seed):
    bits, z = ch.sectors(zone, snr, TRAIN_SECTORS, BAUDS, seed_of(seed, zone.pw50_t, snr, 1), preamble=PREAMBLE)
    return tr.train(bits, z)


def run_point(arguments):
    """Errors of each detector at one PW50 and SNR over `count` sectors."""
    pw50, snr, count, seed, variants = arguments
    zone = ch.Zone(pw50)
    tables = trained(zone, snr, seed)
    levels = tr.one_class_levels(zone, ch.STREAM_SCALE)
    profiles = {}
    for name, over in variants.items():
        over = dict(over)
        sigma = over.pop("METRIC_SIGMA", None)
        profiles[name] = tr.quantize(tables, dc.widths(**over), sigma)
    errors = {"float": 0, "one_class": 0}
    saturated = {}
    for name in variants:
        errors[name] = 0
        saturated[name] = 0
    bits, z = ch.sectors(zone, snr, count, PREAMBLE + BAUDS, seed_of(seed, pw50, snr, 2), preamble=PREAMBLE)
    lengths = [PREAMBLE + BAUDS] * CHUNK
    for first in range(0, count, CHUNK):
        block = slice(first, min(first + CHUNK, count))
        truth = bits[block, PREAMBLE:]
        samples = z[block]
        size = len(truth)
        metrics = fl.pdnp_metrics(samples, lengths[:size], tables["taps"], tables["mean"], tables["lam"])
        errors["float"] += int(np.sum(fl.detect(metrics)[1][:, PREAMBLE:] != truth))
        metrics = fl.euclid_metrics(samples, lengths[:size], levels)
        errors["one_class"] += int(np.sum(fl.detect(metrics)[1][:, PREAMBLE:] != truth))
        for name, over in variants.items():
            over = {key: value for key, value in over.items() if key != "METRIC_SIGMA"}
            w = dc.widths(**over)
            modulo = w["SM_W"] if "SM_W" in over else None
            _, decided, sat = bt.detect(samples, lengths[:size], profiles[name], w, modulo)
            errors[name] += int(np.sum(decided[:, PREAMBLE:] != truth))
            saturated[name] += int(sat[:, PREAMBLE:].sum())
    bit_count = count * BAUDS
    return {
        "pw50": pw50,
        "snr": snr,
        "bits": bit_count,
        "errors": errors,
        "ber": {name: value / bit_count for name, value in errors.items()},
        "saturated": {name: value / bit_count for name, value in saturated.items()},
        "profile": profiles.get("bit_true"),
    }


def crossing(points, name):
    """SNR where the BER curve of one detector falls through BER_POINT, by
    linear interpolation of log10 BER between neighbouring points."""
    points = sorted(points, key=lambda p: p["snr"])
    for low, high in zip(points, points[1:]):
        a = low["ber"][name]
        b = high["ber"][name]
        if a >= BER_POINT > b:
            # A point without errors counts as half an error
            b = max(b, 0.5 / high["bits"])
            fraction = (math.log10(a) - math.log10(BER_POINT)) / (math.log10(a) - math.log10(b))
            return low["snr"] + fraction * (high["snr"] - low["snr"])
    return None


def pool_map(function, calls, jobs):
    if jobs > 1 and len(calls) > 1:
        with ProcessPoolExecutor(jobs) as pool:
            return list(pool.map(function, calls))
    return [function(call) for call in calls]


def scan(pw50_set, seed, jobs):
    """Coarse crossings of the float PDNP and one-class detectors."""
    snrs = np.arange(SCAN_START, SCAN_STOP + 0.5, SCAN_STEP)
    calls = [(pw50, float(snr), SCAN_SECTORS, seed + 500, {}) for pw50 in pw50_set for snr in snrs]
    results = pool_map(run_point, calls, jobs)
    found = {}
    for pw50 in pw50_set:
        mine = [r for r in results if r["pw50"] == pw50]
        found[pw50] = (crossing(mine, "float"), crossing(mine, "one_class"))
        print("scan at PW50/T %.1f, %d sectors a point: %s" % (pw50, SCAN_SECTORS, " ".join(
            "%.0f:%.1e/%.1e" % (r["snr"], r["ber"]["float"], r["ber"]["one_class"]) for r in mine)))
    return found


def ber_study(args):
    pw50_set = [float(v) for v in args.pw50.split(",")]
    coarse = scan(pw50_set, args.seed, args.jobs)
    calls = []
    for pw50 in pw50_set:
        low, high = coarse[pw50]
        if low is None:
            print("error: the coarse scan at PW50/T %.1f found no float BER %.0e crossing between %.0f and %.0f dB"
                  % (pw50, BER_POINT, SCAN_START, SCAN_STOP))
            return 1
        grid = list(np.arange(math.floor(low) - 1.0, math.ceil(low) + 1.5, 1.0))
        for snr in grid:
            calls.append((pw50, float(snr), args.sectors, args.seed, {"bit_true": {}}))
        if high is not None:
            for snr in (math.floor(high), math.ceil(high)):
                if snr not in grid:
                    calls.append((pw50, float(snr), args.sectors, args.seed, {}))
    results = pool_map(run_point, calls, args.jobs)

    print("BER of %d data bits behind a %d-baud preamble, %d sectors a point, training on %d sectors, "
          "jitter %.0f %% of the noise power" % (BAUDS, PREAMBLE, args.sectors, TRAIN_SECTORS, 100 * ch.JITTER_SHARE))
    print("%-6s %-6s %-10s %-10s %-10s %-10s" % ("PW50/T", "SNR", "float", "bit-true", "one-class", "saturated"))
    for r in results:
        print("%-6.1f %-6.1f %-10.3e %-10s %-10.3e %-10s" % (
            r["pw50"], r["snr"], r["ber"]["float"],
            "%.3e" % r["ber"]["bit_true"] if "bit_true" in r["ber"] else "-", r["ber"]["one_class"],
            "%.4f" % r["saturated"]["bit_true"] if "bit_true" in r["saturated"] else "-"))
    print()
    print("%-6s %-10s %-12s %-10s %-12s %-10s %s" % ("PW50/T", "float dB", "bit-true dB", "loss dB", "one-class dB",
                                                      "gain dB", "verdict"))
    failed = 0
    summary = []
    for pw50 in pw50_set:
        mine = [r for r in results if r["pw50"] == pw50]
        with_bittrue = [r for r in mine if "bit_true" in r["ber"]]
        at = {"float": crossing(mine, "float"), "bit_true": crossing(with_bittrue, "bit_true"),
              "one_class": crossing(mine, "one_class")}
        if at["float"] is None or at["bit_true"] is None:
            print("%-6.1f no BER %.0e crossing of the float or bit-true model in the runs" % (pw50, BER_POINT))
            failed += 1
            continue
        loss = at["bit_true"] - at["float"]
        gain = None if at["one_class"] is None else at["one_class"] - at["float"]
        verdict = "pass" if loss <= BITTRUE_MARGIN_DB else "MISS"
        failed += verdict != "pass"
        print("%-6.1f %-10.2f %-12.2f %-10.2f %-12s %-10s %s" % (
            pw50, at["float"], at["bit_true"], loss,
            "%.2f" % at["one_class"] if gain is not None else "> %.0f" % SCAN_STOP,
            "%.2f" % gain if gain is not None else "> %.1f" % (SCAN_STOP - at["float"]), verdict))
        summary.append({"pw50": pw50, "crossing": at, "loss": loss, "gain": gain,
                        "profile": min(with_bittrue, key=lambda r: abs(r["snr"] - at["float"]))["profile"]})
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump({"points": results, "crossings": summary}, handle, indent=1)
    print("%d passed, %d failed" % (len(pw50_set) - failed, failed))
    return 1 if failed else 0


def wordlength_study(args):
    pw50 = float(args.pw50.split(",")[0])
    low, _ = scan([pw50], args.seed, args.jobs)[pw50]
    if low is None:
        print("error: no float crossing found at PW50/T %.1f" % pw50)
        return 1
    snrs = (math.floor(low), math.floor(low) + 1.0)
    variants = {"bit_true": {}}
    for name, values in STUDY:
        for value in values:
            over = {name: value}
            if name == "BM_W":
                over["E_W"] = value // 2 + 2
                over["SM_W"] = value + 4
            variants["%s=%d" % (name, value)] = over
    calls = [(pw50, float(snr), args.sectors, args.seed, variants) for snr in snrs]
    results = pool_map(run_point, calls, args.jobs)

    # Loss in dB from the float curve's slope between the two points
    a, b = results
    if min(a["ber"]["float"], b["ber"]["float"]) == 0:
        print("error: no float errors at one of the study points")
        return 1
    slope = (math.log10(b["ber"]["float"]) - math.log10(a["ber"]["float"])) / (b["snr"] - a["snr"])
    print("PW50/T %.1f, %d sectors of %d bits at %.1f and %.1f dB, float BER %.3e and %.3e (%.2f decades a dB)"
          % (pw50, args.sectors, BAUDS, a["snr"], b["snr"], a["ber"]["float"], b["ber"]["float"], -slope))
    print("%-16s %-10s %-10s %-10s %-10s" % ("width", "BER", "BER", "loss dB", "saturated"))
    for name in variants:
        losses = []
        for r in results:
            if r["ber"][name] > 0:
                losses.append((math.log10(r["ber"][name]) - math.log10(r["ber"]["float"])) / -slope)
        loss = "%.2f" % np.mean(losses) if losses else "n/a"
        label = "include values" if name == "bit_true" else name
        print("%-16s %-10.3e %-10.3e %-10s %-10.4f" % (label, a["ber"][name], b["ber"][name], loss, a["saturated"][name]))
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump({"points": results, "slope": slope}, handle, indent=1)
    return 0


# Replay stimulus

def sector_beats(z, dest, bad=0, tail_keep=None):
    """Input beats of one well-formed sector, or with its last TKEEP replaced."""
    beats = []
    n = len(z)
    full, rest = divmod(n, dc.LANES)
    for index in range(full):
        data = 0
        for lane in range(dc.LANES):
            data |= dc.field(z[dc.LANES * index + lane], 8) << (8 * lane)
        beats.append(["B", data, 0, (1 << dc.LANES) - 1, 0, dest])
    data = 0
    for lane in range(rest):
        data |= dc.field(z[dc.LANES * full + lane], 8) << (8 * lane)
    keep = (1 << rest) - 1 if tail_keep is None else tail_keep
    beats.append(["B", data, bad << dc.BAD_BIT, keep, 1, dest])
    return [tuple(b) for b in beats]


def replay_stimulus(args):
    """Profiles trained at each PW50, then seeded sectors with the framing corners."""
    pw50_set = [float(v) for v in args.pw50.split(",")]
    rng = np.random.default_rng(args.seed)
    snr = args.snr
    if args.summary:
        with open(args.summary) as handle:
            crossings = json.load(handle)["crossings"]
        found = [c for c in crossings if abs(c["pw50"] - pw50_set[0]) < 1e-6]
        if len(pw50_set) != 1 or not found:
            print("error: no float crossing for PW50/T %s in %s" % (args.pw50, args.summary))
            return 1
        snr = round(found[0]["crossing"]["float"], 1)
    records = []
    profiles = []
    for index, pw50 in enumerate(pw50_set):
        zone = ch.Zone(pw50)
        profile = tr.quantize(trained(zone, snr, args.seed))
        records += [("W", a, d) for a, d in dc.profile_writes(index, dc.pack_profile(profile))]
        profiles.append(zone)
    if args.backpressure < 100:
        records.append(("Y", args.backpressure))
    corners = not args.plain
    for number in range(args.sectors):
        index = number % len(pw50_set)
        zone = profiles[index]
        length = args.bauds
        if corners and number % 7 == 3:
            length = int(rng.integers(1, 400))
        _, z = ch.sectors(zone, snr, 1, length, seed_of(args.seed, zone.pw50_t, snr, 100 + number),
                          preamble=min(PREAMBLE, length))
        records += sector_beats(z[0], index, bad=int(corners and number % 11 == 5))
        if corners and number % 5 == 4:
            records.append(("G", int(rng.integers(1, 200))))
    if corners:
        records += sector_beats(np.zeros(0, dtype=np.int64), 0)
        records += sector_beats(rng.integers(-60, 60, 1), 1)
        records += sector_beats(rng.integers(-60, 60, 21), 0, tail_keep=0x0B)
        records += sector_beats(rng.integers(-60, 60, 300), 15)
        records.append(("W", dc.P["OUS_DET_REG_PROF_INVAL"], 1))
        records += sector_beats(rng.integers(-60, 60, 40), 0)
        records += sector_beats(rng.integers(-60, 60, 130), 1)
    dc.write_stimulus(args.out, records)
    result = bt.Detector().run(records)
    if args.expect:
        dc.write_dump(args.expect, *result)
    print("%d sectors, %d input beats at %.1f dB written to %s" % (len(result[1]), len(result[0]), snr, args.out))
    return 0


def replay_check(args):
    if not os.path.exists(args.dump):
        print("error: no replay dump %s" % args.dump)
        print("0 passed, 1 failed")
        return 1
    result = bt.expected(args.stimulus)
    try:
        dump = dc.read_dump(args.dump)
    except dc.ParseError as error:
        print("error: %s" % error)
        print("0 passed, 1 failed")
        return 1
    mismatches = bt.compare(result, dump)
    for line in mismatches:
        print(line)
    print("%d sectors, %d output beats against the bit-true model: %s"
          % (len(result[1]), len(result[0]), "mismatch" if mismatches else "bit-exact"))
    print("%d passed, %d failed" % (0 if mismatches else 1, 1 if mismatches else 0))
    return 1 if mismatches else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=("ber", "wordlength", "stimulus", "check"))
    parser.add_argument("--pw50", default=",".join("%.1f" % v for v in PW50_SET))
    parser.add_argument("--sectors", type=int, default=2000)
    parser.add_argument("--bauds", type=int, default=PREAMBLE + BAUDS)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--backpressure", type=int, default=100)
    parser.add_argument("--summary")
    parser.add_argument("--plain", action="store_true", help="channel sectors only, no framing corners")
    parser.add_argument("--out")
    parser.add_argument("--expect")
    parser.add_argument("--stimulus")
    parser.add_argument("--dump")
    args = parser.parse_args()
    if args.kind == "ber":
        return ber_study(args)
    if args.kind == "wordlength":
        return wordlength_study(args)
    if args.kind == "stimulus":
        return replay_stimulus(args)
    return replay_check(args)


if __name__ == "__main__":
    sys.exit(main())
