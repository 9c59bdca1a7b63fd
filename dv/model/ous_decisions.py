#!/usr/bin/env python3
"""Slicer decision errors at the true instants for each target form, beside the channel's bounds."""

import argparse
import json
import math
import sys
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np
from scipy import special

import ous_bounds as ob
import ous_common as oc
import ous_fixed as ox
import ous_float as of


def slicer(samples, target, before=-1):
    """Decisions of the look-ahead DFE slicer on its own past decisions."""
    g0, g1, g2 = (float(v) for v in target)
    previous = [float(before), float(before)]
    out = np.empty(len(samples), dtype=np.int64)
    for k, z in enumerate(samples):
        a = 1.0 if z - g1 * previous[0] - g2 * previous[1] >= 0 else -1.0
        out[k] = int(a > 0)
        previous = [a, previous[0]]
    return out


def zone_design(osr, pw50_t, snr_db, form):
    """Delay, target codes and tap codes as the harness programs a zone."""
    delay, target, coef = oc.design_equalizer(osr, pw50_t, ob.PEAK_LSB, snr_db, form=form)
    taps = np.clip(np.round(coef * oc.TAP_SCALE), oc.TAP_MIN, oc.TAP_MAX).astype(np.int64)
    codes = np.clip(np.round(target), -512, 511).astype(np.int64)
    return float(delay), codes, taps


def bit_true(sector, delay, taps):
    """10-bit interpolator output at the true instants through the datapath formats."""
    w = ox.DEFAULT_WIDTHS
    equalized = ox.equalizer(ox.front_end(sector["samples"], w), taps, w)
    times = sector["instants"] - 8.0 * sector["param"]["start_beat"] + delay - 8 * sector["adc_first"]
    out = np.zeros(len(times), dtype=np.int64)
    for k, t in enumerate(times):
        base = int(np.floor(t))
        if 1 <= base and base + 3 <= len(equalized):
            out[k] = ox.farrow(equalized[base - 1: base + 3], int(np.floor((t - base) * (1 << w["mu"]))), w)
    return out


def analyze(path, forms):
    sector = oc.read_dump(path)
    param = sector["param"]
    osr = param["osr_milli"] / 1000.0
    pw50 = param["pw50_centi"] / 100.0
    snr = param["snr_centidb"] / 100.0
    idle = param.get("idle_level", -1)
    bits = sector["bits"]
    data = slice(param["sync_last"] + 1, len(bits))
    result = {"id": sector["id"], "osr": osr, "pw50": pw50, "bits": int(len(bits) - data.start), "forms": {}}
    for form in forms:
        delay, target, taps = zone_design(osr, pw50, snr, form)
        fields = dict(sector["fields"], taps=taps, target=target)
        model = of.FloatModel(dict(sector, fields=fields), delay)
        floating = slicer(model.ideal, target, idle)
        fixed = slicer(bit_true(sector, delay, taps), target, idle)
        noise = np.mean((model.ideal[data] - model.desired[data]) ** 2)
        result["forms"][form] = {
            "target": [int(v) for v in target],
            "delay": delay,
            "float_errors": int(np.sum(floating[data] != bits[data])),
            "fixed_errors": int(np.sum(fixed[data] != bits[data])),
            "slicer_snr": float(10.0 * math.log10(target[0] ** 2 / noise)),
            "design_snr": float(-10.0 * math.log10(oc.design_error(osr, pw50, ob.PEAK_LSB, snr, delay, target))),
        }
    return result


def _job(arguments):
    path, forms = arguments
    try:
        return analyze(path, forms), None
    except Exception as error:
        return None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def q_function(snr):
    return 0.5 * special.erfc(math.sqrt(snr / 2.0))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps")
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--forms", nargs="+", default=list(oc.TARGET_FORMS), choices=oc.TARGET_FORMS)
    parser.add_argument("--summary")
    args = parser.parse_args()
    paths = oc.expected_dumps(args.dumps, args.expect)
    if paths is None:
        return 1
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(_job, [(p, args.forms) for p in paths]))
    failures = [error for _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1
    results = [r for r, _ in outcomes]
    snr = 10.0 ** (ob.SNR_DB / 10.0)

    print("Channel bounds at %.0f dB input SNR (white noise alone) and the error rates Q(sqrt(SNR)) they imply" % ob.SNR_DB)
    print("PW50/T  matched filter  error rate  MMSE-DFE, unbiased  error rate")
    for pw50 in ob.PW50_SET:
        mfb = ob.matched_filter_bound(pw50, snr)
        dfe = ob.dfe_bound(pw50, snr)
        print("%6.2f  %11.2f dB  %10.2e  %15.2f dB  %10.2e" % (
            pw50, 10 * math.log10(mfb), q_function(mfb), 10 * math.log10(dfe), q_function(dfe)))
    print()
    print("Slicer at the true instants on its own decisions, %d sectors (decision error rate over the data bits;" % len(results))
    print("design SNR is g0^2 over the design's mean-square error, slicer SNR the same measured in floating point)")
    print("PW50/T  form        sectors  target (OSR 1.25, 2.00, 3.33)           design SNR  slicer SNR  float rate  bit-true rate")
    failed = 0
    for pw50 in sorted({r["pw50"] for r in results}):
        group = [r for r in results if r["pw50"] == pw50]
        total = sum(r["bits"] for r in group)
        for form in args.forms:
            rows = [r["forms"][form] for r in group]
            shapes = {}
            for r, row in zip(group, rows):
                shapes.setdefault(r["osr"], row["target"])
            text = "; ".join(" ".join(str(v) for v in shapes[o]) for o in sorted(shapes))
            float_rate = sum(row["float_errors"] for row in rows) / float(total)
            fixed_rate = sum(row["fixed_errors"] for row in rows) / float(total)
            print("%6.2f  %-10s  %7d  %-38s  %7.2f dB  %7.2f dB  %10.2e  %13.2e" % (
                pw50, form, len(group), text, np.mean([row["design_snr"] for row in rows]),
                np.mean([row["slicer_snr"] for row in rows]), float_rate, fixed_rate))
            if total == 0:
                failed += 1
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump(results, handle, indent=1)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
