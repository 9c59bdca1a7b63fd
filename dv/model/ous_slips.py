#!/usr/bin/env python3
"""Where the cycle slips come from: the datapath against its decision-aided twin."""

import argparse
import json
import sys
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om
import ous_targets as ot

# Distance of the samples per bit from the nearest 8/n, in samples, as bin edges
DISTANCE_BINS = (0.0, 0.005, 0.02, 0.05, 0.1, 0.2, 1.0)

# Acquisition frequency error at baud 120 (ppm) and PW50/T, as bin edges
PPM_BINS = (0.0, 300.0, 1000.0, 1e9)
PW50_BINS = (1.6, 1.94, 2.27, 2.61)


def nearest_division(spb):
    """The nearest 8/n to spb for a whole n, and the distance in samples."""
    n = max(1, int(round(8.0 / spb)))
    best = min((8.0 / m for m in (n - 1, n, n + 1) if m > 0), key=lambda v: abs(spb - v))
    return best, abs(spb - best)


def genie(model, bits, idle):
    """Written level of the bit whose true instant is nearest to t."""
    ideal = model.ideal_time
    levels = 2 * np.asarray(bits, dtype=np.int64) - 1
    half = 0.5 * model.spb

    def level(t):
        if t < ideal[0] - half:
            return idle
        j = int(np.searchsorted(ideal, t))
        if j >= len(ideal) or (j > 0 and t - ideal[j - 1] < ideal[j] - t):
            j -= 1
        return int(levels[j])

    return level


def first_slip(model, run, measure):
    """First data baud whose instant lies nearest to another bit than the first data baud's did.

    The timing error is taken against the alignment of the first data
    window, which may be the one after a slip inside that window, so a slip
    is where the error's nearest whole number of bauds first changes.
    """
    start, offset, _ = measure.windows[0]
    k = np.arange(start, len(run["times"]))
    j = k - offset
    inside = (j >= 0) & (j < len(model.ideal_time))
    k, j = k[inside], j[inside]
    whole = np.round((run["times"][k] - model.ideal_time[j]) / model.spb)
    moved = np.nonzero(whole != whole[0])[0]
    return int(k[moved[0]]) if len(moved) else -1


def figures(model, run):
    """Slips, the first slip baud and RMS timing error of one run, as the targets measure them."""
    measure = om.Measurement(model, ox.stream_to_z(run["stream"], ox.DEFAULT_WIDTHS), run["bits"])
    if not measure.ok:
        return {"matched": False, "slips": -1, "rms": float("nan"), "first": -1}
    errors = om.instant_errors(model, run["stamps"], measure.pairs)
    return {"matched": True, "slips": measure.slips, "rms": float(np.sqrt(np.mean(errors**2))),
            "first": first_slip(model, run, measure) if measure.slips else -1}


def gear(fields, baud):
    return 0 if baud < fields["gear1"] else (1 if baud < fields["gear2"] else 2)


def analyze(path, designs):
    sector = oc.read_dump(path)
    model = of.FloatModel(sector, designs[str(sector["id"])]["delay"])
    param = sector["param"]
    fields = sector["fields"]
    spb = param["spb"]
    division, distance = nearest_division(spb)
    result = {"id": sector["id"], "seed": param["seed"], "osr": param["osr_milli"] / 1000.0, "spb": spb,
              "division": division, "distance": distance, "pw50": param["pw50_centi"] / 100.0}

    real = ox.FixedLoop(sector).run()
    result["real"] = figures(model, real)
    found = om.handoff(model, real["stamps"], real["steps"], real["epochs"], real["tracking"], ot.ACQ_BAUDS,
                       bauds=real["bauds"], moved=(real["acquisition"] or {}).get("moved"))
    result["handoff"] = found.get("handoff_baud", -1)
    result["acq_phase"] = found.get("acq_phase", float("nan"))
    result["acq_ppm"] = found.get("acq_ppm", float("nan"))
    if result["real"]["first"] >= 0:
        result["gear"] = gear(fields, result["real"]["first"])

    aided = ox.FixedLoop(sector).run(aided=genie(model, sector["bits"], param.get("idle_level", -1)))
    result["aided"] = figures(model, aided)
    if result["aided"]["first"] >= 0:
        result["aided_gear"] = gear(fields, result["aided"]["first"])
    return result


def _job(arguments):
    path, designs = arguments
    try:
        return analyze(path, designs), None
    except Exception as error:
        return None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def summary_line(name, group):
    """Sectors, slipping sectors and slips of both runs, and the median RMS of sectors that did not slip."""
    out = [name, str(len(group))]
    for run in ("real", "aided"):
        slips = [r[run]["slips"] for r in group]
        steady = [r[run]["rms"] for r in group if r[run]["slips"] == 0]
        out += ["%d" % sum(1 for v in slips if v), "%d" % sum(slips),
                "%.4f" % np.median(steady) if steady else "-"]
    return out


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    print("  ".join("%-*s" % (w, h) for w, h in zip(widths, header)))
    print("  ".join("-" * w for w in widths))
    for row in rows:
        print("  ".join("%-*s" % (w, c) for w, c in zip(widths, row)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--summary")
    args = parser.parse_args()
    with open(args.designs) as handle:
        designs = json.load(handle)
    paths = oc.expected_dumps(args.dumps, args.expect)
    if paths is None:
        return 1
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(_job, [(p, designs) for p in paths], chunksize=4))
    failures = [error for _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1
    results = [r for r, _ in outcomes]
    unmatched = [r for r in results if not r["real"]["matched"] or not r["aided"]["matched"]]

    print("Cycle slips over %d sectors, bit-true Python datapath, with the slicer (real) and with the written" % len(results))
    print("bits in its place (aided). Acquisition errors are at baud %d, the distance is that of the samples per" % ot.ACQ_BAUDS)
    print("bit from the nearest 8/n, and RMS is the timing error of the whole sector.")
    print()
    rows = []
    for r in results:
        if r["real"]["slips"] <= 0 and r["aided"]["slips"] <= 0:
            continue
        rows.append([str(r["id"]), str(r["seed"]), "%.3f" % r["spb"], "%.3f" % r["division"], "%.4f" % r["distance"],
                     "%.2f" % r["pw50"], "%.4f" % r["acq_phase"], "%.0f" % r["acq_ppm"],
                     str(r["real"]["first"]) if r["real"]["first"] >= 0 else "-", str(r.get("gear", "-")),
                     str(r["real"]["slips"]), "%.4f" % r["real"]["rms"],
                     str(r["aided"]["first"]) if r["aided"]["first"] >= 0 else "-",
                     str(r["aided"]["slips"]), "%.4f" % r["aided"]["rms"]])
    table(["sector", "seed", "spb", "8/n", "distance", "PW50/T", "acq T", "acq ppm", "first slip", "gear", "slips",
           "RMS T", "aided first", "aided slips", "aided RMS T"], rows)

    print()
    print("Both runs over the set (slipping sectors, slips, median RMS of the sectors without a slip)")
    header = ["group", "sectors", "real in", "real slips", "real RMS", "aided in", "aided slips", "aided RMS"]
    table(header, [summary_line("all", results)])
    print()
    print("By distance of the samples per bit from the nearest 8/n (samples)")
    groups = []
    for low, high in zip(DISTANCE_BINS, DISTANCE_BINS[1:]):
        group = [r for r in results if low <= r["distance"] < high]
        if group:
            groups.append(summary_line("%.3f to %.3f" % (low, high), group))
    table(header, groups)
    print()
    print("By acquisition frequency error at baud %d (ppm)" % ot.ACQ_BAUDS)
    groups = []
    for low, high in zip(PPM_BINS, PPM_BINS[1:]):
        group = [r for r in results if low <= abs(r["acq_ppm"]) < high]
        if group:
            groups.append(summary_line("%d and above" % low if high > 1e8 else "%d to %d" % (low, high), group))
    table(header, groups)
    print()
    print("By PW50/T")
    groups = []
    for low, high in zip(PW50_BINS, PW50_BINS[1:]):
        group = [r for r in results if low <= r["pw50"] < high]
        if group:
            groups.append(summary_line("%.2f to %.2f" % (low, high), group))
    table(header, groups)
    print()
    gears = {}
    for r in results:
        if "gear" in r:
            gears[r["gear"]] = gears.get(r["gear"], 0) + 1
    print("first slip of the real run by gear: %s" % ", ".join("gear %d: %d" % item for item in sorted(gears.items())))
    firsts = [r["real"]["first"] for r in results if r["real"]["first"] >= 0]
    if firsts:
        print("first slip of the real run: quartiles at bauds %d, %d and %d" % tuple(np.percentile(firsts, (25, 50, 75))))
    if unmatched:
        print("error: %d sectors could not be matched to the written bits" % len(unmatched))
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump(results, handle, indent=1, default=float)
    return 1 if unmatched else 0


if __name__ == "__main__":
    sys.exit(main())
