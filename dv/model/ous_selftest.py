#!/usr/bin/env python3
"""Checks of the channel, the model and the measurement on channel-only dumps."""

import argparse
import copy
import json
import os
import sys
import tempfile

import numpy as np

import ous_acq as oa
import ous_bounds as ob
import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om
import ous_sectors as osec

CLEAN = (0, 1, 2)

# Far above the 8 dB or so of the 16 dB channel, so the model's own floor
# never sets a figure
CLEAN_SNR_MIN = 20.0

# The cubic interpolator's own error reads as up to about 0.02 T at OSR 1.25
FLOOR_MAX = 0.02
NOISY = (3, 4, 5)

# Acquisition of a clean preamble leaves up to about 100 ppm and 0.03 T on
# these sectors. A sign or scale slip would show as several times either.
ACQ_BAUD = 120
NOISE_TRIALS = 20
CLEAN_ACQ_PHASE = 0.05
CLEAN_ACQ_PPM = 150

# Two-reader sectors: offsets in 1/64 sample and the second reader's amplitude
TWO_CLEAN = (6, 7, 8)
TWO_NOISY = (9, 10, 11)
TWO_READER = {"readers": 2, "offset0": 40, "offset1": -100, "gain0_milli": 1000, "gain1_milli": 800, "asperity_reader": 0}

# Combining readers of amplitude 1 and 0.8 with independent noise gains at
# most 10 log10(1.64), 2.1 dB, where noise dominates; the residual ISI they
# share takes part of that
TWO_GAIN_RANGE = (1.2, 2.6)


def selftest_records():
    """Clean and noisy sectors at the three OSR corners, no offsets."""
    records = []
    for index, osr in enumerate(osec.OSR_SET):
        records.append(osec.sector_record(index, 7000 + index, osr, 200, 0, 0, 1.0, 40, snr=99.99, speed=0))
        records[-1][0]["jitter_permille"] = 0
    for index, osr in enumerate(osec.OSR_SET):
        sid = len(osec.OSR_SET) + index
        records.append(osec.sector_record(sid, 7000 + sid, osr, 200, 0, 0, 1.0, 40, snr=16.0, speed=0))
        records[-1][0]["jitter_permille"] = 0
    for snr, first in ((99.99, 6), (16.0, 9)):
        for index, osr in enumerate(osec.OSR_SET):
            sid = first + index
            records.append(osec.sector_record(sid, 7000 + sid, osr, 200, 0, 0, 1.0, 40, snr=snr, speed=0, bypass=True,
                                              reader=TWO_READER))
            records[-1][0]["jitter_permille"] = 0
    return records


def readback(sector, times, reader=None):
    """Noiseless Lorentzian readback in ADC LSB, written from the channel definition.

    For a reader of a two-reader sector, delayed by its offset and scaled by
    its amplitude.
    """
    param = sector["param"]
    if reader is not None:
        delayed = np.asarray(times) - param["offset%d" % reader] / oc.OFFSET_UNIT
        return param["gain%d_milli" % reader] / 1000.0 * readback(sector, delayed)
    pw50 = param["spb"] * param["pw50_centi"] / 100.0
    levels = 2 * sector["bits"] - 1
    previous = np.concatenate(([param["idle_level"]], levels[:-1]))
    amplitude = 0.5 * (levels - previous)
    edges = amplitude != 0
    trans = sector["instants"][edges]
    amp = amplitude[edges]
    peak = osec.PEAK_LSB
    out = np.zeros(len(times))
    for start in range(0, len(times), 512):
        chunk = times[start:start + 512]
        out[start:start + 512] = peak * np.sum(amp[None, :] * oc.lorentz(chunk[:, None] - trans[None, :], pw50), axis=1)
    return out


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail):
        print("%s  %s: %s" % ("PASS" if ok else "FAIL", name, detail))
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def run(dumps, designs, checks):
    sectors = {}
    for path in oc.dump_files(dumps):
        sector = oc.read_dump(path)
        sectors[sector["id"]] = sector
    checks.check("dumps", sorted(sectors) == list(range(12)), "sectors %s" % sorted(sectors))
    if sorted(sectors) != list(range(12)):
        return

    # Clean ADC codes against an independent Lorentzian sum
    for sid in CLEAN:
        sector = sectors[sid]
        start = 8 * sector["param"]["start_beat"]
        times = start + 8.0 * sector["adc_first"] + np.arange(len(sector["samples"]))
        expected = np.clip(np.floor(readback(sector, times) + 0.5), -32, 31)
        worst = int(np.max(np.abs(expected - sector["samples"])))
        checks.check("clean readback, sector %d" % sid, worst <= 1, "largest code difference %d LSB" % worst)

    # Noise power against the peak SNR definition
    for sid in NOISY:
        sector = sectors[sid]
        start = 8 * sector["param"]["start_beat"]
        times = start + 8.0 * sector["adc_first"] + np.arange(len(sector["samples"]))
        clean = readback(sector, times)
        inside = np.abs(clean) < 10
        noise = sector["samples"][inside] - clean[inside]
        expected = oc.noise_variance(osec.PEAK_LSB, 16.0, sector["param"]["spb"]) + 1.0 / 12.0
        ratio = np.var(noise) / expected
        checks.check("noise power, sector %d" % sid, abs(ratio - 1.0) < 0.06, "measured/defined %.3f" % ratio)

    # Interpolator on a tone near the band edge
    index = np.arange(4000)
    for frequency in (0.1, 0.4):
        times = np.linspace(200.0, 3800.0, 5000) + 0.123
        tone = np.sin(2 * np.pi * frequency * index + 0.3)
        exact = np.sin(2 * np.pi * frequency * times + 0.3)
        error = of.interpolate(tone, times) - exact
        level = 10.0 * np.log10(np.mean(error**2) / np.mean(exact**2))
        checks.check("sinc interpolator at %.1f cycles per sample" % frequency, level < -60.0, "error %.1f dB" % level)

    # Model SNR on clean channels
    for sid in CLEAN:
        sector = sectors[sid]
        model = of.FloatModel(sector, designs[str(sid)]["delay"])
        snr = model.output_snr()
        checks.check("model SNR on a clean channel, sector %d" % sid, snr > CLEAN_SNR_MIN, "%.2f dB" % snr)

    # Model against the bit-true path at the true instants
    for sid in NOISY:
        sector = sectors[sid]
        delay = designs[str(sid)]["delay"]
        model = of.FloatModel(sector, delay)
        stream = ox.ideal_path(sector, delay)
        loss = model.output_snr() - of.snr_db(stream[model.data], model.desired[model.data])
        checks.check("bit-true path at true instants, sector %d" % sid, -0.1 < loss < 1.0, "%.2f dB below the model" % loss)

    # Known static timing offset read back from the samples
    for sid in CLEAN + NOISY:
        sector = copy.deepcopy(sectors[sid])
        delay = designs[str(sid)]["delay"]
        model = of.FloatModel(sector, delay)
        spb = sector["param"]["spb"]
        offset = 0.05
        sector["fields"]["handoff"] = 0xFFFF
        sector["fields"]["bypass"] = 1
        step = sector["fields"]["step"] / oc.ONE
        start = int(round(((model.ideal_time[0] + offset * spb) % step) * oc.ONE))
        run_out = ox.FixedLoop(sector, start_phase=start).run()
        measure = om.Measurement(model, ox.stream_to_z(run_out["stream"], ox.DEFAULT_WIDTHS), run_out["bits"])
        if not measure.ok:
            checks.check("timing estimate, sector %d" % sid, False, "stream not matched")
            continue
        k, j = measure.pairs[:, 0], measure.pairs[:, 1]
        true = np.mean((run_out["times"][k] - model.ideal_time[j]) / spb)
        estimate = np.mean(measure.timing_errors())
        checks.check("timing estimate, sector %d" % sid, abs(estimate - true) < 0.01 and measure.slips == 0,
                     "true %.4f T, estimated %.4f T, %d slips" % (true, estimate, measure.slips))

        # The stamps truncate the instant to 1/64 sample
        stamped = om.instant_errors(model, run_out["stamps"], measure.pairs)
        exact = (run_out["times"][k] - model.ideal_time[j]) / spb
        short = exact - stamped
        ok = bool(np.all(np.floor(run_out["times"] * 64.0) == run_out["stamps"]))
        ok = ok and short.min() >= -1e-9 and short.max() < 1.0 / 64.0 / spb
        checks.check("timing error from stamps, sector %d" % sid, ok,
                     "%.4f T RMS, %.4f T to %.4f T short of the exact instants" % (
                         np.sqrt(np.mean(stamped**2)), short.min(), short.max()))

    # Reading with no timing error at all
    for sid in CLEAN + NOISY:
        sector = copy.deepcopy(sectors[sid])
        model = of.FloatModel(sector, designs[str(sid)]["delay"])
        sector["fields"]["handoff"] = 0xFFFF
        sector["fields"]["bypass"] = 1
        step = sector["fields"]["step"] / oc.ONE
        run_out = ox.FixedLoop(sector, start_phase=int(round((model.ideal_time[0] % step) * oc.ONE))).run()
        measure = om.Measurement(model, ox.stream_to_z(run_out["stream"], ox.DEFAULT_WIDTHS), run_out["bits"])
        floor = float(np.sqrt(np.mean(measure.timing_errors() ** 2))) if measure.ok else float("nan")
        checks.check("timing floor, sector %d" % sid, floor < FLOOR_MAX, "%.4f T RMS read with no error" % floor)

    # Acquisition on a clean preamble, where noise cannot hide a sign or scale
    # slip. The jump is judged where it is aimed, the moved instant of the
    # first baud after the hand-off beat's regular instants, because the
    # NCO can leave that baud out or serve one twice.
    for sid in CLEAN:
        sector = sectors[sid]
        model = of.FloatModel(sector, designs[str(sid)]["delay"])
        run_out = ox.FixedLoop(sector).run()
        decision = run_out["acquisition"]
        found = om.handoff(model, run_out["stamps"], run_out["steps"], run_out["epochs"], run_out["tracking"], ACQ_BAUD,
                           bauds=run_out["bauds"], moved=decision.get("moved"))
        if decision["outcome"] != "handoff" or not found["zero_phase_start"]:
            checks.check("acquisition on a clean preamble, sector %d" % sid, False, "outcome %s" % decision["outcome"])
            continue
        k = found["handoff_baud"]
        aimed = decision["aimed"]
        j = int(np.argmin(np.abs(model.ideal_time - aimed)))
        period = (model.ideal_time[j + 1] - model.ideal_time[j - 1]) / 2.0
        phase = (aimed - model.ideal_time[j]) / period
        ppm = (decision["step"] / oc.ONE / period - 1.0) * 1e6
        checks.check("acquisition on a clean preamble, sector %d" % sid,
                     abs(phase) < CLEAN_ACQ_PHASE and abs(ppm) < CLEAN_ACQ_PPM,
                     "jump aimed %.4f T and step %.0f ppm off at baud %d; at baud %d the NCO is %.4f T off" % (
                         phase, ppm, k, ACQ_BAUD, found.get("acq_phase", float("nan"))))

    # Magnitude floor against clean preambles and against noise alone
    floor = sectors[CLEAN[0]]["fields"]["min_magnitude"]
    clean = [ox.FixedLoop(sectors[sid]).run()["acquisition"]["magnitude"] for sid in CLEAN]
    sector = sectors[CLEAN[0]]
    rng = np.random.default_rng(11)
    sigma = np.sqrt(oc.noise_variance(osec.PEAK_LSB, 16.0, sector["param"]["spb"]))
    noise = []
    for _ in range(NOISE_TRIALS):
        codes = np.clip(np.floor(rng.normal(0.0, sigma, len(sector["samples"])) + 0.5), -32, 31).astype(np.int64)
        equalized = ox.equalizer(ox.front_end(codes, ox.DEFAULT_WIDTHS), sector["fields"]["taps"], ox.DEFAULT_WIDTHS)
        unit = oa.Acquisition(sector["fields"], oc.STEP_MIN, oc.STEP_MAX)
        start = -8 * sector["adc_first"]
        noise.append(unit.decide(equalized, start, len(equalized) - start)["magnitude"])
    checks.check("magnitude floor %d" % floor, min(clean) >= 2 * floor and max(noise) * 4 <= floor,
                 "clean preambles %s, noise alone at 16 dB at most %d in %d trials" % (clean, max(noise), NOISE_TRIALS))

    # The bound against a maximum-likelihood estimator on a synthetic tone
    bound = ob.bounds(2.0, 16.0, 96)
    ppm, phase = ob.simulate(2.0, 16.0, 96, 400, seed=5)
    ok = 0.9 < ppm / bound["ppm"] < 1.3 and 0.9 < phase / bound["phase_handoff"] < 1.3
    checks.check("Cramer-Rao bound against an ML estimate", ok,
                 "bound %.0f ppm and %.4f T, estimate %.0f ppm and %.4f T" % (bound["ppm"], bound["phase_handoff"], ppm, phase))

    # Second reader: its own offset and amplitude, noise of its own
    for sid in TWO_CLEAN:
        sector = sectors[sid]
        start = 8 * sector["param"]["start_beat"]
        times = start + 8.0 * sector["adc_first"] + np.arange(len(sector["samples"]))
        worst = 0
        for reader, key in ((0, "samples"), (1, "samples1")):
            expected = np.clip(np.floor(readback(sector, times, reader) + 0.5), -32, 31)
            worst = max(worst, int(np.max(np.abs(expected - sector[key]))))
        checks.check("clean readback of both readers, sector %d" % sid, worst <= 1, "largest code difference %d LSB" % worst)
    for sid in TWO_NOISY:
        sector = sectors[sid]
        start = 8 * sector["param"]["start_beat"]
        times = start + 8.0 * sector["adc_first"] + np.arange(len(sector["samples"]))
        noise = [sector[key] - readback(sector, times, reader) for reader, key in ((0, "samples"), (1, "samples1"))]
        inside = (np.abs(readback(sector, times, 0)) < 10) & (np.abs(readback(sector, times, 1)) < 10)
        correlation = float(np.corrcoef(noise[0][inside], noise[1][inside])[0, 1])
        ratio = np.var(noise[1][inside]) / (oc.noise_variance(osec.PEAK_LSB, 16.0, sector["param"]["spb"]) + 1.0 / 12.0)
        checks.check("independent noise of the readers, sector %d" % sid, abs(correlation) < 0.05 and abs(ratio - 1.0) < 0.06,
                     "correlation %.3f, second reader's noise measured/defined %.3f" % (correlation, ratio))

    # Joint output of two ideally interpolated readers
    for sid in TWO_CLEAN:
        model = of.FloatModel(sectors[sid], designs[str(sid)]["delay"])
        snr = model.output_snr()
        checks.check("two-reader model SNR on a clean channel, sector %d" % sid, snr > CLEAN_SNR_MIN, "%.2f dB" % snr)
    for sid in TWO_NOISY:
        model = of.FloatModel(sectors[sid], designs[str(sid)]["delay"])
        gain = model.output_snr() - model.single_snr()
        checks.check("two-reader model gain over one, sector %d" % sid, TWO_GAIN_RANGE[0] < gain < TWO_GAIN_RANGE[1],
                     "%.2f dB (joint %.2f dB, first reader %.2f dB)" % (gain, model.output_snr(), model.single_snr()))

    # Two-reader acquisition with a unit joint tap on reader 0 at offset 0
    # must estimate exactly what one reader does, a beat later at most
    for sid in TWO_CLEAN:
        sector = copy.deepcopy(sectors[sid])
        fields = dict(sector["fields"], bypass=0, offsets=[0, sector["fields"]["offsets"][1]])
        fields["jeq"] = np.zeros((2, oc.JEQ_TAPS), dtype=np.int64)
        fields["jeq"][0][oc.JEQ_TAPS // 2] = oc.JEQ_ONE
        equalized = [ox.equalizer(ox.front_end(sector[key], ox.DEFAULT_WIDTHS), fields["taps"], ox.DEFAULT_WIDTHS)
                     for key in ("samples", "samples1")]
        start = -8 * sector["adc_first"]
        one = oa.Acquisition(fields, oc.STEP_MIN, oc.STEP_MAX).decide(equalized[0], start, len(equalized[0]) - start)
        two = oa.Acquisition(fields, oc.STEP_MIN, oc.STEP_MAX, 2).decide(equalized[0], start, len(equalized[0]) - start,
                                                                          second=equalized[1])
        same = all(one.get(name) == two.get(name) for name in ("alpha", "beta", "magnitude", "step", "blocks", "pairs"))
        later = one["beat"] is not None and two["beat"] is not None and 0 <= two["beat"] - one["beat"] <= 1
        checks.check("two-reader acquisition with a unit joint tap, sector %d" % sid, same and later,
                     "one reader %s at beat %s, two readers %s at beat %s" % (
                         one["outcome"], one["beat"], two["outcome"], two["beat"]))

    # Damaged dump refused
    with tempfile.TemporaryDirectory() as folder:
        source = oc.dump_files(dumps)[0]
        damaged = os.path.join(folder, "sector_0.txt")
        with open(source) as handle:
            lines = handle.readlines()
        lines.insert(len(lines) // 2, "adc 12 zz\n")
        with open(damaged, "w") as handle:
            handle.writelines(lines)
        try:
            oc.read_dump(damaged)
            refused = False
        except oc.ParseError:
            refused = True
        checks.check("damaged dump refused", refused, "ParseError" if refused else "accepted")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--write", help="write the selftest sector list to this file and stop")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--dumps")
    args = parser.parse_args()
    if args.write:
        osec.write(selftest_records(), args.write, args.designs)
        return 0
    with open(args.designs) as handle:
        designs = json.load(handle)
    checks = Checks()
    try:
        run(args.dumps, designs, checks)
    except Exception as error:
        checks.check("selftest ran", False, "%s: %s" % (type(error).__name__, error))
    print("%d passed, %d failed" % (checks.passed, checks.failed))
    return 0 if checks.failed == 0 and checks.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
