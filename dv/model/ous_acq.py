"""Bit-true copy of the acquisition formats, for one reader or two."""

import math

import numpy as np

STEP_ONE = 1 << 22
BEAT = 8 * STEP_ONE
BLOCKS = 64
MIN_BEATS = 8
OFFSET_MAX = 128
JEQ_TAPS = 5
CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)
CORDIC_INPUT_W = 18
CORDIC_W = 20


def _round(value):
    return int(math.floor(value + 0.5))


# Quarter-wave table and the reciprocal tables of the lag and block counts
COSINE = [_round(127 * math.cos(math.pi * (2 * f + 1) / 256)) for f in range(64)]
LAG_RECIPROCAL = [0] + [_round(65536 / n) for n in range(1, 16)]
COUNT_RECIPROCAL = [0] + [_round(65536 / n) for n in range(1, BLOCKS + 1)]


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def usat(value, width):
    return max(0, min((1 << width) - 1, value))


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def signed_width(value):
    """Two's-complement width of an integer; 0 takes one bit."""
    return (value if value >= 0 else -value - 1).bit_length() + 1


def cordic(x, y):
    """Angle (2^-16 turn, signed), CORDIC output X and the shift h."""
    shift = max(0, max(signed_width(x), signed_width(y)) - CORDIC_INPUT_W)
    x >>= shift
    y >>= shift
    z = 0
    if x < 0:
        x, y, z = -x, -y, 0x8000
    for i, angle in enumerate(CORDIC_ANGLES):
        d = 1 if y >= 0 else -1
        x, y = wrap(x + d * (y >> i), CORDIC_W), wrap(y - d * (x >> i), CORDIC_W)
        z = (z + d * angle) & 0xFFFF
    return wrap(z, 16), x, shift


def joint_response(taps):
    """H = (w[0] - w[-2] - w[2]) + j (w[-1] - w[1]) of one reader's joint taps, m = -2 .. 2."""
    w = [int(t) for t in taps]
    return w[2] - w[0] - w[4], w[1] - w[3]


class Acquisition:
    """Decision of one sector from the equalizer output and the NCO's start phase.

    `equalized[x + first]` is sample x of the sector (x = 0 is lane 0 of the
    start beat). `hold` lists the beats of the sector that have hold. With
    two readers each is demodulated at its own offset and the block phasors
    are combined through the joint taps' response at the preamble frequency.
    """

    def __init__(self, fields, step_min, step_max, readers=1):
        self.step_zone = min(max(fields["step"], step_min), step_max)
        self.step_min = step_min
        self.step_max = step_max
        self.rstep = fields["rstep"]
        self.settle = fields["settle"]
        self.window = fields["window"]
        self.lb = min(fields["block_code"], 2) + 2
        self.lag = fields["lag"] or 1
        self.deadline = fields["deadline"]
        self.min_magnitude = fields["min_magnitude"]
        self.reference = fields["reference"]
        self.readers = readers
        self.shifts = (0, 0)
        self.responses = None
        if readers > 1:
            offsets = [min(max(int(o), -OFFSET_MAX), OFFSET_MAX) for o in fields["offsets"]]
            self.shifts = tuple((o * self.rstep) >> 6 for o in offsets)
            self.responses = [joint_response(fields["jeq"][r]) for r in range(2)]

    def blocks(self, equalized, first, count, shift=0):
        """Block sums and the last sample of each block, over `count` samples.

        The demodulator angle is taken `shift` (2^-24 baud) behind the
        position, the block membership at the position itself.
        """
        x = np.arange(count, dtype=np.int64)
        position = x * self.rstep
        angle = ((position - shift) >> 18) & 255
        quarter = angle >> 6
        step = angle & 63
        near = np.array(COSINE, dtype=np.int64)[step]
        far = np.array(COSINE, dtype=np.int64)[63 - step]
        cosine = np.choose(quarter, (near, -far, -near, far))
        sine = np.choose(quarter, (far, near, -far, -near))
        y = np.asarray(equalized[first:first + count], dtype=np.int64)
        in_phase = y * cosine
        quadrature = -y * sine
        v = (position >> 24) - self.settle
        block = np.where(v >= 0, v >> self.lb, -1)
        sums = []
        for m in range(BLOCKS):
            members = np.nonzero(block == m)[0]
            if len(members) == 0 or members[-1] == count - 1:
                break
            sums.append((wrap(int(in_phase[members].sum()), 23), wrap(int(quadrature[members].sum()), 23),
                         int(members[0]), int(members[-1])))
        return sums

    def decide(self, equalized, first, count, start_phase=0, hold_beats=(), second=None):
        lb, lag = self.lb, self.lag
        pairs_needed = max((self.window >> lb) - lag, 1)
        sums = self.blocks(equalized, first, count, self.shifts[0])
        if self.readers > 1:
            other = self.blocks(second, first, count, self.shifts[1])
        phasors = []
        valid = []
        for index, (si, sq, low, high) in enumerate(sums):
            if self.readers > 1:
                (h0_re, h0_im), (h1_re, h1_im) = self.responses
                si1, sq1 = other[index][0], other[index][1]
                real = h0_re * si - h0_im * sq + h1_re * si1 - h1_im * sq1
                imag = h0_re * sq + h0_im * si + h1_re * sq1 + h1_im * si1
                phasors.append((sat(real >> (lb + 12), 16), sat(imag >> (lb + 12), 16)))
            else:
                phasors.append((sat(si >> (lb + 4), 16), sat(sq >> (lb + 4), 16)))
            valid.append(not any(low // 8 <= beat <= high // 8 for beat in hold_beats))

        # Lag products up to the block that completes the pairs
        d_real = d_imag = 0
        pairs = 0
        last_block = None
        for m in range(len(phasors)):
            if valid[m] and m >= lag and valid[m - lag]:
                i_now, q_now = phasors[m]
                i_old, q_old = phasors[m - lag]
                d_real += i_now * i_old + q_now * q_old
                d_imag += q_now * i_old - i_now * q_old
                pairs += 1
                if pairs == pairs_needed:
                    last_block = m
                    break

        result = {"valid": False, "outcome": None, "beat": None, "step": 0, "jump": 0, "magnitude": 0, "blocks": 0,
                  "pairs": 0}
        window_beat = None
        if last_block is not None:
            window_beat = sums[last_block][3] // 8
            accepted = [m for m in range(last_block + 1) if valid[m]]
            count_n = len(accepted)
            total_m = sum(accepted)
            sp_real = wrap(sum(phasors[m][0] for m in accepted), 24)
            sp_imag = wrap(sum(phasors[m][1] for m in accepted), 24)

            alpha, x_out, shift = cordic(d_real, d_imag)
            beta, _, _ = cordic(sp_real, sp_imag)
            limit = lag << (lb + 7)
            clamped = max(-limit, min(limit, alpha))
            rate = (clamped * LAG_RECIPROCAL[lag]) >> (6 + lb)
            correction = (self.step_zone * rate + (1 << 23)) >> 24
            step_estimate = max(self.step_min, min(self.step_max, self.step_zone - correction))
            magnitude = usat((x_out << shift) >> 16, 16)
            phase = (beta << 2) & 0xFFFF
            centre = 256 * self.settle + 128 * (1 << lb) + ((total_m * COUNT_RECIPROCAL[count_n]) >> (8 - lb))

        # Start phase in bauds
        product = start_phase * self.rstep
        us16 = (product >> 30) & 0xFFFF
        us8 = product >> 38

        # Beats in order, against the nominal baud count. The combination of
        # two readers takes a stage, so their hand-off comes a beat later.
        earliest = None if window_beat is None else window_beat + (1 if self.readers > 1 else 0)
        p0, b0 = 0, 0
        beat = 0
        while True:
            n0 = sum(1 for j in range(8) if p0 + j * self.step_zone < BEAT)
            b0_next = min(b0 + n0, 1 << 16)
            p0_next = p0 + n0 * self.step_zone - BEAT
            qualifies = (beat >= MIN_BEATS and earliest is not None and beat >= earliest and beat not in hold_beats
                         and b0_next <= self.deadline)
            if qualifies:
                outcome = "handoff" if magnitude >= self.min_magnitude else "magnitude"
            elif b0_next > self.deadline:
                outcome = "deadline"
            else:
                outcome = None
            if outcome:
                result["outcome"] = outcome
                result["beat"] = beat
                if earliest is not None and beat >= earliest:
                    behind = sum(1 for i in range(1, 5) if p0_next + start_phase >= i * self.step_zone)
                    first_baud = b0_next - behind
                    distance = us8 + 256 * first_baud - centre
                    error = wrap(us16 + phase - self.reference + ((rate * distance + (1 << 15)) >> 16), 16)
                    result.update(valid=True, step=step_estimate, jump=((-error) * step_estimate + (1 << 15)) >> 16,
                                  magnitude=magnitude, blocks=count_n, pairs=pairs, first_baud=first_baud, error=error,
                                  alpha=alpha, beta=beta)
                return result
            p0, b0 = p0_next, b0_next
            beat += 1
            if 8 * beat >= count:
                result["outcome"] = "end"
                result["beat"] = beat
                return result

    @staticmethod
    def registers(result):
        """ACQ_STEP, ACQ_PHASE and ACQ_MAG as the interface specification lays them out."""
        flags = {"handoff": 1 << 25, "deadline": 1 << 26, "magnitude": 1 << 27, "end": 1 << 28}
        step = flags.get(result["outcome"], 0) | ((result.get("wrap", 0) & 3) << 29)
        if not result["valid"]:
            return step, 0, 0
        step |= (1 << 24) | (result["step"] & 0xFFFFFF)
        mag = (result["magnitude"] & 0xFFFF) | ((result["blocks"] & 0x7F) << 16) | ((result["pairs"] & 0x3F) << 23)
        return step, result["jump"] & 0xFFFFFFFF, mag
