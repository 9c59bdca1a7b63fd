#!/usr/bin/env python3
"""Writes a seeded sector list and the equalizer delays the model needs."""

import argparse
import json
import math
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_common as oc

PEAK_LSB = 16.0
SNR_DB = 16.0
JITTER_PERMILLE = 20
SPEED_PPM = 500
PREAMBLE_BITS = 256
DATA_BITS = 4096
HANDOFF = 16

# In acquisition bypass the zone step carries the written frequency offset
# and a residual error drawn from this range, standing in for an estimate.
# With acquisition in front the zone step is the nominal OSR.
RESIDUAL_PPM = 100

OSR_SET = (1250, 2000, 3330)
BOUNDS_PW50 = (160, 200, 260)
SNR_SWEEP = (16.0, 19.0, 22.0)

# Second reader of the ous_2r sets: offsets of both readers up to the
# specified 2 samples, and the second reader's amplitude against the first
READER_GAIN_RANGE = (700, 1000)

# Loop bandwidth per gear, as the fraction of a phase error removed per NCO
# beat, or per baud where per_baud is set, and the integral gain as a
# fraction of its square. The tracking gear is set per baud because the
# speed modulation it must follow has a fixed period in bits.
LOOP = {
    "gears": (192, 320),
    "alpha": (1.0 / 16, 1.0 / 16, 1.0 / 80),
    "ratio": (1.0 / 8, 1.0 / 4, 1.0 / 4),
    "per_baud": (False, False, True),
}

# ous_2r closes its loop over 12 beats instead of 9, so its data gear runs
# at 9/12 of the one-reader gain. Scaling the preamble gears as well cost
# slips (make study-loop LOOP_READERS=2 LOOP_BYPASS=0 LOOP_SWEEP=latency).
LOOP_2R = dict(LOOP, alpha=(1.0 / 16, 1.0 / 16, 3.0 / 320))


def loop_shifts(gains, osr, loop=None):
    """kp and ki per gear from the detector gain in each gear."""
    loop = LOOP if loop is None else loop
    bauds = oc.LANES / osr
    shifts = []
    per_baud = loop.get("per_baud", (False, False, False))
    for alpha, ratio, gain, scaled in zip(loop["alpha"], loop["ratio"], gains, per_baud):
        if scaled:
            alpha = min(alpha * bauds, 0.5)
        base = abs(gain) * bauds / 64.0
        kp = int(round(math.log2(base / alpha) - 6))
        ki = int(round(math.log2(base * bauds / (alpha * alpha * ratio)) - 16))
        shifts.append((min(max(kp, 0), 31), min(max(ki, 0), 31)))
    return shifts


def program_loop(words, design, osr_milli, pw50_centi, loop=None, readers=1):
    """Loop words of a zone; gears 0 and 1 see the 2T preamble, gear 2 data."""
    if loop is None:
        loop = LOOP_2R if readers > 1 else LOOP
    osr = osr_milli / 1000.0
    pw50 = pw50_centi / 100.0
    taps = np.asarray(design["taps"]) / oc.TAP_SCALE
    data = oc.ted_gain(osr, pw50, PEAK_LSB, design["delay"], design["target"], taps)
    preamble = oc.ted_gain(osr, pw50, PEAK_LSB, design["delay"], design["target"], taps, True)
    shifts = loop_shifts((preamble, preamble, data), osr, loop)
    words = list(words)
    words[14] = 0
    for gear, (kp, ki) in enumerate(shifts):
        words[14] |= (kp | (ki << 5)) << (10 * gear)
    words[15] = (loop["gears"][0] & 0xFFFF) | ((loop["gears"][1] & 0xFFFF) << 16)
    return words, shifts


def preamble_lead(delay, osr_milli, draw):
    """Samples from the gate to bit 0, before the channel's random fraction.

    The equalized bit 0 (bit 0 plus the equalizer delay) falls up to one
    baud and two samples ahead of the gate, so the preamble is there from
    baud 0 on and the NCO meets it at a random phase. Samples before the
    gate keep the channel's idle level, as a gap after an earlier sector.
    """
    return -int(math.ceil(delay)) - 1 - int(draw) % int(math.ceil(osr_milli / 1000.0))


def sector_record(sid, seed, osr, pw50, freq, clock, step_ratio, draw, snr=None, speed=None, bypass=False, acq=None, lms=None,
                  reader=None, freq_limit=None, form=None):
    snr = SNR_DB if snr is None else snr
    speed = SPEED_PPM if speed is None else speed
    reader = dict(oc.READER_DEFAULTS, **(reader or {}))
    offsets = (0, 0)
    gains = None
    if reader["readers"] > 1:
        offsets = (reader["offset0"], reader["offset1"])
        gains = (reader["gain0_milli"] / 1000.0, reader["gain1_milli"] / 1000.0)
    words, design = oc.make_zone(osr, pw50, PEAK_LSB, snr, HANDOFF, LOOP["gears"], step_ratio, bypass, acq, offsets, gains,
                                 form)
    lead = preamble_lead(design["delay"], osr, draw)
    words, design["shifts"] = program_loop(words, design, osr, pw50, readers=reader["readers"])
    if lms is not None:
        # LMS_EN and the step shift in FSE_CTRL, beside the main tap index
        words[12] |= (1 << 8) | ((lms & 15) << 12)
    if freq_limit:
        words[26] = frequency_limit(words[0] & 0xFFFFFF, freq_limit)
    sector = {
        "id": sid,
        "seed": seed,
        "osr_milli": osr,
        "pw50_centi": pw50,
        "freq_ppm": freq,
        "clock_ppm": clock,
        "snr_centidb": int(round(snr * 100)),
        "jitter_permille": JITTER_PERMILLE,
        "speed_ppm": speed,
        "preamble_bits": PREAMBLE_BITS,
        "data_bits": DATA_BITS,
        "sync": oc.SYNC_PATTERN,
        "peak_centi": int(round(PEAK_LSB * 100)),
        "asperity": 0,
        "dropout": 0,
        "lead": lead,
        "delay_micro": int(round(design["delay"] * 1e6)),
    }
    sector.update(reader)
    info = {
        "delay": design["delay"],
        "step_ratio": step_ratio,
        "shifts": design["shifts"],
        "seed": seed,
        "form": form or oc.TARGET_FORM,
    }
    return sector, words, info


def frequency_limit(step, ppm):
    """FREQ_LIM word: a limit of ppm of the zone step, enabled."""
    limit = int(round(step * ppm * 1e-6))
    if not 0 < limit <= 0xFFFF:
        raise ValueError("a frequency limit of %d ppm of step %d does not fit the 16-bit field" % (ppm, step))
    return limit | (1 << 16)


def _record(arguments):
    return sector_record(*arguments)


def reader_draw(rng, readers):
    """Reader line of one sector; one-reader sets keep the defaults."""
    if readers == 1:
        return dict(oc.READER_DEFAULTS)
    offsets = rng.integers(-oc.OFFSET_MAX, oc.OFFSET_MAX + 1, size=2)
    return {
        "readers": 2,
        "offset0": int(offsets[0]),
        "offset1": int(offsets[1]),
        "gain0_milli": 1000,
        "gain1_milli": int(rng.integers(READER_GAIN_RANGE[0], READER_GAIN_RANGE[1] + 1)),
        "asperity_reader": 0,
    }


def target_set(count, seed, reduced, jobs=1, bypass=False, snr=None, acq=None, lms=None, readers=1, freq_limit=None,
               form=None, pw50_set=None):
    """Random sectors; the reduced set cycles the three OSR corners.

    The reader draws come from a generator of their own, so a two-reader set
    holds the same sectors as the one-reader set of its seed.
    """
    rng = np.random.default_rng(seed)
    reader_rng = np.random.default_rng(seed + 7919)
    calls = []
    for sid in range(count):
        if reduced:
            osr = OSR_SET[sid % len(OSR_SET)]
        else:
            osr = int(rng.integers(1250, 3331))
        pw50 = int(rng.integers(160, 261))
        if pw50_set:
            osr = OSR_SET[sid % len(OSR_SET)]
            pw50 = pw50_set[sid // len(OSR_SET) % len(pw50_set)]
        freq = int(rng.integers(-2500, 2501))
        clock = int(rng.integers(-500, 501))
        residual = rng.uniform(-RESIDUAL_PPM, RESIDUAL_PPM) * 1e-6
        draw = int(rng.integers(32, 64))
        step_ratio = (1.0 + residual) / (1.0 + freq * 1e-6) if bypass else 1.0
        reader = reader_draw(reader_rng, readers)
        calls.append((sid, seed * 100000 + sid, osr, pw50, freq, clock, step_ratio, draw, snr, None, bypass, acq, lms, reader,
                      freq_limit, form))
    if jobs > 1:
        with ProcessPoolExecutor(jobs) as pool:
            return list(pool.map(_record, calls, chunksize=16))
    return [_record(call) for call in calls]


def ppm_set(per_point, seed, bypass=False, readers=1, form=None):
    """Clock offset sweep at a nominal zone step, no written frequency offset."""
    rng = np.random.default_rng(seed)
    reader_rng = np.random.default_rng(seed + 7919)
    records = []
    sid = 0
    for osr in OSR_SET:
        for ppm in range(0, 501, 100):
            for _ in range(per_point):
                pw50 = int(rng.integers(160, 261))
                draw = int(rng.integers(32, 64))
                reader = reader_draw(reader_rng, readers)
                records.append(sector_record(sid, seed * 100000 + sid, osr, pw50, 0, ppm, 1.0, draw, speed=0, bypass=bypass,
                                             reader=reader, form=form))
                sid += 1
    return records


def snr_set(per_point, seed, bypass=False, jobs=1, form=None):
    """The reduced set's draws at each input SNR of SNR_SWEEP."""
    records = []
    for index, snr in enumerate(SNR_SWEEP):
        for sector, words, info in target_set(per_point, seed + index, True, jobs, bypass, snr, form=form):
            sector = dict(sector, id=sector["id"] + index * per_point)
            records.append((sector, words, dict(info, snr=snr)))
    return records


def write(records, list_path, design_path, chunks=1):
    """One list file, or chunks of it named LIST_0, LIST_1 and so on."""
    chunks = max(1, min(chunks, len(records)))
    stem = list_path[:-4] if list_path.endswith(".txt") else list_path
    for part in range(chunks):
        path = list_path if chunks == 1 else "%s_%d.txt" % (stem, part)
        with open(path, "w") as handle:
            handle.write("# id seed osr pw50 freq clock snr jitter speed preamble data sync peak asperity dropout lead delay\n")
            for sector, words, _ in records[part::chunks]:
                handle.write(oc.sector_line(sector, words))
    with open(design_path, "w") as handle:
        json.dump({str(s["id"]): info for s, _, info in records}, handle, indent=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=("targets", "reduced", "ppm", "snr", "bounds"))
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", required=True)
    parser.add_argument("--designs", required=True)
    parser.add_argument("--chunks", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--only", type=int, help="keep this sector alone, for a replay")
    parser.add_argument("--bypass", type=int, default=0, help="1 puts the zones in acquisition bypass")
    parser.add_argument("--acq", default="", help="settle,window,lag in place of the harness values")
    parser.add_argument("--lms", type=int, help="enable LMS in every zone with this step shift")
    parser.add_argument("--readers", type=int, choices=(1, 2), default=1)
    parser.add_argument("--freq-limit", type=int, help="enable FREQ_LIM in every zone at this many ppm of the zone step")
    parser.add_argument("--design", choices=oc.TARGET_FORMS, default=oc.TARGET_FORM, help="target form of the zone design")
    args = parser.parse_args()
    bypass = bool(args.bypass)
    acq = tuple(int(v) for v in args.acq.split(",")) if args.acq else None
    if acq and len(acq) != 3:
        print("error: --acq takes settle,window,lag")
        return 1
    if args.kind == "ppm":
        records = ppm_set(args.count, args.seed, bypass, args.readers, args.design)
    elif args.kind == "snr":
        records = snr_set(args.count, args.seed, bypass, args.jobs, args.design)
    elif args.kind == "bounds":
        # count sectors at each PW50 of the bounds and each OSR corner
        points = len(BOUNDS_PW50) * len(OSR_SET)
        records = target_set(args.count * points, args.seed, True, args.jobs, bypass, form=args.design,
                             pw50_set=BOUNDS_PW50)
    else:
        records = target_set(args.count, args.seed, args.kind == "reduced", args.jobs, bypass, acq=acq,
                             lms=args.lms, readers=args.readers, freq_limit=args.freq_limit, form=args.design)
    if args.only is not None:
        records = [r for r in records if r[0]["id"] == args.only]
        if not records:
            print("error: no sector %d in this set" % args.only)
            return 1
    write(records, args.list, args.designs, args.chunks)
    print("%d sectors written to %s" % (len(records), args.list))
    return 0


if __name__ == "__main__":
    sys.exit(main())
