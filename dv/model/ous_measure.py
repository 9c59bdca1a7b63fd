"""Figures of one sector's baud stream against the floating-point model."""

import numpy as np

import ous_float as of

ALIGN_WINDOW = 256
TIMING_WINDOW = 16


def _agreement(decisions, bits, offset, start, stop):
    """Fraction of bauds start..stop-1 whose decision matches bit k - offset."""
    index = np.arange(start, stop) - offset
    good = (index >= 0) & (index < len(bits))
    if not np.any(good):
        return 0.0
    return float(np.mean(decisions[start:stop][good] == bits[index[good]]))


def coarse_offset(decisions, bits, first_bit):
    """Baud index minus bit index over the data, by correlation."""
    levels = 2.0 * decisions - 1.0
    pattern = 2.0 * bits[first_bit:] - 1.0
    size = 1
    while size < len(levels) + len(pattern):
        size *= 2
    corr = np.fft.irfft(np.fft.rfft(levels, size) * np.conj(np.fft.rfft(pattern, size)), size)
    lag = int(np.argmax(corr[: len(levels)]))
    return lag - first_bit


def track_alignment(decisions, bits, first_bit, offset):
    """Offsets per window of ALIGN_WINDOW bauds from the first data baud on.

    Each window takes the best of offset-2 .. offset+2 around the previous
    window's, so a slip shows as a change of one.
    """
    offsets = []
    start = first_bit + offset
    while start + ALIGN_WINDOW <= len(decisions):
        scores = [(_agreement(decisions, bits, o, start, start + ALIGN_WINDOW), o) for o in range(offset - 2, offset + 3)]
        score, offset = max(scores)
        offsets.append((start, offset, score))
        start += ALIGN_WINDOW
    return offsets


class Measurement:
    """Matches a baud stream to the model and derives the target figures.

    The stream has no instants, so bauds are paired with bits through the
    decisions and the timing error is read from the sample values.
    """

    def __init__(self, model, samples, decisions):
        self.model = model
        self.samples = np.asarray(samples, dtype=float)
        self.decisions = np.asarray(decisions, dtype=np.int64)
        bits = model.sector["bits"]
        first = model.sync_last + 1
        self.ok = len(self.decisions) > first
        if not self.ok:
            return
        self.offset = coarse_offset(self.decisions, bits, first)
        self.windows = track_alignment(self.decisions, bits, first, self.offset)
        self.ok = len(self.windows) > 0
        if not self.ok:
            return
        self.slips = sum(1 for a, b in zip(self.windows, self.windows[1:]) if a[1] != b[1])
        self.worst_agreement = min(w[2] for w in self.windows)

        # Data bauds paired with bits under the window offsets
        pairs = []
        for start, offset, _ in self.windows:
            for k in range(start, start + ALIGN_WINDOW):
                j = k - offset
                if first <= j < len(bits):
                    pairs.append((k, j))
        self.pairs = np.array(pairs, dtype=np.int64)

    def output_snr(self):
        k, j = self.pairs[:, 0], self.pairs[:, 1]
        return of.snr_db(self.samples[k], self.model.desired[j])

    def timing_errors(self, iterations=3):
        """Least-squares timing error in T of every TIMING_WINDOW data bauds.

        Each pass evaluates the model at the instants found so far, so the
        slope's curvature does not bias large errors toward zero.
        """
        k, j = self.pairs[:, 0], self.pairs[:, 1]
        count = len(k) // TIMING_WINDOW
        if count == 0:
            return np.array([])
        k = k[: count * TIMING_WINDOW]
        j = j[: count * TIMING_WINDOW]
        shift = np.zeros(count)
        for _ in range(iterations):
            value = self.model.combined(j, np.repeat(shift, TIMING_WINDOW))
            slope = self.model.combined(j, np.repeat(shift, TIMING_WINDOW), derivative=True)
            diff = (self.samples[k] - value).reshape(count, TIMING_WINDOW)
            slope = slope.reshape(count, TIMING_WINDOW)
            energy = np.sum(slope**2, axis=1)
            step = np.where(energy > 0, np.sum(slope * diff, axis=1) / np.maximum(energy, 1e-12), 0.0)
            shift = shift + np.clip(step, -0.25 * self.model.spb, 0.25 * self.model.spb)
        return shift / self.model.spb

    def sync_index(self):
        """Expected baud index of the mark's last bit, from the first window."""
        return self.model.sync_last + self.windows[0][1]


def instant_errors(model, stamps, pairs):
    """Timing error in T of every paired baud, from the block's own stamps.

    A stamp is sample index x 64 + mu, the instant that the interpolator
    used, and the truth is the bit's channel instant plus the equalizer
    delay, so a static offset stays in the error.
    """
    if len(pairs) == 0:
        return np.array([])
    k, j = pairs[:, 0], pairs[:, 1]
    return (np.asarray(stamps, dtype=float)[k] / 64.0 - model.ideal_time[j]) / model.spb


def phase_error(model, t):
    """Instant t against the nearest true baud instant, in T, and the local period."""
    ideal = model.ideal_time
    j = int(np.clip(np.searchsorted(ideal, t), 1, len(ideal) - 2))
    if abs(ideal[j - 1] - t) < abs(ideal[j] - t):
        j -= 1
    j = max(j, 1)
    period = (ideal[j + 1] - ideal[j - 1]) / 2.0
    return float(np.remainder((t - ideal[j]) / period + 0.5, 1.0) - 0.5), period


def _phase_and_rate(model, stamps, steps, k, one):
    phase, period = phase_error(model, stamps[k] / 64.0)
    return phase, float((steps[k] / one / period - 1.0) * 1e6)


def handoff(model, stamps, steps, epochs, tracking, limit, one=1 << 22, bauds=None, moved=None):
    """Acquisition's phase and frequency error against the channel.

    The hand-off baud is the baud of the written grid that the new timing
    serves first. That is the first instant of the new epoch (the zero-phase
    start), or the first tracking baud where there was none, unless the
    hand-off beat delivered the moved instant itself (`moved`, its index),
    which then comes first although it still carries the old epoch. With
    `bauds`, the baud index of every instant, a skipped or repeated preamble
    baud is counted as the grid counts it. The errors are read at baud
    `limit`, the last one the requirement allows, because the NCO can take a
    few bauds to absorb the jump through its carry, and the loop's first
    result arrives nine beats after the hand-off. The phase error is taken
    against the nearest true instant, since the preamble fixes the phase
    modulo one baud, and the frequency error compares the NCO step with the
    channel's local bit period there.
    """
    epochs = np.asarray(epochs)
    changed = np.nonzero(epochs != epochs[0])[0] if len(epochs) else []
    track = np.nonzero(np.asarray(tracking))[0] if len(epochs) else []
    if len(changed):
        k = int(changed[0])
    elif len(track):
        k = int(track[0])
    else:
        return {"handoff_baud": -1, "zero_phase_start": 0}
    first = k if moved is None or not len(changed) else int(moved)
    grid = np.arange(len(stamps)) if bauds is None else np.asarray(bauds)
    result = {"handoff_baud": int(grid[first]), "zero_phase_start": int(len(changed) > 0), "epoch_index": k}
    result["handoff_phase"], result["handoff_ppm"] = _phase_and_rate(model, stamps, steps, first, one)
    at = np.nonzero(grid[first:] == limit)[0]
    if result["handoff_baud"] <= limit and len(at):
        result["acq_phase"], result["acq_ppm"] = _phase_and_rate(model, stamps, steps, first + int(at[0]), one)
    return result
