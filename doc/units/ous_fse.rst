Equalizer
=========

``ous_fse`` is the fractionally spaced equalizer of one reader: a 16-tap FIR
at the ADC rate whose taps adapt by sign-sign LMS. Eight ``ous_fse_lane``
instances form the eight outputs of a beat, and ``ous_fse_lms`` holds the
taps, the regressor history and the update. The error that drives the
update is formed in the slicer by ``ous_tl_lms``. ADC beat ``b`` reaches the
equalizer in cycle ``b + 3`` and leaves it in ``b + 7``.

Filter
------

Each lane forms ``sat_10(round_8(sum h_m v_(n-m)))`` over 16 samples in
three stages behind an input register.

===== ============================================ ==========================
cycle work                                         registered at the end
===== ============================================ ==========================
b+3   FE beat on the port, tap load on a start     ``fse_cur_s1``,
      beat                                         ``fse_hist_s1``, taps
b+4   16 products of 8 x 10 bits, added in pairs   ``fse_pair_s2``, 8 x 19 bits
b+5   two adder levels, pairs to halves            ``fse_half_lo_s3``,
                                                   ``fse_half_hi_s3``, 21 bits
b+6   last add with the rounding constant, shift   ``fse_data``
      and saturation
===== ============================================ ==========================

The window is 23 samples: the current beat, the beat before and lanes 1 to
7 of the beat before that. Lane ``i`` uses samples ``i`` to ``i + 15`` of
it, with tap 0 on the newest. The full sum needs 22 bits, and no stage can
overflow because 16 products of at most 2^16 stay below 2^21.

The taps are loaded at the end of the cycle in which the start beat is on
``fe_data``, and the same beat is multiplied one cycle later. The whole start
beat, including outputs whose window reaches into earlier beats, therefore
uses the new taps, and no bypass multiplexer sits in front of the
multipliers. The input register, the history and the taps are reset, so the
history is 0 after reset. The product and sum registers hold data only and
have no reset. The flags and hold are delayed in reset registers.

Adaptation
----------

The taps are the top 10 bits of 16 accumulators of 16 bits
(``fse_lms_acc``), so the multipliers read flops directly and an update
costs the filter nothing. A start beat without zone_err loads every
accumulator with its zone tap shifted up by 6, and captures LMS_EN, the
main tap (as a one-hot mask) and the step. We keep the step as two
ready-made 17-bit constants, ``+2^k`` and ``-2^k``, so the update is a
single add.

The difficulty is alignment. The error of a baud is known only after the
look-ahead delay, the interpolator and the slicer, 29 cycles after its FE
beat left the first FIR stage, and by then we also need the baud's lane and
mu. So we keep the FE beats a second time in a history line of 31 beats
(``fse_lms_hist``, 1,984 flops without reset), fed from ``fse_cur_s1``. When
the error of beat ``b`` arrives, the four oldest entries hold FE beats
``b - 2`` to ``b + 1``, which are exactly the beats that the regressor of
any lane can touch.

===== ====================================================================
cycle beat ``b`` in the adaptation
===== ====================================================================
b+4   FE beat ``b`` in the first FIR stage, enters the history line
b+31  slots of NCO beat ``b`` at the slicer. ``ous_tl_lms`` forms the sign
      of ``z - d`` of slot 0 for all four histories ``(a(-1), a(-2))``
b+32  the decision chain picks one of the four signs. Tracking, hold and
      gear of the beat give ``tl_lms_valid``
b+33  ``tl_lms_*`` and slot 0's lane and mu at the equalizer. The 17 FE
      samples ``v(n-15)`` to ``v(n+1)``, ``n = 8b + lane``, are picked from
      the four oldest history entries (``fse_lms_points_s1``)
b+34  ``64 v(n-m) + mu (v(n-m+1) - v(n-m))`` for each tap and its sign
      (``fse_lms_x_neg_s2``)
b+35  every tap but the main one steps by ``-2^k`` where the two signs
      agree and ``+2^k`` where they differ, with saturation
b+36  FE beat ``b + 32`` is the first to use the new taps
===== ====================================================================

In samples, the regressor of tap ``m`` sits ``m`` samples before the baud's
instant, with the same lane and mu. For example, a baud in lane 2 with mu 16
of beat ``b`` has ``n = 8b + 2``, and tap 0's regressor is
``(48 v(8b+2) + 16 v(8b+3)) / 64``, a quarter of the way from sample
``8b + 2`` to ``8b + 3``. Tap 15's is the same mix of ``v(8b-13)`` and
``v(8b-12)``, which lie in beat ``b - 2``. Lane 7 reaches ``v(8b+8)``, the
first sample of beat ``b + 1``.

Only the signs matter, so the interpolation is linear and kept exact: one
9 x 7-bit product and one add per tap. We decide the error sign from the
candidate compares of the slicer's method, not from ``d``, because ``d``
needs the decision of the same baud. With ``w = z - th`` the error is
``w - g0`` for ``w >= 0`` and ``w + g0`` otherwise, so two more compares per
history (``z`` against ``th + g0`` and ``th - g0``) give the sign directly.

Only one start-of-sector rule is needed for the updates in flight. The
updates of beats before a start beat (zone error or not) must be dropped,
and the history and error paths are fixed pipelines, so a counter of cycles
since the last start beat (``fse_lms_age``, saturating at 31) is enough. An
update is applied only when the counter is full, which happens exactly when
the beat it came from is not older than that start beat. An update is also
refused in the cycle of a start beat, so an update and a load never meet.

``ous_tl`` sets ``tl_lms_valid`` for a beat that is tracking, has no hold
and is past gear 0. LMS_EN is checked in the equalizer, so the error
inputs of ``ous_fse`` carry nothing reader specific.

Two readers
-----------

In ``ous_2r`` the core builds both equalizers with ``READERS = 2`` and
drives them from the one error sign of the joint stream, which reaches
them in cycle ``b + 36``, three cycles later than in ``ous_1r``. Each
equalizer gets its own position of the baud, the lane and ``mu`` at which
its interpolator bank took slot 0 after the reader's offset. The bank's
lane runs from -2 to 9, so the port carries it plus 2 in four bits.

The parameter changes three things in ``ous_fse_lms``:

- The history line is 35 beats long (``OUS_LMS_HIST_2R``, 2,240 flops)
  instead of 31, and the samples are picked from its five oldest entries,
  FE beats ``b - 3`` to ``b + 1``. Lane -2 needs lane 7 of beat
  ``b - 3``, and the three cycles of the joint equalizer make up the rest.
- The start-of-sector counter runs to 34, so that an update written at the
  end of cycle ``b + 38`` is applied only if no start beat came after beat
  ``b``. The first beat with the new taps is ``b + 35``
  (``OUS_LMS_DELAY_2R``).
- ``cfg_fse_flip``, the sign bit of the reader's centre joint tap, is
  captured on the start beat with FSE_CTRL and inverts the error sign in
  the tap update. The core ties it to 0 in ``ous_1r``.

With one reader the parameter leaves the unit exactly as described above.

Tap snapshot
------------

``ous_fse`` puts its taps out on ``fse_taps`` and the end flag of the beat
in its first FIR stage on ``fse_end``. ``ous_ctl_snap`` in the register file
copies all taps of every reader in one cycle, on a TAKE write or on the end
beat of a pending AT_END request, so software never sees a mix of two
updates.

Checkers and results
--------------------

``ous_fse_chk`` asserts that the taps change only on a start beat without
zone_err or on an applied update (``fse_lms_apply``), that they load the
staged taps on a start beat, and the flag and hold latency.

The equalizer's cells and slack, alone and inside ``ous_1r``, are on the
timing page (``make synth-unit UNIT=ous_fse`` and ``make synth``).
