#!/usr/bin/env python3
"""Prints each requirement target beside its measured figure, then the misses."""

import argparse
import json
import sys
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_acq as oa
import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om

RMS_LIMIT = 0.03
SNR_MARGIN = 0.5
SYNC_PHASE_LIMIT = 1.0 / 32.0
ACQ_BAUDS = 120
ACQ_PHASE_LIMIT = 0.04
ACQ_PPM_LIMIT = 100
ACQ_SHARE = 0.99
HELD_PHASE = 0.02
SNR_BANDS = ((1.25, 1.70), (1.70, 2.60), (2.60, 3.331))


def stream_of(sector):
    """Samples and tentative bits of the sector's stream, and its framing."""
    samples = []
    bits = []
    lasts = 0
    bad = None
    framing = []
    zone = sector["param"].get("zone_sel")
    if zone is None:
        framing.append("no zone_sel in the dump")
    for index, (data, user, keep, last, dest) in enumerate(sector["out"]):
        if dest != zone and zone is not None:
            framing.append("TDEST %d on beat %d of a sector started in zone %d" % (dest, index, zone))
            zone = None
        if last:
            lasts += 1
            bad = (user >> 8) & 1
            if index != len(sector["out"]) - 1:
                framing.append("TLAST before the end of the sector")
        elif keep != 0xFF:
            framing.append("partial beat without TLAST")
        for lane in range(8):
            if keep >> lane & 1:
                value = (data >> (8 * lane)) & 0xFF
                samples.append(value - 256 if value & 0x80 else value)
                bits.append((user >> lane) & 1)
    if lasts != 1:
        framing.append("%d TLAST beats" % lasts)
    return np.array(samples, dtype=float), np.array(bits, dtype=np.int64), bad, framing


def acquisition_outcome(run, registers):
    if registers is None:
        return run["acquisition"]["outcome"]
    bits = registers["ACQ_STEP"] >> 26
    return "deadline" if bits & 1 else "magnitude" if bits & 2 else "end" if bits & 4 else "no outcome bit"


def analyze(path, designs, source, compare=False, fit=True):
    sector = oc.read_dump(path)
    sid = str(sector["id"])
    if sid not in designs:
        raise oc.ParseError("%s: sector %s is not in the design file" % (path, sid))
    delay = designs[sid]["delay"]
    model = of.FloatModel(sector, delay)
    param = sector["param"]
    result = {
        "id": sector["id"],
        "seed": param["seed"],
        "osr": param["osr_milli"] / 1000.0,
        "pw50": param["pw50_centi"] / 100.0,
        "clock_ppm": param["clock_ppm"],
        "freq_ppm": param["freq_ppm"],
        "snr_in": param["snr_centidb"] / 100.0,
        "readers": sector.get("readers", 1),
        "snr_float": model.output_snr(),
        "bypass": int(sector["fields"]["bypass"]),
        "acq_window": int(sector["fields"]["window"]),
        "acq_settle": int(sector["fields"]["settle"]),
        "misses": [],
    }

    if source == "model":
        run = ox.FixedLoop(sector).run()
        samples = ox.stream_to_z(run["stream"], ox.DEFAULT_WIDTHS)
        decisions = run["bits"]
        stamps = run["stamps"]
        steps = run["steps"]
        epochs = run["epochs"]
        tracking = run["tracking"]
        bad = 0
        framing = []
        registers = None
    else:
        if not sector["out"]:
            raise oc.ParseError("%s: no stream beats" % path)
        for name in ("SYNC_INDEX", "SYNC_TIME", "SECTOR_INFO", "STATUS", "ACQ_STEP", "ACQ_PHASE", "ACQ_MAG"):
            if name not in sector["reg"]:
                raise oc.ParseError("%s: register %s missing" % (path, name))
        stream, decisions, bad, framing = stream_of(sector)
        samples = 4.0 * stream
        registers = sector["reg"]
        inst = sector["inst"]
        if len(inst) != len(stream):
            raise oc.ParseError("%s: the instant monitor saw %d bauds and the stream holds %d" % (path, len(inst), len(stream)))
        stamps = oc.instant_stamps(inst)
        steps = inst[:, oc.INSTANT["step"]]
        epochs = inst[:, oc.INSTANT["epoch"]]
        tracking = inst[:, oc.INSTANT["track"]]

    if source == "dut" and compare:
        run = ox.FixedLoop(sector).run()

        # Sample by sample over the bauds both runs made
        common = min(len(run["stream"]), len(stream))
        differ = np.nonzero((run["stream"][:common] != stream[:common]) | (run["bits"][:common] != decisions[:common])
                            | (run["stamps"][:common] != stamps[:common]))[0]
        result["python_bauds"] = int(common)
        result["python_first_difference"] = int(differ[0]) if len(differ) else -1
        if len(differ):
            k = int(differ[0])
            result["python_difference"] = "baud %d: RTL sample %d bit %d stamp %d, Python sample %d bit %d stamp %d" % (
                k, stream[k], decisions[k], stamps[k], run["stream"][k], run["bits"][k], run["stamps"][k])

        # Acquisition registers; after the reset ahead of a bypass sector they read 0
        expected = (0, 0, 0) if run["acquisition"] is None else oa.Acquisition.registers(run["acquisition"])
        got = tuple(registers[name] for name in ("ACQ_STEP", "ACQ_PHASE", "ACQ_MAG"))
        if got != expected:
            result["python_first_difference"] = 0
            result["python_difference"] = "acquisition registers: RTL %08x %08x %08x, Python %08x %08x %08x" % (got + expected)
        check = om.Measurement(model, ox.stream_to_z(run["stream"], ox.DEFAULT_WIDTHS), run["bits"])
        if check.ok:
            errors = om.instant_errors(model, run["stamps"], check.pairs)
            result["python_rms"] = float(np.sqrt(np.mean(errors**2))) if len(errors) else float("nan")
            result["python_snr"] = check.output_snr()

    if registers is not None and sector["fields"].get("freq_limit_on", 0):
        result["freq_limit_hit"] = (registers["STATUS"] >> 10) & 1

    if sector.get("readers", 1) > 1:
        # The first reader alone, as ous_1r would read it: the float model and
        # the bit-true one-reader datapath on the same dump
        result["snr_float_single"] = model.single_snr()
        step = sector["fields"]["step"] / oc.ONE
        shift = sector["param"]["offset0"] / oc.OFFSET_UNIT
        start = int(round(((model.ideal_time[0] + shift) % step) * oc.ONE))
        single = ox.FixedLoop(sector, start_phase=start, readers=1).run()
        check = om.Measurement(model, ox.stream_to_z(single["stream"], ox.DEFAULT_WIDTHS), single["bits"])
        if check.ok:
            result["snr_single"] = check.output_snr()

    misses = result["misses"]
    for text in framing:
        misses.append("framing: " + text)
    if bad:
        misses.append("sector marked bad")

    # Acquisition at the hand-off, against the channel's instants. The
    # moved instant is where the jump was aimed: one step and the jump after
    # the last regular instant of the hand-off beat. When the beat delivered
    # it, it is the last instant of the old epoch and lies a step plus the
    # jump after the one before it. The RTL's record shows that only through
    # its stamps, so a jump within 2/64 sample of zero is taken as landing in
    # the next beat. The Python copy knows the index.
    moved = None
    aimed = None
    epochs_changed = np.nonzero(np.asarray(epochs) != epochs[0])[0] if len(epochs) else []
    if len(epochs_changed) and epochs_changed[0] > 0:
        k = int(epochs_changed[0])
        jump = run["acquisition"]["jump"] if registers is None else oa.wrap(registers["ACQ_PHASE"], 32)
        zone_step = min(max(sector["fields"]["step"], oc.STEP_MIN), oc.STEP_MAX)
        aimed = stamps[k - 1] / 64.0 + (zone_step + jump) / oc.ONE
        if registers is None:
            moved = run["acquisition"].get("moved")
        elif k > 1 and jump < 0 and (stamps[k - 1] - stamps[k - 2]) * oc.ONE < 64 * zone_step - 2 * oc.ONE:
            moved = k - 1
        if moved is not None:
            aimed = stamps[moved] / 64.0
    bauds = run["bauds"] if registers is None else inst[:, oc.INSTANT["baud"]]
    handoff = om.handoff(model, stamps, steps, epochs, tracking, ACQ_BAUDS, bauds=bauds, moved=moved)
    result.update(handoff)
    if aimed is not None:
        result["acq_aimed_phase"] = om.phase_error(model, aimed)[0]
    if not sector["fields"]["bypass"]:
        if registers is not None:
            result["acq_fail"] = (registers["SECTOR_INFO"] >> 19) & 1
        else:
            result["acq_fail"] = int(run["acquisition"]["outcome"] != "handoff")
        if result["acq_fail"]:
            misses.append("acquisition failed (%s)" % acquisition_outcome(run, registers))
        if handoff["handoff_baud"] < 0:
            misses.append("no hand-off to tracking")
        elif handoff["handoff_baud"] > ACQ_BAUDS:
            misses.append("hand-off at baud %d (limit %d)" % (handoff["handoff_baud"], ACQ_BAUDS))
        elif not result["acq_fail"]:
            if not abs(handoff["acq_phase"]) <= ACQ_PHASE_LIMIT:
                misses.append("acquisition phase error %.4f T (limit %.2f)" % (handoff["acq_phase"], ACQ_PHASE_LIMIT))
            if not abs(handoff["acq_ppm"]) <= ACQ_PPM_LIMIT:
                misses.append("acquisition frequency error %.0f ppm (limit %d)" % (handoff["acq_ppm"], ACQ_PPM_LIMIT))

    measure = om.Measurement(model, samples, decisions)
    if not measure.ok:
        misses.append("stream could not be matched to the written bits")
        return result
    result["snr_dut"] = measure.output_snr()
    result["snr_loss"] = result["snr_float"] - result["snr_dut"]
    errors = om.instant_errors(model, stamps, measure.pairs)
    result["rms"] = float(np.sqrt(np.mean(errors**2))) if len(errors) else float("nan")
    result["mean_error"] = float(np.mean(errors)) if len(errors) else float("nan")
    if fit:
        fitted = measure.timing_errors()
        result["rms_fit"] = float(np.sqrt(np.mean(fitted**2))) if len(fitted) else float("nan")
    result["slips"] = measure.slips
    if result["snr_loss"] > SNR_MARGIN:
        misses.append("output SNR %.2f dB below the model (limit %.1f)" % (result["snr_loss"], SNR_MARGIN))
    if not result["rms"] <= RMS_LIMIT:
        misses.append("tracking RMS timing error %.4f T (limit %.3f)" % (result["rms"], RMS_LIMIT))
    if measure.slips:
        misses.append("%d cycle slips" % measure.slips)

    if registers is not None:
        info = registers["SECTOR_INFO"]
        found = (info >> 17) & 1
        result["sync_found"] = found
        if not found:
            misses.append("sync mark not found")
        else:
            expected_index = measure.sync_index()
            index = registers["SYNC_INDEX"] & 0xFFFF
            stamp = (registers["SYNC_TIME"] & 0x3FFFFF) / 64.0
            result["sync_index_error"] = index - expected_index
            result["sync_phase"] = (stamp - model.sync_time()) / model.spb
            if index != expected_index:
                misses.append("sync index %d, model %d" % (index, expected_index))
            if abs(result["sync_phase"]) > SYNC_PHASE_LIMIT:
                misses.append("sync phase %.4f T from the model (limit 1/32)" % result["sync_phase"])
    return result


def _job(arguments):
    path, designs, source = arguments[:3]
    compare = arguments[3] if len(arguments) > 3 else False
    fit = arguments[4] if len(arguments) > 4 else True
    try:
        return analyze(path, designs, source, compare, fit), None
    except Exception as error:
        return None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def summarize(results, source):
    def figure(name):
        return np.array([r[name] for r in results if name in r and not np.isnan(r[name])])

    rows = []
    acquiring = [r for r in results if not r.get("bypass", 0)]
    if not acquiring:
        rows.append(("acquisition phase error", "<= 4% of T in 99% of sectors", "not measured: zones in acquisition bypass", ""))
        rows.append(("acquisition frequency error", "<= 100 ppm in 99% of sectors", "not measured: zones in acquisition bypass", ""))
    else:
        def acquired(r, name, limit):
            return (r.get("handoff_baud", -1) >= 0 and r["handoff_baud"] <= ACQ_BAUDS and not r.get("acq_fail", 0)
                    and abs(r.get(name, np.inf)) <= limit)

        need = int(np.ceil(ACQ_SHARE * len(acquiring)))
        phase = np.array([abs(r["acq_phase"]) for r in acquiring if "acq_phase" in r])
        ppm = np.array([abs(r["acq_ppm"]) for r in acquiring if "acq_ppm" in r])
        late = sum(1 for r in acquiring if r.get("handoff_baud", -1) < 0 or r["handoff_baud"] > ACQ_BAUDS)
        failed = sum(1 for r in acquiring if r.get("acq_fail", 0))
        tail = "; %d failed, %d without hand-off by baud %d" % (failed, late, ACQ_BAUDS)
        meet = sum(1 for r in acquiring if acquired(r, "acq_phase", ACQ_PHASE_LIMIT))
        rows.append(("acquisition phase error", "<= 4% of T by baud 120 in 99% of sectors",
                     "median %.4f T, 99th percentile %.4f T%s" % (np.median(phase), np.percentile(phase, 99), tail)
                     if len(phase) else "no hand-off" + tail,
                     "%d/%d (need %d)" % (meet, len(acquiring), need)))
        aimed = np.array([abs(r["acq_aimed_phase"]) for r in acquiring if "acq_aimed_phase" in r])
        if len(aimed):
            held = sum(1 for r in acquiring if "acq_aimed_phase" in r and "acq_phase" in r
                       and abs(r["acq_phase"] - r["acq_aimed_phase"]) > HELD_PHASE)
            rows.append(("  where the jump was aimed", "", "median %.4f T, 99th percentile %.4f T; %d sectors more than %.2f T"
                         " from it at baud %d" % (np.median(aimed), np.percentile(aimed, 99), held, HELD_PHASE, ACQ_BAUDS),
                         "%d/%d" % (int(np.sum(aimed <= ACQ_PHASE_LIMIT)), len(acquiring))))
        meet = sum(1 for r in acquiring if acquired(r, "acq_ppm", ACQ_PPM_LIMIT))
        rows.append(("acquisition frequency error", "<= 100 ppm by baud 120 in 99% of sectors",
                     "median %.0f ppm, 99th percentile %.0f ppm" % (np.median(ppm), np.percentile(ppm, 99))
                     if len(ppm) else "no hand-off",
                     "%d/%d (need %d)" % (meet, len(acquiring), need)))
    rms = figure("rms")
    if len(rms):
        meet = int(np.sum(rms <= RMS_LIMIT))
        steady = np.array([r["rms"] for r in results if r.get("slips", 1) == 0 and not np.isnan(r["rms"])])
        text = "median %.4f T, worst %.4f T" % (np.median(rms), rms.max())
        if len(steady):
            text += "; without a slip median %.4f T, worst %.4f T" % (np.median(steady), steady.max())
        rows.append(("tracking RMS timing error", "<= 0.030 T", text, "%d/%d" % (meet, len(results))))
        fit = figure("rms_fit")
        if len(fit):
            rows.append(("  cross-check: group fit", "", "median %.4f T, worst %.4f T" % (np.median(fit), fit.max()), ""))
    slips = figure("slips")
    rows.append(("cycle slips", "none", "%d in %d sectors" % (int(slips.sum()), int(np.sum(slips > 0))), "%d/%d" % (int(np.sum(slips == 0)), len(results))))
    for low, high in SNR_BANDS:
        band = [r for r in results if low <= r["osr"] < high and "snr_loss" in r]
        if not band:
            continue
        loss = np.array([r["snr_loss"] for r in band])
        ppm = max(abs(r["clock_ppm"]) for r in band)
        meet = int(np.sum(loss <= SNR_MARGIN))
        rows.append((
            "output SNR, OSR %.2f to %.2f" % (low, min(high, 3.33)),
            "within 0.5 dB of the model",
            "model %.2f dB, worst loss %.2f dB (offsets to %d ppm)" % (np.mean([r["snr_float"] for r in band]), loss.max(), ppm),
            "%d/%d" % (meet, len(band)),
        ))
    two = [r for r in results if "snr_float_single" in r]
    if two:
        float_gain = np.array([r["snr_float"] - r["snr_float_single"] for r in two])
        rows.append(("gain of two readers over one, float model", "reported", "mean %.2f dB, least %.2f dB" % (float_gain.mean(), float_gain.min()), ""))
        measured = [r for r in two if "snr_single" in r and "snr_dut" in r]
        if measured:
            gain = np.array([r["snr_dut"] - r["snr_single"] for r in measured])
            label = "DUT ous_2r" if source == "dut" else "Python datapath"
            rows.append(("gain of two readers over one, %s" % label, "reported",
                         "mean %.2f dB, least %.2f dB (first reader alone through the one-reader datapath)" % (gain.mean(), gain.min()),
                         "%d sectors" % len(measured)))
    limited = [r for r in results if "freq_limit_hit" in r]
    if limited:
        hits = sum(r["freq_limit_hit"] for r in limited)
        rows.append(("frequency limit", "reported", "STATUS.FREQ_LIM set in %d of %d sectors" % (hits, len(limited)), ""))
    if source == "dut":
        index = figure("sync_index_error")
        missing = sum(1 for r in results if not r.get("sync_found", 0))
        exact = int(np.sum(index == 0))
        rows.append(("sync index", "exact", "%d exact, %d marks not found" % (exact, missing), "%d/%d" % (exact, len(results))))
        phase = figure("sync_phase")
        if len(phase):
            meet = int(np.sum(np.abs(phase) <= SYNC_PHASE_LIMIT))
            rows.append(("sync fractional phase", "within 1/32 T of the model", "worst %.4f T" % np.abs(phase).max(), "%d/%d" % (meet, len(results))))
    else:
        rows.append(("sync index and phase", "exact, within 1/32 T", "not measured: no stamp registers in the Python datapath", ""))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--source", choices=("dut", "model"), default="dut")
    parser.add_argument("--expect", type=int, default=0, help="number of sectors the list holds")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--summary")
    parser.add_argument("--compare", action="store_true", help="also run the Python datapath on each dump")
    parser.add_argument("--no-fit", action="store_true", help="leave out the group-fit cross-check of the timing error")
    args = parser.parse_args()

    with open(args.designs) as handle:
        designs = json.load(handle)
    paths = oc.dump_files(args.dumps)
    if args.expect and len(paths) != args.expect:
        print("error: %d sector dumps, the list holds %d" % (len(paths), args.expect))
        return 1
    if not paths:
        print("error: no sector dumps in %s" % args.dumps)
        return 1

    # Per-sector results go to a side file as they come, so a run cut short
    # still shows how far it got
    partial = open(args.summary + ".partial", "w") if args.summary else None
    outcomes = []
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        for outcome in pool.map(_job, [(p, designs, args.source, args.compare, not args.no_fit) for p in paths]):
            outcomes.append(outcome)
            if partial:
                partial.write(json.dumps(outcome[0] if outcome[0] else {"error": outcome[1]}, default=float) + "\n")
                partial.flush()
    if partial:
        partial.close()
    failures = [error for _, error in outcomes if error]
    results = [result for result, _ in outcomes if result]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1

    readers = max(r.get("readers", 1) for r in results)
    top = "ous_2r" if readers > 1 else "ous_1r"
    title = "DUT " + top if args.source == "dut" else "bit-true Python datapath of %s (no RTL)" % top
    bypassed = sum(r["bypass"] for r in results)
    mode = ("acquisition in front" if bypassed == 0 else "acquisition bypass" if bypassed == len(results)
            else "%d sectors in acquisition bypass" % bypassed)
    print("Targets over %d sectors, %s, %s, bit 0 at a random phase" % (len(results), title, mode))
    rows = summarize(results, args.source)
    widths = [max(len(row[i]) for row in rows) for i in range(4)]
    header = ("target", "requirement", "measured", "met")
    widths = [max(w, len(h)) for w, h in zip(widths, header)]
    line = "  ".join("%-*s" % (w, h) for w, h in zip(widths, header))
    print(line)
    print("  ".join("-" * w for w in widths))
    for row in rows:
        print("  ".join("%-*s" % (w, c) for w, c in zip(widths, row)))

    pairs = [(r["rms"], r["python_rms"], r["snr_dut"], r["python_snr"]) for r in results if "python_rms" in r and "rms" in r]
    if args.compare:
        print()
        if pairs:
            table = np.array(pairs)
            difference = np.abs(table[:, 0] - table[:, 1])
            same = [r for r in results if r.get("python_first_difference", 0) == -1]
            print("RTL against the Python datapath: %d of %d sectors bit-exact in samples, decisions and baud stamps"
                  " over the bauds both made" % (len(same), len(results)))
            for r in results:
                if r.get("python_first_difference", -1) >= 0:
                    print("  sector %d seed %d: first difference at %s of %d"
                          % (r["id"], r["seed"], r.get("python_difference", "?"), r["python_bauds"]))
            close = int(np.sum((difference <= 0.005) & (np.abs(table[:, 2] - table[:, 3]) <= 0.05)))
            print("RTL against the Python datapath on the same dumps: %d of %d sectors within 0.005 T RMS and 0.05 dB;"
                  " largest differences %.4f T and %.2f dB"
                  % (close, len(pairs), np.nanmax(difference), np.nanmax(np.abs(table[:, 2] - table[:, 3]))))
        else:
            print("RTL against the Python datapath: no sector could be compared")

    misses = [(r, text) for r in results for text in r["misses"]]
    missing = sum(1 for r in results if r["misses"])
    print()
    print("Misses: %d in %d of %d sectors" % (len(misses), missing, len(results)))
    for r, text in misses:
        print("  sector %d seed %d (OSR %.3f, PW50/T %.2f): %s" % (r["id"], r["seed"], r["osr"], r["pw50"], text))

    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump({"rows": rows, "results": results}, handle, indent=1, default=float)

    # A missed target is a known issue, listed and counted but not failed. A
    # sample that differs from the Python datapath is a fault, and so is a
    # comparison that could not run.
    if args.compare:
        exact = [r for r in results if r.get("python_first_difference", 0) == -1]
        print("bit-exact: %d passed, %d failed (sectors equal to the Python datapath); requirement targets missed in %d of %d sectors"
              % (len(exact), len(results) - len(exact), missing, len(results)))
        if len(exact) != len(results) or not results:
            return 1
    else:
        print("requirement targets missed in %d of %d sectors" % (missing, len(results)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
