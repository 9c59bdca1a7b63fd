"""Floating-point PDNP and one-class detectors over whole sectors."""

import numpy as np

import ous_det_common as dc

BRANCH = np.arange(dc.BRANCHES)
CLASS = BRANCH >> 2


def pattern_bits(branch=BRANCH):
    """Bits a_k .. a_(k-4) of each branch, column i holding a_(k-i)."""
    return np.stack([(branch >> (4 - i)) & 1 for i in range(5)], axis=1)


def live_mask(size, lengths):
    bauds = np.arange(size)
    return (bauds[None, :] >= 2) & (bauds[None, :] < np.asarray(lengths)[:, None])


def pdnp_metrics(z, lengths, taps, mean, lam):
    """(f_c - m_b)^2 + lambda_c with float tables: taps (8, 3), mean (32), lam (8)."""
    z = np.asarray(z, dtype=float)
    previous = np.zeros_like(z)
    previous[:, 1:] = z[:, :-1]
    before = np.zeros_like(z)
    before[:, 2:] = z[:, :-2]
    taps = np.asarray(taps, dtype=float)
    whitened = z[:, :, None] * taps[:, 0] + previous[:, :, None] * taps[:, 1] + before[:, :, None] * taps[:, 2]
    metric = (whitened[:, :, CLASS] - np.asarray(mean, dtype=float)) ** 2 + np.asarray(lam, dtype=float)[CLASS]
    return np.where(live_mask(z.shape[1], lengths)[:, :, None], metric, 0.0)


def target_levels(target, scale):
    """Noiseless sample of each branch for the 3-tap target, in stream units."""
    bits = pattern_bits()
    levels = 2.0 * bits - 1.0
    return (target[0] * levels[:, 0] + target[1] * levels[:, 1] + target[2] * levels[:, 2]) / scale


def euclid_metrics(z, lengths, levels):
    """(z_k - y_b)^2, one class and no prediction."""
    z = np.asarray(z, dtype=float)
    metric = (z[:, :, None] - np.asarray(levels, dtype=float)) ** 2
    return np.where(live_mask(z.shape[1], lengths)[:, :, None], metric, 0.0)


def raw_llrs(metrics):
    """Max-log-MAP over the whole sector from all-equal metrics at both ends."""
    count, size, _ = metrics.shape
    alphas = np.zeros((count, size, dc.STATES))
    alpha = np.zeros((count, dc.STATES))
    for k in range(size):
        alphas[:, k] = alpha
        candidates = alpha[:, BRANCH & 15] + metrics[:, k]
        alpha = np.minimum(candidates[:, 0::2], candidates[:, 1::2])
        alpha -= alpha.min(axis=1, keepdims=True)
    raw = np.zeros((count, size))
    beta = np.zeros((count, dc.STATES))
    for k in range(size - 1, -1, -1):
        total = alphas[:, k][:, BRANCH & 15] + metrics[:, k] + beta[:, BRANCH >> 1]
        raw[:, k] = total[:, :16].min(axis=1) - total[:, 16:].min(axis=1)
        candidates = metrics[:, k] + beta[:, BRANCH >> 1]
        beta = np.minimum(candidates[:, :16], candidates[:, 16:])
        beta -= beta.min(axis=1, keepdims=True)
    return raw


def detect(metrics):
    """Raw LLRs and hard decisions (L > 0 decides 1)."""
    raw = raw_llrs(metrics)
    return raw, (raw > 0).astype(np.int64)
