#!/usr/bin/env python3
"""Cramer-Rao bounds of the preamble phase and frequency estimates."""

import argparse
import math
import sys

import numpy as np

import ous_common as oc

PEAK_LSB = 16.0
SNR_DB = 16.0
PW50_SET = (1.6, 2.0, 2.6)


def tone_amplitude(pw50_t, peak=PEAK_LSB):
    """Amplitude of the 2T preamble's fundamental (a quarter of the baud rate).

    The preamble is a train of Lorentzian transitions of alternating sign
    every 2T, so its fundamental is |H(1/4T)| / T with
    H(f) = peak (pi PW50 / 2) exp(-pi PW50 |f|).
    """
    return peak * math.pi * pw50_t / 2.0 * math.exp(-math.pi * pw50_t / 4.0)


def tone_snr(pw50_t, snr_db, peak=PEAK_LSB):
    """Tone power over the noise power in half the baud rate.

    The equalizer scales the tone and the noise at the tone's frequency
    alike, so this ratio is the same before and after it.
    """
    noise = peak * peak / 10.0 ** (snr_db / 10.0)
    return tone_amplitude(pw50_t, peak) ** 2 / 2.0 / noise


def bounds(pw50_t, snr_db, window, settle=0, baud=None, peak=PEAK_LSB):
    """Standard deviations at the bound over a window of `window` bauds.

    Phase in T at the window centre, at its end (the hand-off without
    delay) and, if `baud` is given, projected to that baud of the sector
    whose window starts after `settle` bauds. Frequency in ppm of the bit
    rate.
    """
    eta = tone_snr(pw50_t, snr_db, peak)
    n = float(window)
    freq_var = 12.0 / (eta * n * (n * n - 1.0))
    centre_var = 1.0 / (eta * n)
    radians_to_t = 4.0 / (2.0 * math.pi)

    def phase_at(distance):
        return math.sqrt(centre_var + distance * distance * freq_var) * radians_to_t

    result = {
        "tone_snr_db": 10.0 * math.log10(eta),
        "phase_centre": phase_at(0.0),
        "phase_handoff": phase_at(n / 2.0),
        "ppm": math.sqrt(freq_var) / (math.pi / 2.0) * 1e6,
    }
    if baud is not None:
        result["phase_baud"] = phase_at(baud - settle - n / 2.0)
    return result


def matched_filter_bound(pw50_t, snr):
    """SNR of one bit's response through its matched filter, as a ratio.

    The bit response has the spectrum
    peak (pi PW50 / 2) exp(-pi PW50 |f|) sin(pi f T), and the white noise has
    a density of peak^2 T / SNR by the definition of input SNR, so the bound
    is SNR pi w / (8 (w^2 + 1)) with w = PW50/T.
    """
    return snr * math.pi * pw50_t / (8.0 * (pw50_t * pw50_t + 1.0))


def dfe_bound(pw50_t, snr, images=60, points=20001):
    """Slicer SNR of the ideal unbiased MMSE-DFE, as a ratio.

    exp of the mean of ln(1 + S(f)) over the Nyquist band, less 1, where S is
    the folded signal spectrum over the noise density.
    """
    f = np.linspace(-0.5, 0.5, points)
    folded = np.zeros(points)
    for k in range(-images, images + 1):
        g = f + k
        folded += (math.pi * pw50_t / 2.0) ** 2 * np.exp(-2.0 * math.pi * pw50_t * np.abs(g)) * np.sin(math.pi * g) ** 2
    return math.exp(np.trapezoid(np.log1p(snr * folded), f)) - 1.0


def simulate(pw50_t, snr_db, window, trials, seed=1):
    """Maximum-likelihood estimates of a baud-rate tone in white noise.

    The tone stands in for the equalized preamble at the same tone SNR. The
    estimate is the peak of a finely sampled periodogram, and its phase is
    read at the window's end.
    """
    rng = np.random.default_rng(seed)
    eta = tone_snr(pw50_t, snr_db)
    sigma = math.sqrt(1.0 / (2.0 * eta))
    k = np.arange(window)
    grid = np.linspace(-0.01, 0.01, 2001)
    basis = np.exp(-1j * np.outer(math.pi / 2.0 * (1.0 + grid), k - (window - 1) / 2.0))
    freq_errors = []
    phase_errors = []
    for _ in range(trials):
        offset = rng.uniform(-0.0025, 0.0025)
        phase = rng.uniform(-math.pi, math.pi)
        omega = math.pi / 2.0 * (1.0 + offset)
        signal = np.cos(omega * (k - (window - 1) / 2.0) + phase) + sigma * rng.standard_normal(window)
        spectrum = basis @ signal
        best = int(np.argmax(np.abs(spectrum)))
        estimate = math.pi / 2.0 * (1.0 + grid[best])
        freq_errors.append((estimate - omega) / (math.pi / 2.0))
        end = (window - 1) / 2.0 + 0.5
        found = np.angle(spectrum[best]) + estimate * end
        truth = phase + omega * end
        phase_errors.append(math.remainder(found - truth, 2.0 * math.pi))
    return float(np.std(freq_errors) * 1e6), float(np.std(phase_errors) * 4.0 / (2.0 * math.pi))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--window", type=int, default=oc.ACQ_WINDOW, help="acquisition window in bauds")
    parser.add_argument("--settle", type=int, default=oc.ACQ_SETTLE, help="settle ahead of the window in bauds")
    parser.add_argument("--baud", type=int, default=120, help="baud at which the phase is also given")
    parser.add_argument("--snr", type=float, nargs="+", default=[16.0])
    parser.add_argument("--trials", type=int, default=0, help="also run this many maximum-likelihood trials")
    args = parser.parse_args()
    print("Cramer-Rao bounds over a window of %d bauds after %d of settle (one standard deviation)" % (args.window, args.settle))
    print("input SNR  PW50/T  tone SNR  phase, centre  window end  baud %d  frequency  %s" % (
        args.baud, "ML frequency  ML phase at the end" if args.trials else ""))
    for snr in args.snr:
        for pw50 in PW50_SET:
            b = bounds(pw50, snr, args.window, args.settle, args.baud)
            ml = simulate(pw50, snr, args.window, args.trials) if args.trials else None
            print("%6.1f dB  %6.2f  %5.2f dB  %11.4f T  %8.4f T  %6.4f T  %5.0f ppm  %s" % (
                snr, pw50, b["tone_snr_db"], b["phase_centre"], b["phase_handoff"], b["phase_baud"], b["ppm"],
                "%8.0f ppm  %7.4f T" % ml if ml else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
