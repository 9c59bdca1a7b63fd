#!/usr/bin/env python3
"""Acquisition bias on clean preambles, traced step by step."""

import argparse
import json
import math
import sys

import numpy as np

import ous_acq as oa
import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om
import ous_sectors as osec

PW50_SET = (160, 200, 260)
ACQ_BAUD = 120

# Preamble bits laid ahead of bit 0 when the onset is removed
LEAD_BITS = 96

# Noise draws for the mean effect of ADC rounding at the harness SNR
DRAWS = 128


def clean_records():
    """Noiseless, jitter-free sectors at every OSR corner and PW50/T 1.6, 2.0, 2.6."""
    records = []
    for index, (osr, pw50) in enumerate((o, p) for o in osec.OSR_SET for p in PW50_SET):
        records.append(osec.sector_record(index, 7100 + index, osr, pw50, 0, 0, 1.0, 40, snr=99.99, speed=0))
        records[-1][0]["jitter_permille"] = 0
    return records


def readback(sector, times, lead=0):
    """Noiseless Lorentzian readback in ADC LSB; `lead` continues the preamble ahead of bit 0."""
    param = sector["param"]
    pw50 = param["spb"] * param["pw50_centi"] / 100.0
    bits = np.asarray(sector["bits"])
    instants = np.asarray(sector["instants"])
    idle = param["idle_level"]
    if lead:
        pattern = bits[:4]
        before = np.array([pattern[(k % 4)] for k in range(-lead, 0)])
        bits = np.concatenate((before, bits))
        instants = np.concatenate((instants[0] + param["spb"] * np.arange(-lead, 0), instants))
        idle = 2 * int(before[0]) - 1
    levels = 2 * bits - 1
    previous = np.concatenate(([idle], levels[:-1]))
    amplitude = 0.5 * (levels - previous)
    edges = amplitude != 0
    trans = instants[edges]
    amp = amplitude[edges]
    out = np.zeros(len(times))
    for start in range(0, len(times), 512):
        chunk = times[start:start + 512]
        out[start:start + 512] = osec.PEAK_LSB * np.sum(amp[None, :] * oc.lorentz(chunk[:, None] - trans[None, :], pw50), axis=1)
    return out


class Estimate:
    """The acquisition rules in floating point, one step exact at a time.

    `angle` is "table" for the unit's truncated angle and quarter-wave table,
    or "exact" for cos and sin of the position itself. `position` is "rstep"
    for x * RSTEP or "step" for x / STEP exactly. With `edges` set a sample
    counts in a block by the share of its interval that lies inside it.
    """

    def __init__(self, fields, step_zone, angle="table", position="rstep", edges=False):
        self.fields = fields
        self.step_zone = step_zone
        self.angle = angle
        self.position = position
        self.edges = edges
        self.lb = min(fields["block_code"], 2) + 2
        self.lag = fields["lag"] or 1

    def decide(self, y, first_baud, reference):
        fields = self.fields
        lb, lag = self.lb, self.lag
        block = 1 << lb
        x = np.arange(np.shape(y)[-1], dtype=np.int64)
        if self.position == "rstep":
            u = x * fields["rstep"] / float(1 << 24)
        else:
            u = x * oc.ONE / float(self.step_zone)
        if self.angle == "table":
            code = ((x * fields["rstep"]) >> 18) & 255
            table = np.array(oa.COSINE, dtype=float)
            quarter = code >> 6
            step = code & 63
            near, far = table[step], table[63 - step]
            turn = np.choose(quarter, (near, -far, -near, far)) - 1j * np.choose(quarter, (far, near, -far, -near))
        else:
            turn = 127.0 * np.exp(-0.5j * np.pi * u)
        turned = np.asarray(y, dtype=float) * turn
        blocks = fields["window"] >> lb
        weights = np.zeros((blocks, len(x)))
        for m in range(blocks):
            low = fields["settle"] + m * block
            if self.edges:
                half = 0.5 * (u[1] - u[0])
                weights[m] = np.clip((np.minimum(u + half, low + block) - np.maximum(u - half, low)) / (2 * half), 0.0, 1.0)
            else:
                weights[m] = (np.floor(u) >= low) & (np.floor(u) < low + block)
        sums = turned @ weights.T
        pairs = sums[..., lag:] * np.conj(sums[..., :-lag])
        alpha = np.angle(pairs.sum(axis=-1)) / (2 * np.pi)
        rate = 4.0 * alpha / (lag * block)
        phase = 4.0 * np.angle(sums.sum(axis=-1)) / (2 * np.pi)
        centre = fields["settle"] + block * blocks / 2.0
        error = (phase - reference + rate * (first_baud - centre) + 0.5) % 1.0 - 0.5
        return error, self.step_zone * (1.0 - rate)


def nearest_phase(model, t):
    """Instant t in samples against the nearest true baud instant, in T, and the local period."""
    j = int(np.argmin(np.abs(model.ideal_time - t)))
    period = (model.ideal_time[j + 1] - model.ideal_time[j - 1]) / 2.0
    return (t - model.ideal_time[j]) / period, period


def aim(model, first_baud, step_zone, error, step):
    """Phase (T) where a jump of -error bauds puts baud first_baud, and the step's error (ppm).

    Several draws of a float estimate are averaged first.
    """
    error, step = float(np.mean(error)), float(np.mean(step))
    phase, period = nearest_phase(model, (first_baud * step_zone - error * step) / oc.ONE)
    return phase, (step / oc.ONE / period - 1.0) * 1e6


def bit_true(sector, model, reference):
    """Aim and step of the hand-off, and the NCO's instant at ACQ_BAUD, exact and as stamped."""
    fields = dict(sector["fields"], reference=reference)
    run = ox.FixedLoop(dict(sector, fields=fields)).run()
    decision = run["acquisition"]
    if decision["outcome"] != "handoff":
        raise RuntimeError("sector %d: acquisition outcome %s" % (sector["id"], decision["outcome"]))
    step_zone = min(max(fields["step"], oc.STEP_MIN), oc.STEP_MAX)
    phase, ppm = aim(model, decision["first_baud"], step_zone, decision["error"] / 65536.0, decision["step"])
    return {"baud": decision["first_baud"], "phase": phase, "ppm": ppm,
            "exact": nearest_phase(model, run["times"][ACQ_BAUD])[0],
            "stamp": nearest_phase(model, run["stamps"][ACQ_BAUD] / 64.0)[0]}


def trace(sector, delay, draws):
    """One clean sector before and after the harness REF, and the cascade of exact steps."""
    fields = sector["fields"]
    param = sector["param"]
    osr = param["osr_milli"] / 1000.0
    pw50 = param["pw50_centi"] / 100.0
    model = of.FloatModel(sector, delay)
    step_zone = min(max(fields["step"], oc.STEP_MIN), oc.STEP_MAX)
    origin = 8 * sector["adc_first"]
    row = {"osr": osr, "pw50": pw50, "before": bit_true(sector, model, oc.target_reference(fields["target"])),
           "after": bit_true(sector, model, fields["reference"])}
    first_baud = row["before"]["baud"]
    stages = [("bit-true, REF from the target", row["before"]["phase"], row["before"]["ppm"])]

    # REF from the equalized response alone, through the bit-true unit
    phase_ref = oc.preamble_phase(osr, pw50, fields["taps"], delay)
    unit = oa.Acquisition(dict(fields, reference=int(round(phase_ref * 65536)) & 0xFFFF), oc.STEP_MIN, oc.STEP_MAX)
    equalized = ox.equalizer(ox.front_end(sector["samples"], ox.DEFAULT_WIDTHS), fields["taps"], ox.DEFAULT_WIDTHS)
    equalized[:max(0, -origin)] = 0
    fixed = unit.decide(equalized, -origin, len(equalized) + origin)
    stages.append(("REF from the equalized response",
                   *aim(model, first_baud, step_zone, fixed["error"] / 65536.0, fixed["step"])))

    # Floating point from here on, each step exact in turn
    y = equalized[-origin:].astype(float)
    for name, angle, position in (("lag products, CORDIC, rounding", "table", "rstep"),
                                  ("demodulator angle", "exact", "rstep"),
                                  ("reciprocal step", "exact", "step")):
        estimate = Estimate(fields, step_zone, angle, position)
        stages.append((name, *aim(model, first_baud, step_zone, *estimate.decide(y, first_baud, phase_ref))))
    exact = Estimate(fields, step_zone, "exact", "step")
    y = of.equalize(sector["samples"], fields["taps"])[-origin:]
    stages.append(("equalizer rounding", *aim(model, first_baud, step_zone, *exact.decide(y, first_baud, phase_ref))))

    # Readback without ADC rounding, then without the preamble's onset, then
    # with the blocks cut exactly at their edges
    times = 8.0 * param["start_beat"] + origin + np.arange(len(sector["samples"]))
    clean = readback(sector, times)
    y = of.equalize(clean, fields["taps"])[-origin:]
    stages.append(("ADC rounding", *aim(model, first_baud, step_zone, *exact.decide(y, first_baud, phase_ref))))
    y = of.equalize(readback(sector, times, LEAD_BITS), fields["taps"])[-origin:]
    stages.append(("preamble onset", *aim(model, first_baud, step_zone, *exact.decide(y, first_baud, phase_ref))))
    edges = Estimate(fields, step_zone, "exact", "step", edges=True)
    stages.append(("block edges", *aim(model, first_baud, step_zone, *edges.decide(y, first_baud, phase_ref))))
    row["stages"] = stages

    # ADC rounding under the harness noise: mean over draws with it less
    # the mean over the same draws without it
    rng = np.random.default_rng(sector["id"])
    sigma = math.sqrt(oc.noise_variance(osec.PEAK_LSB, osec.SNR_DB, param["spb"]))
    noisy = clean[None, :] + rng.normal(0.0, sigma, (draws, len(clean)))
    figures = []
    for readbacks in (np.clip(np.floor(noisy + 0.5), -32, 31), noisy):
        y = np.array([of.equalize(r, fields["taps"])[-origin:] for r in readbacks])
        figures.append(aim(model, first_baud, step_zone, *exact.decide(y, first_baud, phase_ref)))
    row["dither"] = (figures[0][0] - figures[1][0], figures[0][1] - figures[1][1])
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--write", help="write the clean sector list to this file and stop")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--dumps")
    parser.add_argument("--draws", type=int, default=DRAWS)
    args = parser.parse_args()
    if args.write:
        osec.write(clean_records(), args.write, args.designs)
        return 0
    with open(args.designs) as handle:
        designs = json.load(handle)
    paths = oc.dump_files(args.dumps)
    expected = len(osec.OSR_SET) * len(PW50_SET)
    if len(paths) != expected:
        print("error: %d dumps in %s, expected %d" % (len(paths), args.dumps, expected))
        return 1
    rows = []
    for path in paths:
        sector = oc.read_dump(path)
        rows.append(trace(sector, designs[str(sector["id"])]["delay"], args.draws))

    print("Acquisition on clean preambles, bit-true Python datapath. The aim is where the jump puts the first")
    print("baud it serves and the step is the error of the step it loads. The NCO's instant at baud %d is given" % ACQ_BAUD)
    print("exact and as stamped (mu truncated), which is what the targets measure.")
    print()
    print("                  REF from the target                         REF as the harness programs it")
    print("OSR   PW50/T  baud  aim T    step ppm  NCO T    stamp T      aim T    step ppm  NCO T    stamp T")
    for r in rows:
        b, a = r["before"], r["after"]
        print("%.2f  %.1f     %4d  %7.4f  %7.0f  %7.4f  %7.4f      %7.4f  %7.0f  %7.4f  %7.4f" % (
            r["osr"], r["pw50"], b["baud"], b["phase"], b["ppm"], b["exact"], b["stamp"], a["phase"], a["ppm"],
            a["exact"], a["stamp"]))
    print()
    print("Cascade from REF from the target: each line makes one more step exact and gives what is left")
    print("(aim T, step ppm). The last line is the mean change that ADC rounding makes at %.0f dB input SNR" % osec.SNR_DB)
    print("(%d noise draws a sector)." % args.draws)
    print("%-32s" % "step made exact" + "".join("  %4.2f/%3.1f     " % (r["osr"], r["pw50"]) for r in rows))
    for index, (name, _, _) in enumerate(rows[0]["stages"]):
        print("%-32s" % name + "".join("  %7.4f %6.0f" % (r["stages"][index][1], r["stages"][index][2]) for r in rows))
    print("%-32s" % "ADC rounding at 16 dB, mean" + "".join("  %7.4f %6.0f" % r["dither"] for r in rows))
    print()
    print("harness REF: largest aim %.4f T, largest stamped phase at baud %d %.4f T, largest step error %.0f ppm" % (
        max(abs(r["after"]["phase"]) for r in rows), ACQ_BAUD, max(abs(r["after"]["stamp"]) for r in rows),
        max(abs(r["after"]["ppm"]) for r in rows)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
