#!/usr/bin/env python3
"""Loop gain and gear sweep through the Python datapath on channel-only dumps."""

import argparse
import itertools
import json
import sys
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import ous_common as oc
import ous_fixed as ox
import ous_float as of
import ous_measure as om
import ous_sectors as osec
import ous_slips as osl

BANDS = ((1250, 1700), (1700, 2600), (2600, 3331))


def loop_program(gears, alpha, ratio, per_baud=(False, False, True)):
    return {"gears": gears, "alpha": alpha, "ratio": ratio, "per_baud": per_baud}


def candidates(sweep, readers=1):
    """Loop programs of one sweep; the harness rule is always added first."""
    programs = []
    if sweep == "tracking":
        # Tracking gear alone, its bandwidth per beat and then per baud
        for alpha, ratio in itertools.product((1 / 16, 1 / 32, 1 / 64, 1 / 128), (1 / 16, 1 / 8, 1 / 4, 1 / 2, 1.0)):
            programs.append(loop_program((192, 320), (1 / 8, 1 / 8, alpha), (1 / 8, 1 / 8, ratio), (False,) * 3))
        for alpha, ratio in itertools.product((1 / 64, 1 / 80, 1 / 96, 1 / 128, 1 / 160), (1 / 4, 1 / 2, 1.0)):
            programs.append(loop_program((192, 320), (1 / 8, 1 / 8, alpha), (1 / 8, 1 / 8, ratio)))
    elif sweep == "gears":
        # Preamble gears and gear bauds
        for alpha, ratio, gear1, gear2 in itertools.product((1 / 8, 1 / 16, 1 / 32), (1 / 8, 1 / 4), (128, 192), (288, 320)):
            programs.append(loop_program((gear1, gear2), (1 / 8, alpha, 1 / 96), (1 / 8, ratio, 1 / 4)))
        for gear0, gear1, alpha, ratio in itertools.product((1 / 8, 1 / 16), (1 / 16, 1 / 32), (1 / 80, 1 / 96, 1 / 128), (1 / 4, 1 / 2)):
            programs.append(loop_program((192, 320), (gear0, gear1, alpha), (1 / 8, 1 / 4, ratio)))
    elif sweep == "narrow":
        # Narrower tracking gears behind acquisition, per baud
        for alpha, ratio in itertools.product((1 / 80, 1 / 128, 1 / 192, 1 / 256, 1 / 384), (1 / 4, 1 / 8)):
            if (alpha, ratio) != (1 / 80, 1 / 4):
                programs.append(loop_program((192, 320), (1 / 16, 1 / 16, alpha), (1 / 8, 1 / 4, ratio)))
    elif sweep == "leaders":
        # The runners-up of the two sweeps above, and equal per-beat gains for reference
        programs.append(loop_program((192, 320), (1 / 8, 1 / 8, 1 / 16), (1 / 8, 1 / 8, 1 / 8), (False,) * 3))
        for gear0, gear1, alpha, ratio in ((1 / 16, 1 / 16, 1 / 96, 1 / 2), (1 / 16, 1 / 32, 1 / 80, 1 / 4),
                                           (1 / 8, 1 / 16, 1 / 96, 1 / 4), (1 / 16, 1 / 32, 1 / 96, 1 / 4)):
            programs.append(loop_program((192, 320), (gear0, gear1, alpha), (1 / 8, 1 / 4, ratio)))
    elif sweep == "aided":
        # Data gear from twice as wide to four times narrower, for the
        # decision-aided comparison
        for alpha, ratio in itertools.product((1 / 40, 1 / 80, 1 / 160, 1 / 320), (1 / 8, 1 / 4, 1.0)):
            programs.append(loop_program((192, 320), (1 / 16, 1 / 16, alpha), (1 / 8, 1 / 4, ratio)))
    elif sweep == "pullin":
        # Integral gains of the preamble gears, which must pull in what
        # acquisition leaves of the frequency before the data gear
        for gear0, gear1 in ((1 / 4, 1 / 2), (1 / 2, 1 / 2), (1 / 2, 1.0), (1.0, 1.0)):
            programs.append(loop_program((192, 320), (1 / 16, 1 / 16, 1 / 80), (gear0, gear1, 1 / 4)))
        for gear0, gear1 in ((1 / 4, 1 / 2), (1 / 2, 1.0)):
            programs.append(loop_program((192, 320), (1 / 8, 1 / 16, 1 / 80), (gear0, gear1, 1 / 4)))
    elif sweep == "latency":
        # Gains for a loop of 12 beats: the one-reader gains, scaled by 9/12
        # and halved, for the preamble gears and the data gear
        for preamble, data in itertools.product((1 / 16, 3 / 64, 1 / 32), (1 / 80, 3 / 320, 1 / 160)):
            programs.append(loop_program((192, 320), (preamble, preamble, data), (1 / 8, 1 / 4, 1 / 4)))
    return [dict(osec.LOOP_2R if readers > 1 else osec.LOOP)] + programs


def label(program):
    """For example: 192,320 1/16b(1/8) 1/16b(1/4) 1/80d(1/4), d per baud, b per beat."""
    gears = []
    for alpha, ratio, scaled in zip(program["alpha"], program["ratio"], program.get("per_baud", (False,) * 3)):
        gears.append("1/%g%s(%s)" % (1 / alpha, "d" if scaled else "b", "1/%g" % (1 / ratio) if ratio < 1 else "%g" % ratio))
    return "%d,%d %s" % (program["gears"][0], program["gears"][1], " ".join(gears))


def run_sector(sector, model, equalized, program, aided=False):
    """Slips, SNR loss and RMS timing error of one sector under one program,
    and with `aided` the slips and RMS error with the written bits in place
    of the decisions."""
    fields = dict(sector["fields"])
    design = {"taps": fields["taps"], "target": fields["target"], "delay": model.delay}
    words, shifts = osec.program_loop(sector["zone"], design, sector["param"]["osr_milli"], sector["param"]["pw50_centi"], program)
    fields.update(oc.zone_fields(words))
    run = ox.FixedLoop(dict(sector, fields=fields)).run(equalized=equalized)
    measure = om.Measurement(model, ox.stream_to_z(run["stream"], ox.DEFAULT_WIDTHS), run["bits"])
    if not measure.ok:
        return {"slips": 99, "loss": float("nan"), "rms": float("nan"), "aided_slips": 99, "aided_rms": float("nan")}

    # Per baud from the stamps, as the targets measure it
    error = om.instant_errors(model, run["stamps"], measure.pairs)
    result = {
        "slips": measure.slips,
        "loss": model.output_snr() - measure.output_snr(),
        "rms": float(np.sqrt(np.mean(error**2))),
    }
    if aided:
        level = osl.genie(model, sector["bits"], sector["param"].get("idle_level", -1))
        figures = osl.figures(model, ox.FixedLoop(dict(sector, fields=fields)).run(equalized=equalized, aided=level))
        result.update(aided_slips=figures["slips"] if figures["matched"] else 99, aided_rms=figures["rms"])
    return result


def _job(arguments):
    path, designs, programs, aided = arguments
    try:
        sector = oc.read_dump(path)
        model = of.FloatModel(sector, designs[str(sector["id"])]["delay"])
        equalized = ox.equalizer(ox.front_end(sector["samples"], ox.DEFAULT_WIDTHS), sector["fields"]["taps"], ox.DEFAULT_WIDTHS)
        rows = [run_sector(sector, model, equalized, program, aided) for program in programs]
        return sector["param"]["osr_milli"], rows, None
    except Exception as error:
        return None, None, "%s: %s\n%s" % (path, error, traceback.format_exc(limit=3))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps")
    parser.add_argument("--designs", required=True)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--sweep", choices=("tracking", "gears", "leaders", "narrow", "aided", "pullin", "latency"), default="leaders")
    parser.add_argument("--readers", type=int, choices=(1, 2), default=1)
    parser.add_argument("--aided", action="store_true", help="also run each program with the written bits as decisions")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--summary")
    args = parser.parse_args()

    with open(args.designs) as handle:
        designs = json.load(handle)
    paths = oc.dump_files(args.dumps)
    if args.expect and len(paths) != args.expect:
        print("error: %d sector dumps, the list holds %d" % (len(paths), args.expect))
        return 1
    programs = candidates(args.sweep, args.readers)
    with ProcessPoolExecutor(max(1, args.jobs)) as pool:
        outcomes = list(pool.map(_job, [(p, designs, programs, args.aided) for p in paths]))
    failures = [error for _, _, error in outcomes if error]
    if failures:
        for error in failures:
            print("error: " + error)
        return 1

    # One line per program, best first: fewest slips, then lowest median RMS
    table = []
    for index, program in enumerate(programs):
        rows = [rows[index] for _, rows, _ in outcomes]
        slips = np.array([r["slips"] for r in rows])
        rms = np.array([r["rms"] for r in rows])
        loss = np.array([r["loss"] for r in rows])
        table.append({
            "program": program,
            "label": label(program),
            "slips": int(slips.sum()),
            "slipping": int(np.sum(slips > 0)),
            "median_rms": float(np.nanmedian(rms)),
            "clean_rms": float(np.nanmedian(rms[slips == 0])) if np.any(slips == 0) else float("nan"),
            "worst_rms": float(np.nanmax(rms[slips == 0])) if np.any(slips == 0) else float("nan"),
            "rms_met": int(np.sum(rms <= 0.03)),
            "median_loss": float(np.nanmedian(loss)),
            "loss_met": int(np.sum(loss <= 0.5)),
            "band_rms": [float(np.nanmedian([r["rms"] for (osr, _, _), r in zip(outcomes, rows) if low <= osr < high]))
                         for low, high in BANDS],
        })
    order = sorted(range(len(table)), key=lambda i: (table[i]["slipping"], table[i]["slips"], table[i]["median_rms"]))
    print("Loop programs over %d sectors, Python datapath, best first (index 0 is the harness rule)" % len(outcomes))
    print("RMS timing error from the instants; the no-slip columns take the sectors without a slip only")
    print("%-5s %-44s %6s %6s %8s %8s %8s %6s %8s %6s  %s" % ("index", "program", "slips", "in", "med RMS", "no slip",
                                                               "no slip", "<=0.03", "med loss", "<=0.5",
                                                               "median RMS by OSR band"))
    print("%-5s %-44s %6s %6s %8s %8s %8s" % ("", "", "", "", "", "median", "worst"))
    for i in order:
        row = table[i]
        print("%-5d %-44s %6d %6d %8.4f %8.4f %8.4f %6d %8.2f %6d  %s" % (
            i, row["label"], row["slips"], row["slipping"], row["median_rms"], row["clean_rms"], row["worst_rms"],
            row["rms_met"], row["median_loss"], row["loss_met"], " ".join("%.4f" % v for v in row["band_rms"])))
    if args.aided:
        print()
        print("The same programs with the written bits in place of the decisions, in the order above")
        print("%-5s %-44s %6s %6s %8s %8s" % ("index", "program", "slips", "in", "med RMS", "worst"))
        for i in order:
            rows = [rows[i] for _, rows, _ in outcomes]
            slips = np.array([r["aided_slips"] for r in rows])
            rms = np.array([r["aided_rms"] for r in rows])
            table[i].update(aided_slips=int(slips.sum()), aided_slipping=int(np.sum(slips > 0)),
                            aided_rms=float(np.nanmedian(rms)))
            print("%-5d %-44s %6d %6d %8.4f %8.4f" % (i, table[i]["label"], slips.sum(), np.sum(slips > 0),
                                                     np.nanmedian(rms), np.nanmax(rms)))
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump(table, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
