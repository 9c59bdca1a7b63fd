Front end, equalizer and look-ahead delay
=========================================

The front end (``ous_fe`` with its detectors in ``ous_fe_det``), the
equalizer (``ous_fse`` with eight ``ous_fse_lane``) and the look-ahead delay
(``ous_lad``) are fixed-latency pipelines without any handshake. ADC beat
``b`` is on ``adc_data`` in cycle ``b``, leaves the front end in cycle
``b + 3``, the equalizer in ``b + 7`` and the delay line in ``b + 27``. The
sector flags and the hold bit travel in registers beside the data, so every
unit sees the flags of the beat it is working on.

Front end
---------

We spend the first stage on the offset and the second on the gain, because
the gain multiply wants a cycle of its own. The loop errors are formed from
the same registers afterwards.

===== ============================================ ==========================
cycle work                                         registered at the end
===== ============================================ ==========================
b     ADC beat on the port                         ``fe_adc_s1``
b+1   ``u_i = 16 c_i - dcq``, ``|u_i|``, raw sum   ``fe_u_s2``, ``fe_umag_s2``,
      ``s_b``, capture on the start beat           ``fe_raw_sum_s2``
b+2   ``v_i = sat_8(round_10(u_i g))``, ``e_dc``,  ``fe_data``, ``fe_hold``,
      both detectors                               ``fe_dc_err_s3``
b+3   offset update, gain error ``e_g`` from       ``fe_dc_acc``,
      ``fe_data``                                  ``fe_gain_err_s4``
b+4   gain update                                  ``fe_gain_acc``
===== ============================================ ==========================

Loop delays
~~~~~~~~~~~

Beat ``b`` reads ``fe_dc_acc`` in cycle ``b + 1`` and ``fe_gain_acc`` in
cycle ``b + 2``. Its own offset update is written at the end of cycle
``b + 3`` and its gain update at the end of cycle ``b + 4``, so both reach
beat ``b + 3`` first, and beats ``b + 1`` and ``b + 2`` still see the old
values. Each accumulator adds to its current value in a single cycle, so
updates from consecutive beats are never lost.

An update is made only when the beat is active, has no hold and its loop is
enabled. The hold of beat ``b`` is known when the beat sits on ``fe_data``
in cycle ``b + 3``, and that is where we take the decision. The gain error,
its shift and the decision are registered for the next cycle together, so a
new start beat that recaptures FE_CTRL in between cannot change an update
that is still in flight.

GAIN_LOAD writes ``FE_GAIN << 8`` at the end of cycle ``s + 1`` of start
beat ``s``, in time for the multiply of that beat. The gain update of beat
``s - 3`` lands in the same cycle and is dropped, because the start beat must
see the loaded value. An update from beat ``s - 2`` is added to the loaded
gain and first shows on beat ``s + 1``. Both beats can only belong to the
sector before.

Example: unit gain, DC loop enabled with ``k_dc = 0`` and every lane at
ADC code 2 from start beat 60 on. Beats 60 to 62 give ``v = 8``. Beat 63
sees the update of beat 60 (``dc_acc = 256``, ``dcq = 16``) and gives 4,
then 0, -4, -6, -6, -4, -1 and 2 follow as the loop overshoots.

Detectors
~~~~~~~~~

The asperity detector adds the raw sum of the beat to the one before it,
which is kept in ``fe_raw_sum_s3``. An exceeding beat loads the hangover
counter ``fe_hang_cnt`` with the captured hangover, and the flag stays set
while the counter counts down to 0. The dropout detector sums ``|u_i|``,
registered in the first stage, and counts consecutive low beats in
``fe_low_run`` (saturating at 255). We keep the captured beat count minus
one, so the compare of the run needs no adder. ``fe_hold`` and
``fe_hold_event`` are registered from the same next-state terms as the two
flags, so hold is exactly their OR.

Captured fields
~~~~~~~~~~~~~~~

The fields below are taken from the ``cfg_`` ports in cycle ``s + 1`` of a
start beat without zone_err, and they apply from beat ``s`` on. Their reset
value is 0, which leaves both loops and both detectors off.

================== ==================== ================================
register           source               field
================== ==================== ================================
``fe_gref``        FE_CTRL [7:0]        gain reference
``fe_kdc``         FE_CTRL [11:8]       offset shift
``fe_kgain``       FE_CTRL [15:12]      gain shift
``fe_dc_en``       FE_CTRL [17]         offset loop enable
``fe_gain_en``     FE_CTRL [18]         gain loop enable
``fe_ta_thresh``   TA_CTRL [9:0]        asperity threshold
``fe_ta_hang``     TA_CTRL [23:16]      hangover beats
``fe_do_thresh``   DROPOUT_CTRL [13:0]  dropout threshold
``fe_do_need``     DROPOUT_CTRL [23:16] low beats needed, minus one
================== ==================== ================================

Every front-end register is reset, the datapath included. The front end
therefore delivers zeros in the three cycles after reset, and the equalizer
history fills with zeros, as the datapath specification requires.

Equalizer
---------

The equalizer and its LMS adaptation have their own note (``ous_fse.rst``).

Look-ahead delay
----------------

``ous_lad`` is a line of ``DEPTH`` flop stages, ``WIDTH`` bits wide. The top
``CTRL_W`` bits of every stage carry the flags and hold and are reset. The
rest carries data and has no reset. The core packs ``{hold, sf, data}``, so
the default of 5 fits one set of flags.

========= ======= ==========================================
parameter default meaning
========= ======= ==========================================
WIDTH     85      bits per beat
DEPTH     20      beats of delay
CTRL_W    5       top bits that are reset (flags and hold)
========= ======= ==========================================

Checkers and results
--------------------

``ous_fe_chk`` asserts that ``fe_dc_acc`` and ``fe_gain_acc`` hold their
value on updates from beats that are inactive or held (it derives the
active flag from ``ctl_sf`` itself), that GAIN_LOAD loads the gain, that
hold is the OR of the two flags, that the hold event is hold on an active
beat, and the flag latency.

Synthesized alone at the slow corner against the block's SDC, each unit
meets the 3.0 ns clock by the layout estimate: ``ous_fe`` with about 3,200
cells and ``ous_lad`` with 1,700 flops. The equalizer's figures are on the
timing page.
