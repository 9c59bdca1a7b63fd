Guidance to software: training a profile
========================================

A profile is trained per zone from sectors whose data is known, read
through the same front end settings that the zone will use. We gather noise
statistics per branch and per class, turn them into a predictor and a
prediction error variance per class, and quantize the result into the 25
profile words. The harness does exactly this in ``ous_det_train.py``, and
every detector figure on the results page uses profiles made this way.

Statistics
----------

For every baud ``k >= 4`` of the training sectors the known bits give the
branch ``b`` (datapath specification, Trellis) and its class ``c = b >> 2``.
We take the stream samples as the detector sees them (8-bit, after the
front end's rounding) and collect the vector ``(z_k, z_(k-1), z_(k-2))``:

1. Per branch, the mean vector ``mu_b = E[(z_k, z_(k-1), z_(k-2)) | b]``.
   It holds the target's response to the pattern and any pattern-dependent
   offset of the channel, so the target itself is never needed.
2. Per class, the 3 by 3 covariance ``R_c`` of the deviations
   ``z - mu_b`` over the four branches of the class.
3. The order-2 predictor ``p_c = (p1_c, p2_c)`` solves
   ``R_c[1:3, 1:3] p_c = R_c[1:3, 0]``, and the prediction error variance
   is ``sigma_c^2 = R_c[0, 0] - p_c . R_c[1:3, 0]``.

Every branch must be seen at least 10 times, and we use 100 sectors of
4,096 bauds (about 12,800 bauds a branch). Fewer sectors make the variances
noisy, which shows first in ``lambda``.

Float tables
------------

    w_c      = (1, -p1_c, -p2_c) / sigma_c
    m_b      = w_c . mu_b
    lambda_c = ln sigma_c^2

With these the metric ``(f_c - m_b)^2 + lambda_c`` is twice the negative
log-likelihood of the branch, up to a constant. The floating-point model
uses exactly these tables.

Quantization
------------

The hardware metric is ``e^2 + lambda`` with ``e`` the rounded and clipped
``(f - m) / 2^SHIFT_E``, so one unit of normalized prediction error is
``K`` metric LSB, with ``K`` the metric scale. The rules:

================ ============================================================
value            rule
================ ============================================================
``K``            ``sqrt(BM_MAX) / 6``, so a prediction error of six sigma
                 reaches ``BM_MAX`` (2.66 with 8-bit metrics)
SHIFT_E          the largest value (up to 15) for which
                 ``K 2^SHIFT_E max|w|`` still fits the tap range
``w`` words      ``round(K 2^SHIFT_E w_c)``, clipped to the tap range
``m`` words      ``round(w_int_c . mu_b)``, the quantized taps applied to the
                 branch's mean samples, clipped to the mean range
``lambda`` words ``round(K^2 (ln sigma_c^2 - min over c of ln sigma_c^2))``,
                 clipped to ``[0, 2^OUS_DET_LAMBDA_W - 1]``
SHIFT_LLR        ``round(log2(2 K^2 / 4))``, clipped to 0..7, so the
                 delivered LLR counts quarters of a natural log-likelihood
                 ratio and saturates at about 32
================ ============================================================

The means are formed from the quantized taps, not by scaling the float
``m_b``, so that ``f - m`` has zero mean on the correct branch whatever the
tap rounding did. The smallest ``lambda`` is 0 because only differences
between classes matter.

Six sigma is more than Gaussian noise would need. The noise here is mostly
transition jitter, whose tails are heavy, and at PW50/T 2.0 a metric that
clips at four sigma cost 0.45 dB at BER 1e-4, against 0.04 dB at five sigma
and 0.02 dB at eight (``make study-det-wordlength``).

The profiles that ``make study-det-ber`` trained at the points nearest
the float model's BER 1e-4 SNR all have SHIFT_E 7 and SHIFT_LLR 2. At PW50/T 2.0, for example,
the taps run from ``(63, 6, 38)`` to ``(85, 15, 21)``, ``lambda`` from 0 to
4 and the means from -4,015 to 4,042.
