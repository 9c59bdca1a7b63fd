"""Shared pieces of the model harness: zone design, sector lists and dumps."""

import math
import os
import re

import numpy as np
from scipy import linalg

LANES = 8
FRAC_W = 22
ONE = 1 << FRAC_W
FSE_TAPS = 16
TAP_MAX = 511
TAP_MIN = -512
TAP_SCALE = 256.0
FE_SCALE = 4.0
STEP_MIN = 0x4A4925
# The include file's 24'h3C0000 reads as 0.9375 sample in 2.22, below STEP_MIN,
# so we take the 3.75 samples per baud it evidently stands for
STEP_MAX = 0xF00000

ADC_RATE_GHZ = 8.0 / 3.0

# Acquisition: the longest window the datapath specification allows, 112
# bauds of 16-baud blocks from baud 0, paired at a lag of 4 blocks, about
# half the block count, and the deadline at baud 120. The bench puts the
# equalized preamble in place from baud 0, so no settle is needed. The
# magnitude floor sits well below what a clean preamble gives at OSR 1.25,
# the weakest case, and far above noise alone at 16 dB.
ACQ_SETTLE = 0
ACQ_WINDOW = 112
ACQ_BLOCK_CODE = 2
ACQ_LAG = 4
ACQ_DEADLINE = 120
ACQ_MIN_MAGNITUDE = 10
SYNC_PATTERN = 0x5A3CF00D

# Second reader: offsets in 1/64 sample, joint taps with JEQ_ONE as unity
OFFSET_UNIT = 64
OFFSET_MAX = 128
JEQ_TAPS = 5
JEQ_ONE = 256

# NCO beats from a beat's bauds to the NCO beat its loop result reaches
LOOP_DELAY = 9
LOOP_DELAY_2R = 12

# The TED gain and the loop gains below are set for these loop bandwidths
# (the fraction of a phase error removed per NCO beat in each gear).
GEAR_ALPHA = (1.0 / 8, 1.0 / 8, 1.0 / 16)
INTEGRAL_RATIO = 1.0 / 8


class ParseError(Exception):
    pass


def lorentz(t, pw50):
    return 1.0 / (1.0 + (2.0 * t / pw50) ** 2)


def bit_response(t, period, pw50):
    return 0.5 * (lorentz(t, pw50) - lorentz(t - period, pw50))


def bit_response_slope(t, period, pw50):
    step = 1e-4
    return (bit_response(t + step, period, pw50) - bit_response(t - step, period, pw50)) / (2 * step)


def noise_variance(peak, snr_db, spb):
    """Per-sample noise variance at the ADC for the peak SNR in fb/2."""
    return peak * peak / 10.0 ** (snr_db / 10.0) * spb


# Target forms of the zone design. Each keeps g0 at 1 before scaling. "whole"
# adds the DC null and picks the decision delay by the error over the whole
# target's energy, "monic-null" adds the DC null and picks it by the error
# against g0 alone, which is the slicer's margin, and "monic" drops the null.
# The harness takes the monic form because its slicer errs least and its
# sectors slip least (make study-bounds, make targets-full TGT_DESIGN=...).
TARGET_FORMS = ("whole", "monic-null", "monic")
TARGET_FORM = "monic"


def design_equalizer(osr, pw50_t, peak, snr_db, delays=None, form=None):
    """MMSE 16-tap FSE and 3-tap target with g0 as reference.

    The FSE is treated as a continuous filter on the readback, so the design
    holds at every sampling phase. Returns the delay (samples), the target
    and the taps, both scaled so that the largest tap is 500/256.
    """
    form = TARGET_FORM if form is None else form
    if form not in TARGET_FORMS:
        raise ValueError("unknown target form %r" % form)
    period = osr
    pw50 = pw50_t * osr
    sigma2 = noise_variance(peak, snr_db, osr)
    bits = np.arange(-400, 400)
    taps = np.arange(FSE_TAPS)
    if form == "monic":
        constraint = np.array([[1.0, 0.0, 0.0]])
        rhs = np.array([1.0])
    else:
        constraint = np.array([[1.0, 0.0, 0.0], [1.0, 1.0, 1.0]])
        rhs = np.array([1.0, 0.0])
    if delays is None:
        delays = np.arange(2.0, 14.0, 0.125)
    best = None
    for delay in delays:
        resp = FE_SCALE * peak * bit_response(delay - taps[:, None] + bits[None, :] * period, period, pw50)
        corr = resp @ resp.T + FE_SCALE**2 * (sigma2 + 1.0 / 12.0) * np.eye(FSE_TAPS)
        cross = np.stack([FE_SCALE * peak * bit_response(delay - taps + i * period, period, pw50) for i in range(3)], 1)
        error = np.eye(3) - cross.T @ linalg.solve(corr, cross, assume_a="pos")
        inv = np.linalg.inv(error)
        target = inv @ constraint.T @ np.linalg.solve(constraint @ inv @ constraint.T, rhs)
        mse = target @ error @ target
        if form == "whole":
            mse /= target @ target
        if best is None or mse < best[0]:
            best = (mse, delay, target, linalg.solve(corr, cross @ target, assume_a="pos"))
    _, delay, target, coef = best
    scale = 500.0 / TAP_SCALE / np.abs(coef).max()
    return delay, target * scale, coef * scale


def design_error(osr, pw50_t, peak, snr_db, delay, target):
    """Mean-square error of the equalizer against the target at one delay,
    over g0 squared, for the unscaled design (g0 = 1)."""
    period = osr
    pw50 = pw50_t * osr
    sigma2 = noise_variance(peak, snr_db, osr)
    bits = np.arange(-400, 400)
    taps = np.arange(FSE_TAPS)
    target = np.asarray(target, dtype=float) / float(target[0])
    resp = FE_SCALE * peak * bit_response(delay - taps[:, None] + bits[None, :] * period, period, pw50)
    corr = resp @ resp.T + FE_SCALE**2 * (sigma2 + 1.0 / 12.0) * np.eye(FSE_TAPS)
    cross = np.stack([FE_SCALE * peak * bit_response(delay - taps + i * period, period, pw50) for i in range(3)], 1)
    error = np.eye(3) - cross.T @ linalg.solve(corr, cross, assume_a="pos")
    return float(target @ error @ target)


def ted_gain(osr, pw50_t, peak, delay, target, coef, preamble=False):
    """Mean Mueller-Muller output per baud per sample of late timing.

    Random data by default; with preamble set, the 2T pattern, whose gain
    is about 2.5 times larger.
    """
    period = osr
    pw50 = pw50_t * osr
    taps = np.arange(FSE_TAPS)

    def slope(lag):
        return FE_SCALE * peak * np.sum(coef * bit_response_slope(delay - taps + lag * period, period, pw50))

    if not preamble:
        return sum(target[i] * (slope(1 + i) - slope(i - 1)) for i in range(3))
    lags = np.arange(-200, 201)
    slopes = np.array([slope(lag) for lag in lags])
    total = 0.0
    for k in range(4):
        levels = np.where(((k - lags) % 4) < 2, 1.0, -1.0)
        now = np.sum(levels * slopes)
        before = np.sum(np.where(((k - 1 - lags) % 4) < 2, 1.0, -1.0) * slopes)

        def ideal(j):
            return sum(target[i] * (1.0 if ((j - i) % 4) < 2 else -1.0) for i in range(3))

        total += now * ideal(k - 1) - before * ideal(k)
    return total / 4.0


def signed_field(value, width):
    return int(value) & ((1 << width) - 1)


def loop_shifts(gains, spb):
    """kp and ki shifts per gear for the bandwidths of GEAR_ALPHA."""
    bauds = LANES / spb
    shifts = []
    for alpha, gain in zip(GEAR_ALPHA, gains):
        base = abs(gain) * bauds / 64.0
        kp = int(round(math.log2(base / alpha) - 6))
        beta = alpha * alpha * INTEGRAL_RATIO
        ki = int(round(math.log2(base * bauds / beta) - 16))
        shifts.append((min(max(kp, 0), 31), min(max(ki, 0), 31)))
    return shifts


def target_reference(target):
    """45 degrees plus arg G(e^-j pi/2), modulo 90, in 2^-16 of a quarter turn."""
    response = sum(target[i] * np.exp(-1j * np.pi / 2 * i) for i in range(3))
    degrees = (45.0 + math.degrees(math.atan2(response.imag, response.real))) % 90.0
    return int(round(degrees / 90.0 * 65536)) & 0xFFFF


def preamble_phase(osr, pw50_t, taps, delay):
    """Phase of the equalized preamble's fundamental at a true baud instant, in quarter turns.

    The fundamental sits at a quarter of the baud rate. The readback's bit
    response there is half the Lorentzian's spectrum times 1 - e^(-j pi/2),
    the equalizer adds its own response, and the true instant lies `delay`
    samples after the bit's.
    """
    pw50 = pw50_t * osr
    f0 = 1.0 / (4.0 * osr)
    m = np.arange(len(taps))
    equalizer = np.sum(np.asarray(taps, dtype=float) * np.exp(-2j * np.pi * f0 * m))
    lorentz = math.pi * pw50 / 2.0 * math.exp(-math.pi * pw50 * f0)
    response = 0.5 * lorentz * (1.0 - np.exp(-2j * np.pi * f0 * osr)) * equalizer * np.exp(2j * np.pi * f0 * delay)
    return (0.5 + 2.0 / math.pi * np.angle(response)) % 1.0


def demodulator_offset(rstep, settle, window, block_code, shift=0):
    """Mean angle of the demodulator's table against the exact position over the window, in quarter turns.

    The angle is truncated to 1/64 baud and the table is read at the middle
    of each step, so a sample that sits on a step boundary is turned half a
    step too far. `shift` is a reader's offset angle in 2^-24 baud.
    """
    lb = min(block_code, 2) + 2
    span = ((window >> lb) << lb) + settle
    x = np.arange(int(span * (1 << 24) // max(rstep, 1)) + 2, dtype=np.int64)
    position = x * rstep
    v = (position >> 24) - settle
    inside = (v >= 0) & (v < ((window >> lb) << lb))
    fraction = ((position[inside] - shift) & ((1 << 18) - 1)) / float(1 << 18)
    return float(np.mean(0.5 - fraction)) / 64.0 if inside.any() else 0.0


def acq_reference(osr, pw50_t, taps, delay, step, rstep, settle, window, block_code, readers=None):
    """ACQ_REF in 2^-16 of a quarter turn.

    The preamble's phase at a true instant, less the demodulator's mean
    offset, plus half a step of mu, because the interpolator truncates mu and
    so samples up to 1/64 sample early. `readers` lists (amplitude, joint
    response at the preamble frequency, offset in 1/64 sample) per reader.
    """
    phase = preamble_phase(osr, pw50_t, taps, delay)
    if readers is None:
        offset = demodulator_offset(rstep, settle, window, block_code)
    else:
        weights = [gain * complex(*response) for gain, response, _ in readers]
        phase += 2.0 / math.pi * np.angle(sum(weights))
        shares = [abs(w) for w in weights]
        offset = sum(share * demodulator_offset(rstep, settle, window, block_code, (o * rstep) >> 6)
                     for share, (_, _, o) in zip(shares, readers)) / max(sum(shares), 1e-12)
    ref = phase - offset + ONE / (128.0 * step)
    return int(round((ref % 1.0) * 65536)) & 0xFFFF


def design_joint(osr, pw50_t, peak, snr_db, delay, target, coef, gains):
    """2x5 joint equalizer by minimum mean-square error on the readers'
    baud-rate equalizer outputs.

    Each reader's FSE output at the baud instants is its amplitude times the
    common equalized response plus noise of its own, coloured by the FSE.
    The noise correlation at a lag of j bauds is taken from the FSE's
    autocorrelation at j times the OSR samples, interpolated linearly.
    Returns the taps in units of 1/JEQ_ONE, reader by reader, m = -2 .. 2.
    """
    period = osr
    pw50 = pw50_t * osr
    sigma2 = noise_variance(peak, snr_db, osr) + 1.0 / 12.0
    taps = np.arange(FSE_TAPS)
    lags = np.arange(-60, 61)
    resp = np.array([FE_SCALE * peak * np.sum(coef * bit_response(delay - taps + lag * period, period, pw50)) for lag in lags])
    auto = np.array([np.sum(coef[: FSE_TAPS - d] * coef[d:]) for d in range(FSE_TAPS)])

    def noise(lag_samples):
        lag = abs(lag_samples)
        low = int(np.floor(lag))
        if low >= FSE_TAPS - 1:
            return 0.0
        frac = lag - low
        return FE_SCALE**2 * sigma2 * ((1.0 - frac) * auto[low] + frac * auto[low + 1])

    half = JEQ_TAPS // 2
    size = 2 * JEQ_TAPS
    corr = np.zeros((size, size))
    cross = np.zeros(size)
    centre = len(lags) // 2
    for a in range(size):
        ra, ma = divmod(a, JEQ_TAPS)
        ma -= half
        for b in range(size):
            rb, mb = divmod(b, JEQ_TAPS)
            mb -= half
            shift = mb - ma
            ra_resp = resp[max(0, -shift): len(resp) - max(0, shift)]
            rb_resp = resp[max(0, shift): len(resp) - max(0, -shift)]
            corr[a, b] = gains[ra] * gains[rb] * np.sum(ra_resp * rb_resp)
            if ra == rb:
                corr[a, b] += noise((mb - ma) * period)
        cross[a] = gains[ra] * sum(target[i] * resp[centre + i - ma] for i in range(3))
    weights = linalg.solve(corr, cross, assume_a="pos")
    codes = np.clip(np.round(weights * JEQ_ONE), -512, 511).astype(np.int64)
    return codes.reshape(2, JEQ_TAPS)


def handoff_count(rstep, step, settle, window, block_code, late):
    """Nominal bauds before the beat after the hand-off, as the unit counts them against the deadline.

    The window ends on the beat that holds the last sample of its last
    block, and the hand-off comes on that beat, or `late` beats after it,
    but never before beat 8.
    """
    lb = min(block_code, 2) + 2
    end = settle + ((window >> lb) << lb)
    last = -(-(end << 24) // rstep) - 1
    beat = max(8, last // 8 + late)
    phase, count = 0, 0
    for _ in range(beat + 1):
        n = sum(1 for j in range(8) if phase + j * step < 8 * ONE)
        count += n
        phase += n * step - 8 * ONE
    return count


def two_reader_window(rstep, settle):
    """Longest window of whole blocks whose two-reader hand-off, a beat after
    the window, still meets the deadline, and the lag of about half its blocks.

    The first baud that the new timing serves can be one past the count, when
    the jump skips a preamble baud (m = +1), so the count must stay below the
    deadline.
    """
    step = max(min(-(-(1 << 46) // rstep), STEP_MAX), STEP_MIN)
    block = 4 << min(ACQ_BLOCK_CODE, 2)
    window = ACQ_WINDOW
    while window > 2 * block and handoff_count(rstep, step, settle, window, ACQ_BLOCK_CODE, 1) + 1 > ACQ_DEADLINE:
        window -= block
    return window, min(ACQ_LAG, (window // block + 1) // 2)


def make_zone(osr_milli, pw50_centi, peak, snr_db, handoff, gears, step_ratio=1.0, bypass=False, acq=None,
              offsets=(0, 0), gains=None, form=None):
    """The 32 zone words of one sector and the design facts the model needs.

    With reader amplitudes in gains, the joint taps are the 2x5 design for
    them; otherwise reader 0 passes alone.
    """
    osr = osr_milli / 1000.0
    delay, target, coef = design_equalizer(osr, pw50_centi / 100.0, peak, snr_db, form=form)
    tap_codes = np.clip(np.round(coef * TAP_SCALE), TAP_MIN, TAP_MAX).astype(int)
    target_codes = np.clip(np.round(target), -512, 511).astype(int)
    jeq = None
    if gains is not None:
        jeq = design_joint(osr, pw50_centi / 100.0, peak, snr_db, delay, target_codes, tap_codes / TAP_SCALE, gains)
    gain = ted_gain(osr, pw50_centi / 100.0, peak, delay, target_codes, tap_codes / TAP_SCALE)
    gain_preamble = ted_gain(osr, pw50_centi / 100.0, peak, delay, target_codes, tap_codes / TAP_SCALE, True)
    shifts = loop_shifts((gain_preamble, gain_preamble, gain), osr)
    step = int(round(osr * step_ratio * ONE))
    words = [0] * 32
    words[0] = step
    words[1] = min(int(math.floor((1 << 46) / step + 0.5)), (1 << 24) - 1)
    gref = int(round(FE_SCALE * peak * 0.6)) & 0xFF
    words[2] = gref | (4 << 8) | (8 << 12) | (1 << 16)
    words[3] = 0x100
    for i in range(8):
        words[4 + i] = signed_field(tap_codes[2 * i], 10) | (signed_field(tap_codes[2 * i + 1], 10) << 16)
    words[12] = int(np.argmax(np.abs(tap_codes)))
    words[13] = signed_field(target_codes[0], 10) | (signed_field(target_codes[1], 10) << 10) | (signed_field(target_codes[2], 10) << 20)
    loop = 0
    for gear, (kp, ki) in enumerate(shifts):
        loop |= (kp | (ki << 5)) << (10 * gear)
    words[14] = loop
    words[15] = (gears[0] & 0xFFFF) | ((gears[1] & 0xFFFF) << 16)
    words[16] = (handoff & 0xFFFF) | (int(bypass) << 16)
    settle, window, lag = acq if acq else (ACQ_SETTLE, ACQ_WINDOW, ACQ_LAG)
    if gains is not None and not acq:
        window, lag = two_reader_window(words[1], settle)
    words[17] = settle | (window << 8) | (ACQ_BLOCK_CODE << 16) | (lag << 18)
    words[18] = ACQ_DEADLINE | (ACQ_MIN_MAGNITUDE << 16)
    readers = None
    if gains is not None:
        readers = []
        for r in range(2):
            w = [int(v) for v in jeq[r]]
            offset = min(max(int(offsets[r]), -OFFSET_MAX), OFFSET_MAX)
            readers.append((gains[r], (w[2] - w[0] - w[4], w[1] - w[3]), offset))
    words[19] = acq_reference(osr, pw50_centi / 100.0, tap_codes, delay, words[0] & 0xFFFFFF, words[1], settle, window,
                              ACQ_BLOCK_CODE, readers)
    words[20] = signed_field(offsets[0], 9) | (signed_field(offsets[1], 9) << 16)
    if jeq is None:
        jeq = np.zeros((2, JEQ_TAPS), dtype=np.int64)
        jeq[0, JEQ_TAPS // 2] = JEQ_ONE
    for m in range(JEQ_TAPS):
        words[21 + m] = signed_field(jeq[0][m], 10) | (signed_field(jeq[1][m], 10) << 16)
    design = {
        "delay": float(delay),
        "target": target_codes,
        "taps": tap_codes,
        "ted_gain": float(gain),
        "shifts": shifts,
    }
    return words, design


def zone_fields(words):
    """Decode the zone words the models use."""

    def signed(value, width):
        value &= (1 << width) - 1
        return value - (1 << width) if value >> (width - 1) else value

    taps = []
    for i in range(8):
        taps.append(signed(words[4 + i], 10))
        taps.append(signed(words[4 + i] >> 16, 10))
    target = [signed(words[13] >> (10 * i), 10) for i in range(3)]
    shifts = [((words[14] >> (10 * g)) & 31, (words[14] >> (10 * g + 5)) & 31) for g in range(3)]
    return {
        "step": words[0] & 0xFFFFFF,
        "taps": np.array(taps, dtype=np.int64),
        "target": np.array(target, dtype=np.int64),
        "shifts": shifts,
        "gear1": words[15] & 0xFFFF,
        "gear2": (words[15] >> 16) & 0xFFFF,
        "handoff": words[16] & 0xFFFF,
        "bypass": (words[16] >> 16) & 1,
        "rstep": words[1] & 0xFFFFFF,
        "settle": words[17] & 0xFF,
        "window": (words[17] >> 8) & 0xFF,
        "block": 4 << min((words[17] >> 16) & 3, 2),
        "block_code": (words[17] >> 16) & 3,
        "lag": (words[17] >> 18) & 0xF,
        "deadline": words[18] & 0xFFFF,
        "min_magnitude": (words[18] >> 16) & 0xFFFF,
        "reference": words[19] & 0xFFFF,
        "offsets": [signed(words[20], 9), signed(words[20] >> 16, 9)],
        "jeq": np.array([[signed(words[21 + m] >> (16 * r), 10) for m in range(JEQ_TAPS)] for r in range(2)], dtype=np.int64),
        "freq_limit": words[26] & 0xFFFF,
        "freq_limit_on": (words[26] >> 16) & 1,
    }


# Sector list, read by the benches

SECTOR_FIELDS = (
    "id", "seed", "osr_milli", "pw50_centi", "freq_ppm", "clock_ppm", "snr_centidb",
    "jitter_permille", "speed_ppm", "preamble_bits", "data_bits", "sync", "peak_centi",
    "asperity", "dropout", "lead", "delay_micro",
)


# Reader line: count, channel offsets in 1/64 sample, amplitudes in 1/1000,
# and the reader an asperity hits (2 for both)
READER_FIELDS = ("readers", "offset0", "offset1", "gain0_milli", "gain1_milli", "asperity_reader")
READER_DEFAULTS = {"readers": 1, "offset0": 0, "offset1": 0, "gain0_milli": 1000, "gain1_milli": 1000, "asperity_reader": 0}


def sector_line(sector, words):
    values = [sector[name] for name in SECTOR_FIELDS]
    head = "sector " + " ".join("%08x" % v if name == "sync" else str(v) for name, v in zip(SECTOR_FIELDS, values))
    lines = [head]
    for half in range(2):
        lines.append("zone " + " ".join("%08x" % w for w in words[16 * half:16 * half + 16]))
    lines.append("readers " + " ".join(str(sector.get(name, READER_DEFAULTS[name])) for name in READER_FIELDS))
    return "\n".join(lines) + "\n"


# Dumps

# Columns of the instant monitor's lines, one line per baud
INSTANT_FIELDS = ("baud", "sample", "lane", "mu", "epoch", "track", "hold", "step")
INSTANT = {name: column for column, name in enumerate(INSTANT_FIELDS)}


def instant_stamps(inst):
    """Stamps (sample x 64 + mu) of the monitor's bauds, the 16-bit sample index unwrapped."""
    sample = inst[:, INSTANT["sample"]].copy()
    wraps = np.concatenate(([0], np.cumsum(np.diff(sample) < 0)))
    sample += wraps << 16
    return (sample + inst[:, INSTANT["lane"]]) * 64 + inst[:, INSTANT["mu"]]

_HEX48 = re.compile(r"^[0-9a-fA-F]{12}$")


def _adc_lanes(text):
    if not _HEX48.match(text):
        raise ParseError("bad ADC beat %r" % text)
    value = int(text, 16)
    lanes = []
    for i in range(LANES):
        code = (value >> (6 * i)) & 63
        lanes.append(code - 64 if code & 32 else code)
    return lanes


def read_dump(path):
    """Parse one sector dump. Any line that is not understood is an error."""
    sector = {"param": {}, "zone": [0] * 32, "bits": [], "instants": [], "adc": {}, "adc1": {}, "out": [], "inst": [],
              "reg": {}, "done": False}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            try:
                if tag == "sector" and len(fields) == 2:
                    sector["id"] = int(fields[1])
                elif tag == "param" and len(fields) == 3:
                    text = fields[2]
                    sector["param"][fields[1]] = float(text) if "." in text else int(text)
                elif tag == "zone" and len(fields) == 3:
                    sector["zone"][int(fields[1])] = int(fields[2], 16)
                elif tag == "bit" and len(fields) == 4:
                    if int(fields[1]) != len(sector["bits"]):
                        raise ParseError("bits out of order")
                    sector["bits"].append(int(fields[2]))
                    sector["instants"].append(float(fields[3]))
                elif tag == "adc" and len(fields) == 3:
                    sector["adc"][int(fields[1])] = _adc_lanes(fields[2])
                elif tag == "adc1" and len(fields) == 3:
                    sector["adc1"][int(fields[1])] = _adc_lanes(fields[2])
                elif tag == "out" and len(fields) == 6:
                    sector["out"].append((int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), int(fields[4]),
                                          int(fields[5], 16)))
                elif tag == "inst" and len(fields) == 9:
                    sector["inst"].append([int(v) for v in fields[1:8]] + [int(fields[8], 16)])
                elif tag == "reg" and len(fields) == 3:
                    sector["reg"][fields[1]] = int(fields[2], 16)
                elif tag == "done" and len(fields) == 1:
                    sector["done"] = True
                else:
                    raise ParseError("unknown line")
            except (ValueError, IndexError, ParseError) as error:
                raise ParseError("%s:%d: %s: %r" % (path, number, error, line.strip())) from None
    if not sector["done"]:
        raise ParseError("%s: dump ends early" % path)
    if not sector["adc"]:
        raise ParseError("%s: no ADC beats" % path)
    beats = sorted(sector["adc"])
    if beats != list(range(beats[0], beats[0] + len(beats))):
        raise ParseError("%s: ADC beats not contiguous" % path)
    sector["adc_first"] = beats[0]
    sector["samples"] = np.array([c for b in beats for c in sector["adc"][b]], dtype=np.int64)
    sector["readers"] = int(sector["param"].get("readers", 1))
    if sector["readers"] > 1:
        if sorted(sector["adc1"]) != beats:
            raise ParseError("%s: the second reader's beats differ from the first's" % path)
        sector["samples1"] = np.array([c for b in beats for c in sector["adc1"][b]], dtype=np.int64)
    elif sector["adc1"]:
        raise ParseError("%s: second reader beats in a one-reader dump" % path)
    sector["bits"] = np.array(sector["bits"], dtype=np.int64)
    sector["instants"] = np.array(sector["instants"])
    sector["inst"] = np.array(sector["inst"], dtype=np.int64).reshape(-1, len(INSTANT_FIELDS))
    sector["fields"] = zone_fields(sector["zone"])
    return sector


def dump_files(folder):
    names = [n for n in os.listdir(folder) if n.startswith("sector_") and n.endswith(".txt")]
    return [os.path.join(folder, n) for n in sorted(names, key=lambda n: int(n[7:-4]))]


def expected_dumps(folder, expect):
    """The sector dumps of a folder, or None with an error printed when there
    are none or not the expected count (0 expects any count)."""
    paths = dump_files(folder)
    if not paths or (expect and len(paths) != expect):
        print("error: %d sector dumps in %s, expected %d" % (len(paths), folder, expect))
        return None
    return paths
