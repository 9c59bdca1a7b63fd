"""PDNP training from known-data sectors and its profile words."""

import math

import numpy as np

import ous_det_common as dc
import ous_det_float as fl

# Prediction errors of this many sigma reach BM_MAX. Jitter noise has heavy
# tails, and at 4 sigma the clipped metrics doubled the bit errors.
METRIC_SIGMA = 6.0

# Delivered LLRs count this fraction of a natural log-likelihood ratio
LLR_UNIT = 1.0 / 4.0


def branches_of(bits):
    """Branch b = 16 a_k + 8 a_(k-1) + ... + a_(k-4) of bauds 4 onwards."""
    bits = np.asarray(bits, dtype=np.int64)
    return 16 * bits[:, 4:] + 8 * bits[:, 3:-1] + 4 * bits[:, 2:-2] + 2 * bits[:, 1:-3] + bits[:, :-4]


def statistics(bits, z):
    """Per branch the means of (z_k, z_(k-1), z_(k-2)), and per class the
    covariance of their deviations from those means."""
    branch = branches_of(bits).ravel()
    z = np.asarray(z, dtype=float)
    window = np.stack([z[:, 4:], z[:, 3:-1], z[:, 2:-2]], axis=-1).reshape(-1, 3)
    counts = np.bincount(branch, minlength=dc.BRANCHES)
    if counts.min() < 10:
        raise ValueError("training data reaches branch %d only %d times" % (counts.argmin(), counts.min()))
    means = np.stack([np.bincount(branch, window[:, i], dc.BRANCHES) for i in range(3)], axis=1) / counts[:, None]
    deviation = window - means[branch]
    classes = branch >> 2
    covariance = np.zeros((dc.CLASSES, 3, 3))
    for c in range(dc.CLASSES):
        d = deviation[classes == c]
        covariance[c] = d.T @ d / len(d)
    return means, covariance


def train(bits, z):
    """Float PDNP tables: taps (8, 3), mean (32), lam (8), and the prediction
    error variance of each class."""
    means, covariance = statistics(bits, z)
    taps = np.zeros((dc.CLASSES, 3))
    variance = np.zeros(dc.CLASSES)
    for c in range(dc.CLASSES):
        r = covariance[c]
        predictor = np.linalg.solve(r[1:, 1:], r[1:, 0])
        variance[c] = r[0, 0] - predictor @ r[1:, 0]
        taps[c] = np.concatenate(([1.0], -predictor)) / math.sqrt(variance[c])
    classes = np.arange(dc.BRANCHES) >> 2
    mean = np.sum(taps[classes] * means, axis=1)
    return {"taps": taps, "mean": mean, "lam": np.log(variance), "variance": variance, "means": means}


def quantize(tables, w=None, metric_sigma=None):
    """Integer profile from float tables.

    The metric scale K (metric LSB per sigma of prediction error) puts
    METRIC_SIGMA sigma at BM_MAX. The taps are scaled by G = K 2^SHIFT_E with
    the largest SHIFT_E whose taps still fit, and each mean is the quantized
    taps applied to the branch's mean samples.
    """
    w = w or dc.widths()
    bm_max = (1 << w["BM_W"]) - 1
    tap_max = (1 << (w["TAP_W"] - 1)) - 1
    scale = math.sqrt(bm_max) / (metric_sigma or METRIC_SIGMA)
    largest = np.abs(tables["taps"]).max()
    shift_e = 0
    while shift_e < (1 << w["SHIFT_E_W"]) - 1 and scale * 2 ** (shift_e + 1) * largest <= tap_max:
        shift_e += 1
    gain = scale * 2 ** shift_e
    if gain * largest > tap_max:
        gain = tap_max / largest
        scale = gain
    taps = np.clip(np.round(gain * tables["taps"]), -tap_max, tap_max).astype(np.int64)
    classes = np.arange(dc.BRANCHES) >> 2
    mean_max = (1 << (w["MEAN_W"] - 1)) - 1
    mean = np.clip(np.round(np.sum(taps[classes] * tables["means"], axis=1)), -mean_max, mean_max).astype(np.int64)
    lam_float = scale * scale * (tables["lam"] - tables["lam"].min())
    lam = np.clip(np.round(lam_float), 0, (1 << w["LAMBDA_W"]) - 1).astype(np.int64)
    shift_llr = int(np.clip(round(math.log2(2.0 * scale * scale * LLR_UNIT)), 0, (1 << w["SHIFT_LLR_W"]) - 1))
    return {
        "taps": [tuple(int(v) for v in row) for row in taps],
        "lam": [int(v) for v in lam],
        "mean": [int(v) for v in mean],
        "shift_e": shift_e,
        "shift_llr": shift_llr,
    }


def one_class_levels(zone, scale):
    """Branch levels of the one-class detector: the target's noiseless samples
    on the stream's scale."""
    return fl.target_levels(zone.target, scale)
