"""Floating-point reference model with ideal band-limited interpolation."""

import numpy as np
from scipy import signal, special

import ous_common as oc

SINC_HALF = 32
KAISER_BETA = 9.0


def ideal_target(bits, target, before=-1):
    """d_k = g0 a_k + g1 a_(k-1) + g2 a_(k-2), with the idle level ahead of the sector."""
    levels = 2.0 * np.asarray(bits, dtype=float) - 1.0
    padded = np.concatenate(([float(before), float(before)], levels))
    return target[0] * padded[2:] + target[1] * padded[1:-1] + target[2] * padded[:-2]


def equalize(samples, taps):
    """FSE output in floating point, with zero history ahead of the dump."""
    front = oc.FE_SCALE * np.asarray(samples, dtype=float)
    return signal.lfilter(np.asarray(taps, dtype=float) / oc.TAP_SCALE, [1.0], front)


def interpolate(signal, times, derivative=False):
    """Windowed-sinc value (or slope) of a sampled signal at real sample times."""
    times = np.asarray(times, dtype=float)
    base = np.floor(times).astype(np.int64)
    offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    index = base[:, None] + offsets[None, :]
    distance = times[:, None] - index
    inside = (index >= 0) & (index < len(signal))
    values = np.where(inside, signal[np.clip(index, 0, len(signal) - 1)], 0.0)
    window = special.i0(KAISER_BETA * np.sqrt(np.clip(1.0 - (distance / SINC_HALF) ** 2, 0.0, 1.0))) / special.i0(KAISER_BETA)
    if not derivative:
        return np.sum(values * np.sinc(distance) * window, axis=1)
    # Slope of the windowed kernel, by a central difference
    step = 1e-3
    plus = distance + step
    minus = distance - step
    wplus = special.i0(KAISER_BETA * np.sqrt(np.clip(1.0 - (plus / SINC_HALF) ** 2, 0.0, 1.0)))
    wminus = special.i0(KAISER_BETA * np.sqrt(np.clip(1.0 - (minus / SINC_HALF) ** 2, 0.0, 1.0)))
    kernel = (np.sinc(plus) * wplus - np.sinc(minus) * wminus) / (2 * step * special.i0(KAISER_BETA))
    return np.sum(values * kernel, axis=1)


def snr_db(samples, ideal):
    error = np.sum((np.asarray(samples, dtype=float) - ideal) ** 2)
    if error <= 0.0:
        return float("inf")
    return 10.0 * np.log10(np.sum(ideal**2) / error)


def joint(streams, taps):
    """y_k = sum over r and m = -2..2 of w[r][m] z_r[k-m], zero beyond the ends."""
    taps = np.asarray(taps, dtype=float) / oc.JEQ_ONE
    size = len(streams[0])
    half = oc.JEQ_TAPS // 2
    out = np.zeros(size)
    for reader, z in enumerate(streams):
        padded = np.concatenate((np.zeros(half), np.asarray(z, dtype=float), np.zeros(half)))
        for i in range(oc.JEQ_TAPS):
            m = i - half
            out += taps[reader][i] * padded[half - m: half - m + size]
    return out


class FloatModel:
    """Reference run of one dumped sector.

    With two readers each is interpolated at its own true instants (the bit
    instants delayed by that reader's offset in the channel) and the two are
    combined by the zone's joint taps, as the design combines them.
    """

    def __init__(self, sector, delay):
        param = sector["param"]
        fields = sector["fields"]
        self.sector = sector
        self.delay = delay
        self.spb = param["spb"]
        self.target = fields["target"].astype(float)
        self.origin = 8 * sector["adc_first"]
        self.readers = sector.get("readers", 1)
        self.equalized = equalize(sector["samples"], fields["taps"])

        # Ideal instants in sample units from lane 0 of the start beat
        self.ideal_time = sector["instants"] - 8.0 * param["start_beat"] + delay
        local = self.ideal_time - self.origin
        self.desired = ideal_target(sector["bits"], self.target, param.get("idle_level", -1))
        self.sync_last = param["sync_last"]
        self.data = slice(self.sync_last + 1, len(sector["bits"]))
        if self.readers == 1:
            self.ideal = interpolate(self.equalized, local)
            self.single = self.ideal
            return
        self.streams = [self.equalized, equalize(sector["samples1"], fields["taps"])]
        self.shift = [param["offset%d" % r] / oc.OFFSET_UNIT for r in range(2)]
        self.taps = fields["jeq"]
        self.ideal = self.combined(np.arange(len(local)), np.zeros(len(local)))
        self.single = interpolate(self.streams[0], local + self.shift[0])

    def combined(self, bits, shift, derivative=False):
        """Joint output (or its slope) for bits at their ideal instants plus shift samples.

        Each reader is interpolated once per bit, at that bit's own shift, and
        the joint taps then combine neighbouring bits. A bit outside the set
        keeps a shift of 0, which touches only the two bits at either end.
        """
        if self.readers == 1:
            return interpolate(self.equalized, self.ideal_time[bits] - self.origin + shift, derivative)
        taps = np.asarray(self.taps, dtype=float) / oc.JEQ_ONE
        half = oc.JEQ_TAPS // 2
        last = len(self.ideal_time) - 1
        bits = np.asarray(bits)
        full = np.zeros(last + 1)
        full[bits] = shift
        sources = bits[:, None] - (np.arange(oc.JEQ_TAPS)[None, :] - half)
        inside = (sources >= 0) & (sources <= last)
        sources = np.clip(sources, 0, last)
        needed = np.unique(sources)
        out = np.zeros(len(bits))
        for reader in range(2):
            values = np.zeros(last + 1)
            times = self.ideal_time[needed] - self.origin + self.shift[reader] + full[needed]
            values[needed] = interpolate(self.streams[reader], times, derivative)
            out += np.sum(taps[reader][None, :] * np.where(inside, values[sources], 0.0), axis=1)
        return out

    def output_snr(self):
        return snr_db(self.ideal[self.data], self.desired[self.data])

    def single_snr(self):
        """Output SNR of the first reader alone, as ous_1r would see it."""
        return snr_db(self.single[self.data], self.desired[self.data])

    def sync_time(self):
        """Ideal stamp of the mark's last bit, in samples from the start beat."""
        return self.ideal_time[self.sync_last]
