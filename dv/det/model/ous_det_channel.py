"""Detector input sectors from the front end's channel at the ideal instants."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import ous_common as oc  # noqa: E402
import ous_float as of  # noqa: E402
import ous_sectors as osec  # noqa: E402

import ous_det_common as dc  # noqa: E402

OSR = 2.0
PEAK = osec.PEAK_LSB
DESIGN_SNR = osec.SNR_DB
ADC_MIN = -32
ADC_MAX = 31

# Share of the noise power that comes from transition jitter
JITTER_SHARE = 0.8

# Random bits on either side of a sector, so that its edges see the
# responses of neighbouring data as in a continuous track
GUARD_BITS = 64
TAIL_PW50 = 16.0

STREAM_SCALE = 4.0

# Every front end sector begins with its 2T preamble. Its first bauds carry
# no branch metrics, so the data bits are counted behind this many bauds.
PREAMBLE_BITS = 32


# The detector's figures were measured on the zone design whose target has
# the most energy and a DC null. The front end's harness has since moved to
# the monic target for its slicer, whose longer residue the detector has not
# been measured on, so the detector keeps the earlier form.
TARGET_FORM = "whole"


class Zone:
    """The front end's zone design at one PW50: FSE taps and 3-tap target in
    their register codes, and the delay of the equalized bit."""

    def __init__(self, pw50_t, osr=OSR, snr_db=DESIGN_SNR, form=TARGET_FORM):
        delay, target, coef = oc.design_equalizer(osr, pw50_t, PEAK, snr_db, form=form)
        self.pw50_t = pw50_t
        self.osr = osr
        self.delay = float(delay)
        self.taps = np.clip(np.round(coef * oc.TAP_SCALE), oc.TAP_MIN, oc.TAP_MAX).astype(np.int64)
        self.target = np.clip(np.round(target), -512, 511).astype(np.int64)


def noise_mix(pw50_t, snr_db, share=JITTER_SHARE):
    """White noise variance in fb/2 and jitter RMS in T for an input SNR.

    Input SNR is the front end's: the isolated-transition peak squared over
    the noise power in a bandwidth of half the baud rate. To first order a
    jitter of RMS s (in T) on random data adds peak^2 s^2 pi / (4 PW50/T) of
    noise power, and the jitter takes `share` of the total.
    """
    total = PEAK * PEAK / 10.0 ** (snr_db / 10.0)
    white = (1.0 - share) * total
    jitter = math.sqrt(share * total * 4.0 * pw50_t / (math.pi * PEAK * PEAK))
    return white, jitter


def head_signal(bits, spb, phase, pw50, jitter, rng, samples):
    """Readback of one bit row at the ADC samples, in units of the isolated
    transition's peak, with each transition moved by jitter * spb * N(0, 1)."""
    levels = 2 * np.asarray(bits) - 1
    change = np.nonzero(np.diff(levels))[0] + 1
    amplitude = 0.5 * (levels[change] - levels[change - 1])
    instants = change * spb + phase + jitter * spb * rng.standard_normal(len(change))
    reach = int(math.ceil(TAIL_PW50 * pw50))
    index = np.floor(instants).astype(np.int64)[:, None] + np.arange(-reach, reach + 1)[None, :]
    values = amplitude[:, None] * oc.lorentz(index - instants[:, None], pw50)

    # Leave room for a transition that jitter pushes ahead of sample 0
    margin = 2 * reach
    index = np.clip(index + margin, 0, samples + 2 * margin)
    readback = np.bincount(index.ravel(), values.ravel(), samples + 2 * margin + 1)
    return readback[margin:margin + samples]


def sectors(zone, snr_db, count, bauds, seed, share=JITTER_SHARE, preamble=0):
    """Bits (count, bauds) and stream samples (count, bauds) of seeded sectors,
    the first `preamble` bauds of each the 2T pattern."""
    rng = np.random.default_rng(seed)
    osr = zone.osr
    spb = int(round(osr))
    if abs(spb - osr) > 1e-9:
        raise ValueError("the channel runs at a whole number of samples a baud")
    white, jitter = noise_mix(zone.pw50_t, snr_db, share)
    sigma = math.sqrt(white * spb)
    pw50 = zone.pw50_t * spb
    total = bauds + 2 * GUARD_BITS

    # Bit cells placed so that every equalized bit lands on a sample
    phase = math.ceil(zone.delay) - zone.delay
    samples = total * spb + int(math.ceil(zone.delay)) + spb
    bits = rng.integers(0, 2, size=(count, total))
    bits[:, GUARD_BITS:GUARD_BITS + preamble] = (np.arange(preamble) % 4) < 2
    streams = np.zeros((count, bauds), dtype=np.int64)
    for row in range(count):
        readback = head_signal(bits[row], spb, phase, pw50, jitter, rng, samples)
        x = PEAK * readback + sigma * rng.standard_normal(samples)
        adc = np.clip(np.floor(x + 0.5), ADC_MIN, ADC_MAX)
        y = of.equalize(adc, zone.taps)
        ideal = (np.arange(GUARD_BITS, GUARD_BITS + bauds) * spb + phase + zone.delay).round().astype(np.int64)
        streams[row] = np.clip(np.floor(y[ideal] / STREAM_SCALE + 0.5), -(1 << (dc.Z_W - 1)), (1 << (dc.Z_W - 1)) - 1)
    return bits[:, GUARD_BITS:GUARD_BITS + bauds], streams
