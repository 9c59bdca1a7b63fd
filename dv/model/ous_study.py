#!/usr/bin/env python3
"""Word-length and clock-offset studies against the floating-point model."""

import argparse
import json
import sys
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_bounds as ob
import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om
import ous_targets as ot

# Datapath widths swept at the true instants, and loop widths swept in the loop
PATH_SWEEP = {
    "fe": (5, 6, 7, 8, 10),
    "tap_frac": (5, 6, 7, 8, 9, 11),
    "fse": (6, 7, 8, 9, 10, 12),
    "mu": (3, 4, 5, 6, 8),
    "itp": (6, 7, 8, 9, 10, 12),
    "stream": (5, 6, 7, 8, 10),
}
LOOP_SWEEP = {
    "ted": (12, 14, 16, 18),
    "frac": (18, 20, 22, 24),
}


def _load(path, designs):
    sector = oc.read_dump(path)
    return sector, designs[str(sector["id"])]["delay"]


def _path_job(arguments):
    path, designs = arguments
    try:
        sector, delay = _load(path, designs)
        model = of.FloatModel(sector, delay)
        reference = model.output_snr()
        rows = []
        for name, values in PATH_SWEEP.items():
            for value in values:
                stream = ox.ideal_path(sector, delay, {name: value})
                rows.append((name, value, reference - of.snr_db(stream[model.data], model.desired[model.data])))
        return sector["param"]["osr_milli"], rows, None
    except Exception as error:
        return None, None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def _loop_job(arguments):
    path, designs = arguments
    try:
        sector, delay = _load(path, designs)
        model = of.FloatModel(sector, delay)
        reference = model.output_snr()
        rows = []
        for name, values in LOOP_SWEEP.items():
            for value in values:
                widths = {name: value}
                run = ox.FixedLoop(sector, widths).run()
                measure = om.Measurement(model, ox.stream_to_z(run["stream"], ox.DEFAULT_WIDTHS), run["bits"])
                loss = reference - measure.output_snr() if measure.ok else float("nan")
                rows.append((name, value, loss))
        return sector["param"]["osr_milli"], rows, None
    except Exception as error:
        return None, None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def wordlength(args, designs, paths):
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(_path_job, [(p, designs) for p in paths]))
        outcomes += list(pool.map(_loop_job, [(p, designs) for p in paths]))
    failures = [error for _, _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1
    table = {}
    for osr, rows, _ in outcomes:
        for name, value, loss in rows:
            table.setdefault((name, value), {}).setdefault(osr, []).append(loss)
    osrs = sorted({osr for osr, _, _ in outcomes})
    print("SNR cost against the floating-point model, dB (mean over %d sectors per OSR)" % (len(paths) // len(osrs)))
    print("width      bits  " + "  ".join("OSR %.2f" % (o / 1000.0) for o in osrs))
    current = None
    for (name, value) in table:
        if name != current:
            print()
            current = name
        nominal = ox.DEFAULT_WIDTHS[name]
        mark = "*" if value == nominal else " "
        cells = "  ".join("%8.2f" % np.nanmean(table[(name, value)][o]) for o in osrs)
        print("%-9s %4d%s  %s" % (name, value, mark, cells))
    print()
    print("* nominal width of the datapath specification")
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump({"%s=%d" % k: {str(o): float(np.nanmean(v[o])) for o in v} for k, v in table.items()}, handle, indent=1)
    return 0


def ppm(args, designs, paths):
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(ot._job, [(p, designs, args.source) for p in paths]))
    failures = [error for _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1
    results = [r for r, _ in outcomes]
    top = "ous_2r" if any(r.get("readers", 1) > 1 for r in results) else "ous_1r"
    title = "DUT " + top if args.source == "dut" else "bit-true Python datapath of %s (no RTL)" % top
    print("Output SNR against sampling-clock offset, %s, nominal zone step" % title)
    print("OSR    ppm  sectors  model dB  measured dB  loss dB  slips  RMS T")
    table = []
    for osr in sorted({r["osr"] for r in results}):
        for offset in sorted({r["clock_ppm"] for r in results}):
            group = [r for r in results if r["osr"] == osr and r["clock_ppm"] == offset]
            if not group:
                continue
            model = np.mean([r["snr_float"] for r in group])
            measured = [r["snr_dut"] for r in group if "snr_dut" in r]
            loss = [r["snr_loss"] for r in group if "snr_loss" in r]
            slips = sum(r.get("slips", 0) for r in group)
            rms = [r["rms"] for r in group if "rms" in r]
            row = (osr, offset, len(group), model, np.mean(measured) if measured else float("nan"),
                   max(loss) if loss else float("nan"), slips, np.mean(rms) if rms else float("nan"))
            table.append(row)
            print("%.2f  %4d  %7d  %8.2f  %11.2f  %7.2f  %5d  %.4f" % row)
    unmatched = [r for r in results if "snr_dut" not in r]
    if unmatched:
        print("%d sectors could not be matched to the written bits" % len(unmatched))
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump(table, handle, indent=1, default=float)
    return 0


def snr(args, designs, paths):
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(ot._job, [(p, designs, args.source) for p in paths]))
    failures = [error for _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1
    results = [r for r, _ in outcomes]
    title = "DUT ous_1r" if args.source == "dut" else "bit-true Python datapath (no RTL)"
    print("Acquisition and tracking against input SNR, %s" % title)
    print("input    sectors  hand-off  |phase| median  99th    aimed   |freq| median  99th     tracking RMS  slips  SNR loss")
    print("SNR dB            by 120    T               T       median  ppm            ppm      median T      (in)   median dB")
    table = []
    for level in sorted({r["snr_in"] for r in results}):
        group = [r for r in results if r["snr_in"] == level]
        handed = [r for r in group if 0 <= r.get("handoff_baud", -1) <= ot.ACQ_BAUDS and not r.get("acq_fail", 0)]
        phase = np.array([abs(r["acq_phase"]) for r in handed])
        ppm_error = np.array([abs(r["acq_ppm"]) for r in handed])
        aimed = np.array([abs(r["acq_aimed_phase"]) for r in handed if "acq_aimed_phase" in r])
        rms = np.array([r["rms"] for r in group if "rms" in r])
        loss = np.array([r["snr_loss"] for r in group if "snr_loss" in r])
        slips = [r.get("slips", 0) for r in group]
        row = {
            "snr": level, "sectors": len(group), "handoff": len(handed),
            "phase_median": float(np.median(phase)) if len(phase) else float("nan"),
            "phase_99": float(np.percentile(phase, 99)) if len(phase) else float("nan"),
            "aimed_median": float(np.median(aimed)) if len(aimed) else float("nan"),
            "ppm_median": float(np.median(ppm_error)) if len(ppm_error) else float("nan"),
            "ppm_99": float(np.percentile(ppm_error, 99)) if len(ppm_error) else float("nan"),
            "rms_median": float(np.median(rms)) if len(rms) else float("nan"),
            "slips": int(sum(slips)), "slipping": int(sum(1 for v in slips if v)),
            "loss_median": float(np.median(loss)) if len(loss) else float("nan"),
        }
        table.append(row)
        print("%6.1f  %7d  %8d  %13.4f  %6.4f  %6.4f  %13.0f  %7.0f  %12.4f  %5d (%d)  %8.2f" % (
            level, row["sectors"], row["handoff"], row["phase_median"], row["phase_99"], row["aimed_median"], row["ppm_median"],
            row["ppm_99"], row["rms_median"], row["slips"], row["slipping"], row["loss_median"]))
    unmatched = [r for r in results if "rms" not in r]
    if unmatched:
        print("%d sectors could not be matched to the written bits" % len(unmatched))
    window = results[0]["acq_window"] if results else 0
    if window:
        print()
        settle = results[0]["acq_settle"]
        print("Cramer-Rao bounds over the %d-baud window, one standard deviation, at PW50/T 2.0" % window)
        for level in sorted({r["snr_in"] for r in results}):
            b = ob.bounds(2.0, level, window, settle, ot.ACQ_BAUDS)
            print("%6.1f dB: tone SNR %.2f dB, phase at the window end %.4f T and at baud %d %.4f T, frequency %.0f ppm" % (
                level, b["tone_snr_db"], b["phase_handoff"], ot.ACQ_BAUDS, b["phase_baud"], b["ppm"]))
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump(table, handle, indent=1)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("study", choices=("wordlength", "ppm", "snr"))
    parser.add_argument("dumps")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--source", choices=("dut", "model"), default="dut")
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--summary")
    args = parser.parse_args()
    with open(args.designs) as handle:
        designs = json.load(handle)
    paths = oc.expected_dumps(args.dumps, args.expect)
    if paths is None:
        return 1
    if args.study == "wordlength":
        return wordlength(args, designs, paths)
    if args.study == "snr":
        return snr(args, designs, paths)
    return ppm(args, designs, paths)


if __name__ == "__main__":
    sys.exit(main())
