"""Bit-true copy of the datapath formats, with the widths as parameters."""

import numpy as np

import ous_acq as oa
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


LMS_EN = 1 << 8
LMS_ACC_W = 16
LMS_FRAC_W = 6
LMS_DELAY = 32
LMS_DELAY_2R = LMS_DELAY + 3


class Equalizer:
    """The equalizer beat by beat with sign-sign LMS, at the nominal widths.

    The start beat loads the accumulators with the zone's taps times 2^6.
    The update from NCO beat u, taken from its slot 0, is made before the
    equalizer takes beat u + 32, so it first shapes that beat's outputs.
    """

    def __init__(self, front, taps, fse_ctrl, origin, widths):
        if widths != DEFAULT_WIDTHS:
            raise ValueError("LMS runs at the nominal widths only")
        self.front = np.asarray(front, dtype=np.int64)
        self.origin = origin
        self.acc = [int(t) << LMS_FRAC_W for t in taps]
        self.main = fse_ctrl & 15
        self.shift = (fse_ctrl >> 12) & 15
        self.out = equalizer(self.front, taps, widths)
        self.done = None
        self.pending = {}
        self.updates = 0

    def taps(self):
        return [a >> LMS_FRAC_W for a in self.acc]

    def start(self, beat):
        """Beats from the start beat on are computed here, beat by beat."""
        self.done = beat

    def ready(self, beat):
        """Outputs of every beat up to and including this one."""
        while self.done <= beat:
            x = self.done
            update = self.pending.pop(x, None)
            if update is not None:
                self._apply(*update)
            taps = self.taps()
            for lane in range(8):
                n = 8 * x + lane - self.origin
                if n < 0 or n >= len(self.front):
                    continue
                total = 0
                for m in range(16):
                    if n - m >= 0:
                        total += taps[m] * int(self.front[n - m])
                self.out[n] = int(sat(round_shift(total, 8), 10))
            self.done += 1

    def update(self, beat, lane, mu_code, z, d, delay=LMS_DELAY, invert=False):
        """Queue the update from slot 0 of NCO beat `beat`.

        With two readers `lane` is the reader's own window lane (-2 .. 9),
        the joint output's error arrives `delay` = 35 beats ahead, and a
        reader whose centre joint tap is negative adapts on the inverted sign.
        """
        error_sign = 1 if z - d >= 0 else -1
        self.pending[beat + delay] = (8 * beat + lane - self.origin, mu_code, -error_sign if invert else error_sign)

    def _apply(self, n, mu_code, error_sign):
        v = self.front
        for m in range(16):
            if m == self.main:
                continue
            v0 = int(v[n - m])
            v1 = int(v[n - m + 1])
            regressor = 64 * v0 + mu_code * (v1 - v0)
            sign = 1 if regressor >= 0 else -1
            self.acc[m] = int(sat(self.acc[m] - error_sign * sign * (1 << self.shift), LMS_ACC_W))
        self.updates += 1


def offset_window(equalized, base, mu_code, offset):
    """Window and mu of one reader's bank: base is the sample of the instant's
    lane, the offset in 1/64 sample is clamped to +-2 samples, and its
    fraction carries into the next sample."""
    offset = min(max(int(offset), -oc.OFFSET_MAX), oc.OFFSET_MAX)
    whole = offset >> 6
    total = mu_code + (offset & 63)
    p = base + whole + (total >> 6)
    return equalized[p - 1: p + 3], total & 63


def reader_lane(lane, mu_code, offset):
    """Lane of a reader's window, L = i + I + c (-2 .. 9), for its regressor."""
    offset = min(max(int(offset), -oc.OFFSET_MAX), oc.OFFSET_MAX)
    return lane + (offset >> 6) + ((mu_code + (offset & 63)) >> 6)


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
    """One sector through acquisition, NCO, Farrow, joint equalizer (two
    readers), slicer, detector and loop filter.

    This covers the front-end loops off, unit gain and no hold, as the target
    bench programs it. With two readers the NCO runs ahead of the slicer by
    the joint equalizer's two bauds of look-ahead, which the loop delay of 12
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
        self.acquisition = None

    def run(self, equalized=None, first_beat=0, last_beat=None, ideal_times=None, aided=None):
        w = self.widths
        sector = self.sector
        fields = self.fields
        frac = w["frac"]
        one = 1 << frac
        eight = 8 * one
        step_min = (oc.STEP_MIN * one) >> oc.FRAC_W
        step_max = (oc.STEP_MAX * one) >> oc.FRAC_W
        two = self.readers > 1
        origin = 8 * sector["adc_first"]
        fse_ctrl = int(sector.get("zone", [0] * 32)[12])
        adapt = []
        if equalized is None and fse_ctrl & LMS_EN:
            for key in ("samples", "samples1")[:2 if two else 1]:
                adapt.append(Equalizer(front_end(sector[key], w), fields["taps"], fse_ctrl, origin, w))
                adapt[-1].start(first_beat)
            streams = [unit.out for unit in adapt]
        else:
            if equalized is None:
                equalized = equalizer(front_end(sector["samples"], w), fields["taps"], w)
            streams = [equalized]
            if two:
                streams.append(equalizer(front_end(sector["samples1"], w), fields["taps"], w))
        # Beats before the start beat leave the equalizer through the taps in
        # force before it, which are the reset value 0, because the target
        # bench resets the block ahead of every sector. An offset reader reads
        # the last lanes of that beat.
        if not adapt:
            streams = [np.array(stream, copy=True) for stream in streams]
        for stream in streams:
            stream[:max(0, 8 * first_beat - origin)] = 0
        equalized = streams[0]
        end_beat = sector["adc_first"] + len(sector["samples"]) // 8 - 1
        if last_beat is None:
            last_beat = end_beat - 1
        step_zone = (min(max(fields["step"], oc.STEP_MIN), oc.STEP_MAX) * one) >> oc.FRAC_W
        if w["itp"] != 10:
            raise ValueError("the loop model runs at the 10-bit interpolator output only")
        g0, g1, g2 = (int(v) for v in fields["target"])
        ted_shift = w["ted_shift"]
        delay = oc.LOOP_DELAY_2R if two else oc.LOOP_DELAY
        ahead = 2 if two else 0
        offsets = fields.get("offsets", [0, 0])
        centre_negative = [int(fields["jeq"][r][2]) < 0 for r in range(2)] if two else [False]

        # Acquisition is feed-forward, so its decision is known ahead of the NCO
        self.acquisition = None
        decision_beat = None
        if not fields["bypass"]:
            unit = oa.Acquisition(fields, oc.STEP_MIN, oc.STEP_MAX, self.readers)
            start22 = (self.start_phase << oc.FRAC_W) >> frac
            self.acquisition = unit.decide(equalized, -origin, len(equalized) + origin, start22,
                                           second=streams[1] if two else None)
            decision_beat = self.acquisition["beat"]
        handoff = self.acquisition is not None and self.acquisition["outcome"] == "handoff"

        # The frequency limit holds loop updates of the step within L of the
        # step at the start of tracking, which is the zone step or S_a
        limit_on = fields.get("freq_limit_on", 0)
        limit = rescale(fields.get("freq_limit", 0), frac)
        nco = {"phase": self.start_phase, "step": step_zone, "reference": step_zone, "baud": 0, "delivered": 0,
               "epoch": 0, "tracking": False, "next": first_beat}
        pending = {}
        beats = {}
        beat_steps = {}
        history = [[], []]

        def advance():
            """Instants of the next NCO beat, then its phase and step update.

            The adjustment moves the next instant whole: before the next beat
            it is one more instant of this beat. The hand-off jump does the
            same where a lane is free for it and otherwise skips that baud
            (m = +1), and one so late that the next beat would hold a single
            instant repeats a baud (m = -1). The baud index follows the baud
            served.
            """
            beat = nco["next"]
            active = beat < end_beat
            use = step_zone if beat == first_beat else nco["step"]
            instants = []
            while len(instants) < 8 and nco["phase"] + len(instants) * use < eight:
                instants.append(nco["phase"] + len(instants) * use)
            adjust, delta = pending.pop(beat, (0, 0))
            if not active:
                adjust, delta = 0, 0
            adjust = int(sat(adjust, frac - 2))
            hand = handoff and beat == decision_beat
            if hand:
                adjust = rescale(self.acquisition["jump"], frac)
            value = instants[-1] + use - eight + adjust
            wrap = 0
            if hand:
                estimate = rescale(self.acquisition["step"], frac)
                if value >= eight - estimate:
                    wrap = -1
                    nco["phase"] = value - estimate
                elif value >= 0:
                    nco["phase"] = value
                else:
                    if len(instants) <= 6 and (eight + value) >> frac > instants[-1] >> frac:
                        instants.append(eight + value)
                        self.acquisition["moved"] = nco["delivered"] + len(instants) - 1
                    else:
                        wrap = 1
                    nco["phase"] = value + estimate
                self.acquisition["wrap"] = wrap
                self.acquisition["aimed"] = 8 * beat + (eight + value) / one
            elif value < 0:
                instants.append(eight + value)
                nco["phase"] = value + use
            else:
                nco["phase"] = value

            if self.acquisition is None:
                nco["tracking"] = nco["tracking"] or nco["baud"] >= fields["handoff"]
            else:
                nco["tracking"] = decision_beat is not None and beat > decision_beat
            first_baud = nco["baud"]
            for unit in adapt:
                unit.ready(beat + 1)
            slots = []
            for c in instants if active else []:
                lane = c >> frac
                mu_code = (c >> (frac - w["mu"])) & ((1 << w["mu"]) - 1)
                base = 8 * beat + lane - origin
                if two:
                    z = []
                    place = []
                    for reader in range(2):
                        window, mu_reader = offset_window(streams[reader], base, mu_code, offsets[reader])
                        z.append(farrow(window, mu_reader, w))
                        history[reader].append(z[-1])
                        place.append((reader_lane(lane, mu_code, offsets[reader]), mu_reader))
                else:
                    z = [farrow(streams[0][base - 1: base + 3], mu_code, w)]
                    place = [(lane, mu_code)]
                slots.append((c, place, z, nco["delivered"]))
                nco["baud"] += 1
                nco["delivered"] += 1
            nco["baud"] += wrap
            beats[beat] = (slots, nco["tracking"], first_baud, nco["epoch"])

            if hand:
                nco["step"] = rescale(self.acquisition["step"], frac)
                nco["reference"] = nco["step"]
                nco["epoch"] += 1
            elif active:
                wanted = use + delta
                if limit_on:
                    wanted = min(max(wanted, nco["reference"] - limit), nco["reference"] + limit)
                nco["step"] = min(max(wanted, step_min), step_max)
            beat_steps[beat] = nco["step"]
            nco["next"] = beat + 1

        prev_a = [-1, -1]
        prev_z = None
        prev_d = None
        prev_epoch = 0
        times = []
        stamps = []
        bauds = []
        baud_beats = []
        tracks = []
        epochs = []
        samples = []
        decisions = []
        stream = []
        for beat in range(first_beat, last_beat):
            while nco["next"] <= beat + ahead:
                advance()
            slots, beat_tracking, first_baud, epoch = beats.pop(beat)
            total = 0
            for slot, (c, place, z, k) in enumerate(slots):
                y = joint_output(history, fields["jeq"], k) if two else z[0]
                th = g1 * prev_a[0] + g2 * prev_a[1]
                # Decision-aided runs take the written level of the baud from
                # `aided`, a function of the instant, in place of the slicer
                a = aided(8 * beat + c / one) if aided else (1 if y - th >= 0 else -1)
                d = g0 * a + g1 * prev_a[0] + g2 * prev_a[1]
                if prev_z is not None and prev_epoch == epoch:
                    total += y * prev_d - prev_z * d
                prev_z, prev_d, prev_epoch = y, d, epoch
                prev_a = [a, prev_a[0]]
                if adapt and slot == 0 and beat_tracking and first_baud >= fields["gear1"]:
                    for reader, unit in enumerate(adapt):
                        unit.update(beat, place[reader][0], place[reader][1], y, d, LMS_DELAY_2R if two else LMS_DELAY,
                                    centre_negative[reader])
                times.append(8 * beat + c / one)
                stamps.append(512 * beat + (c >> (frac - 6)))
                bauds.append(first_baud + slot)
                baud_beats.append(beat)
                tracks.append(int(beat_tracking))
                epochs.append(epoch)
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

        # The unit shows the step register beside the slots of the beat
        # three beats older than the one the NCO works on
        last = last_beat - 1
        steps = [beat_steps[min(b + 3, last)] for b in baud_beats]
        return {
            "lms_updates": adapt[0].updates if adapt else 0,
            "times": np.array(times),
            "stamps": np.array(stamps, dtype=np.int64),
            "bauds": np.array(bauds, dtype=np.int64),
            "steps": np.array(steps, dtype=np.int64),
            "epochs": np.array(epochs, dtype=np.int64),
            "acquisition": self.acquisition,
            "tracking": np.array(tracks, dtype=np.int64),
            "samples": np.array(samples, dtype=np.int64),
            "bits": np.array(decisions, dtype=np.int64),
            "stream": np.array(stream, dtype=np.int64),
        }


def rescale(value, frac):
    """A 2^-22 sample quantity in units of 2^-frac."""
    return value << (frac - oc.FRAC_W) if frac >= oc.FRAC_W else value >> (oc.FRAC_W - frac)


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
