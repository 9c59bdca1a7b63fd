"""Bit-true copy of the datapath formats, with the widths as parameters."""

import numpy as np

import ous_common as oc

DEFAULT_WIDTHS = {
    "fe": 8,
    "tap_frac": 9,
    "fse": 10,
    "fse_shift": 8,
    "mu": 6,
    "itp": 10,
    "stream": 8,
    "ted": 16,
    "ted_shift": 6,
    "frac": 22,
}


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return np.minimum(np.maximum(value, low), high)


def round_shift(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def front_end(samples, widths):
    """Unit gain, no offset: v = sat(round_10(16 c * 256)), scaled to the FE width."""
    u = 16 * np.asarray(samples, dtype=np.int64)
    product = u * 256
    return sat(round_shift(product, 10 - (widths["fe"] - 8)), widths["fe"])


def equalizer(front, taps, widths):
    """y_n = sat(round(sum h_m v_(n-m))) with the taps requantized to tap_frac bits."""
    shift = widths["tap_frac"] - 9
    if shift >= 0:
        coef = np.asarray(taps, dtype=np.int64) << shift
    else:
        coef = round_shift(np.asarray(taps, dtype=np.int64), -shift)
    acc = np.convolve(front, coef)[: len(front)]
    total_shift = widths["fse_shift"] + shift + (widths["fe"] - 8) - (widths["fse"] - 10)
    return sat(round_shift(acc, total_shift), widths["fse"])


def farrow(window, mu_code, widths):
    """Cubic Lagrange in Farrow form on x_(i-1) .. x_(i+2)."""
    xm, x0, x1, x2 = (int(v) for v in window)
    c1 = -2 * xm - 3 * x0 + 6 * x1 - x2
    c2 = 3 * xm - 6 * x0 + 3 * x1
    c3 = -xm + 3 * x0 - 3 * x1 + x2
    mu_bits = widths["mu"]
    k = mu_code << (10 - mu_bits) if mu_bits <= 10 else mu_code >> (mu_bits - 10)
    # k is mu in 1/1024; the specified 6-bit terms are the same values scaled
    m1 = k
    m2 = (k * k) >> 10
    m3 = (k * k * k) >> 20
    total = c1 * m1 + c2 * m2 + c3 * m3
    scale = widths["itp"] - widths["fse"]
    value = round_shift((x0 << 22) + total * 683, 22 - scale)
    return int(sat(value, widths["itp"]))


def offset_window(equalized, base, mu_code, offset):
    """Window and mu of one reader's bank: base is the sample of the instant's
    lane, the offset in 1/64 sample is clamped to +-2 samples, and its
    fraction carries into the next sample."""
    offset = min(max(int(offset), -oc.OFFSET_MAX), oc.OFFSET_MAX)
    whole = offset >> 6
    total = mu_code + (offset & 63)
    p = base + whole + (total >> 6)
    return equalized[p - 1: p + 3], total & 63


def joint_output(history, taps, k):
    """y_k from the two readers' samples of the sector, zero outside it."""
    acc = 0
    for reader in range(2):
        for i in range(oc.JEQ_TAPS):
            j = k - (i - oc.JEQ_TAPS // 2)
            if 0 <= j < len(history[reader]):
                acc += int(taps[reader][i]) * history[reader][j]
    return int(sat((acc + 128) >> 8, 10))


class FixedLoop:
    """One sector through NCO, Farrow, joint equalizer (two readers), slicer,
    detector and loop filter.

    This covers bypass mode with the front-end loops off and unit gain, as
    the target bench programs it. The NCO runs ahead of the slicer by the
    joint equalizer's two bauds of look-ahead, which the loop delay of 12
    beats allows.
    """

    def __init__(self, sector, widths=None, start_phase=0, readers=None):
        self.widths = dict(DEFAULT_WIDTHS)
        if widths:
            self.widths.update(widths)
        self.sector = sector
        self.fields = sector["fields"]
        self.start_phase = start_phase
        self.readers = sector.get("readers", 1) if readers is None else readers

    def run(self, equalized=None, first_beat=0, last_beat=None, ideal_times=None):
        w = self.widths
        fields = self.fields
        sector = self.sector
        frac = w["frac"]
        one = 1 << frac
        eight = 8 * one
        guard = one >> 6
        step_min = (oc.STEP_MIN * one) >> oc.FRAC_W
        step_max = (oc.STEP_MAX * one) >> oc.FRAC_W
        two = self.readers > 1
        if equalized is None:
            equalized = equalizer(front_end(sector["samples"], w), fields["taps"], w)
        streams = [equalized]
        if two:
            streams.append(equalizer(front_end(sector["samples1"], w), fields["taps"], w))
        origin = 8 * sector["adc_first"]
        end_beat = sector["adc_first"] + len(sector["samples"]) // 8 - 1
        if last_beat is None:
            last_beat = end_beat - 1
        step_zone = (fields["step"] * one) >> oc.FRAC_W
        if w["itp"] != 10:
            raise ValueError("the loop model runs at the 10-bit interpolator output only")
        g0, g1, g2 = (int(v) for v in fields["target"])
        ted_shift = w["ted_shift"]
        delay = oc.LOOP_DELAY_2R if two else oc.LOOP_DELAY
        ahead = 2 if two else 0
        offsets = fields.get("offsets", [0, 0])

        nco = {"phase": self.start_phase, "carry": 0, "step": step_zone, "baud": 0, "tracking": False, "next": first_beat}
        pending = {}
        beats = {}
        history = [[], []]

        def advance():
            """Instants of the next NCO beat, then its phase update."""
            beat = nco["next"]
            use = step_zone if beat == first_beat else nco["step"]
            instants = []
            while len(instants) < 8 and nco["phase"] + len(instants) * use < eight:
                instants.append(nco["phase"] + len(instants) * use)
            if beat >= end_beat:
                instants_out = []
            else:
                instants_out = instants
            if not nco["tracking"] and nco["baud"] >= fields["handoff"]:
                nco["tracking"] = True
            first_baud = nco["baud"]
            slots = []
            for c in instants_out:
                lane = c >> frac
                mu_code = (c >> (frac - w["mu"])) & ((1 << w["mu"]) - 1)
                base = 8 * beat + lane - origin
                if two:
                    z = []
                    for reader in range(2):
                        window, mu_reader = offset_window(streams[reader], base, mu_code, offsets[reader])
                        z.append(farrow(window, mu_reader, w))
                        history[reader].append(z[-1])
                else:
                    z = [farrow(streams[0][base - 1: base + 3], mu_code, w)]
                slots.append((c, z, nco["baud"]))
                nco["baud"] += 1
            beats[beat] = (slots, nco["tracking"], first_baud)

            adjust, delta = pending.pop(beat, (0, 0))
            value = instants[-1] + use - eight + adjust + (0 if beat == first_beat else nco["carry"])
            nco["phase"] = min(max(value, 0), eight - use - guard)
            nco["carry"] = int(sat(value - nco["phase"], frac + 4))
            nco["step"] = min(max(use + delta, step_min), step_max)
            nco["next"] = beat + 1

        prev_a = [-1, -1]
        prev_z = None
        prev_d = None
        times = []
        samples = []
        decisions = []
        stream = []
        for beat in range(first_beat, last_beat):
            while nco["next"] <= beat + ahead:
                advance()
            slots, beat_tracking, first_baud = beats.pop(beat)
            total = 0
            for c, z, k in slots:
                y = joint_output(history, fields["jeq"], k) if two else z[0]
                th = g1 * prev_a[0] + g2 * prev_a[1]
                a = 1 if y - th >= 0 else -1
                d = g0 * a + g1 * prev_a[0] + g2 * prev_a[1]
                if prev_z is not None:
                    total += y * prev_d - prev_z * d
                prev_z, prev_d = y, d
                prev_a = [a, prev_a[0]]
                times.append(8 * beat + c / one)
                samples.append(y)
                decisions.append(1 if a > 0 else 0)
                stream.append(stream_sample(y, w))

            # Loop filter, result used nine beats later (twelve with two readers)
            ted_sum = int(sat(total >> ted_shift, w["ted"]))
            gear = 0 if first_baud < fields["gear1"] else (1 if first_baud < fields["gear2"] else 2)
            kp, ki = fields["shifts"][gear]
            adjust = int(sat((ted_sum << (frac - 6)) >> kp, frac + 4))
            delta = int(sat((ted_sum << (frac - 16)) >> ki if frac >= 16 else ted_sum >> (16 - frac + ki), 16))
            pending[beat + delay] = (adjust, delta) if beat_tracking else (0, 0)

        return {
            "times": np.array(times),
            "samples": np.array(samples, dtype=np.int64),
            "bits": np.array(decisions, dtype=np.int64),
            "stream": np.array(stream, dtype=np.int64),
        }


def stream_sample(z, w):
    """sat(round(z / 4)) at the nominal widths; other widths keep the scale."""
    shift = 2 + (w["itp"] - 10) - (w["stream"] - 8)
    return int(sat(round_shift(z, shift), w["stream"]))


def stream_to_z(stream, w):
    """Stream samples back in units of the nominal 10-bit interpolator output."""
    return np.asarray(stream, dtype=float) * 2.0 ** (10 - w["stream"])


def ideal_path(sector, delay, widths=None):
    """Fixed-point datapath sampled at the true instants, for the word-length study."""
    w = dict(DEFAULT_WIDTHS)
    if widths:
        w.update(widths)
    equalized = equalizer(front_end(sector["samples"], w), sector["fields"]["taps"], w)
    param = sector["param"]
    origin = 8 * sector["adc_first"]
    times = sector["instants"] - 8.0 * param["start_beat"] + delay - origin
    scale = 1 << w["mu"]
    out = []
    for t in times:
        base = int(np.floor(t))
        mu_code = int(np.floor((t - base) * scale))
        if base < 1 or base + 3 > len(equalized):
            out.append(0)
            continue
        out.append(stream_sample(farrow(equalized[base - 1: base + 3], mu_code, w), w))
    return stream_to_z(out, w)
