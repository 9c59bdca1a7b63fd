NCO and interpolators
=====================

The interpolator unit (``ous_itp``) finds the baud instants of every beat
and interpolates the equalizer output at them. It is built from the NCO
(``ous_nco``), the sector bookkeeping (``ous_itp_seq``), a lane decoder
(``ous_itp_lane_dec``) and one interpolator bank per reader
(``ous_itp_bank``), which holds eight Farrow interpolators (``ous_farrow``,
each with its ``ous_itp_mu_table``) and the compactor. Beat ``b`` is on
``lad_*`` in cycle ``b + 27``, which is also the cycle in which the NCO
works on it, and its slots leave on ``itp_*`` in cycle ``b + 31``.

Pipeline
--------

The interpolators need samples 8 and 9 of the next beat, so they start one
cycle after the NCO, when that beat is on ``lad_data``.

====== ============================================= ===========================
cycle  work                                          registered at the end
====== ============================================= ===========================
b+27   NCO recurrence, instants and count ``n``,     ``itp_phase``, ``itp_step``,
       step update                                   ``itp_cnt_s1``,
                                                     ``itp_lane_s1``, ``itp_mu_s1``
b+28   lane decode, window ``x_-1 .. x_9``           ``itp_c1_s2`` .. ``itp_c3_s2``,
       (with offsets: shift, ``mu + F`` and carry),  ``itp_pow1_s2`` .. ``itp_pow3_s2``,
       coefficients ``C1 .. C3``, powers of mu,      ``itp_bidx_s2``, ``itp_track_s2``
       baud and sample index, tracking
b+29   ``T = C1 m1 + C2 m2 + C3 m3``                 ``itp_term_s3``
b+30   ``z = sat_10(x + round(683 T / 2^22))``,      ``itp_slot_*``, ``itp_bidx``,
       compactor                                     ``itp_sidx``, ``itp_track``
====== ============================================= ===========================

The slot lanes and phases, flags, epoch and indexes ride in registers next
to the Farrow stages. Slots past the count, and every slot of a beat that
is not active, carry 0 in data, lane and mu.

The NCO recurrence
------------------

The recurrence takes the phase ``P`` of the previous beat and must produce
the next one in the same cycle. Every adjustment lands within the beat it
reaches or the next one: with ``Q`` the place of the next regular instant
counted from the start of the next beat, ``V = Q + A`` is the next phase
when it is not negative, and a negative ``V`` means the moved instant still
falls in this beat. The beat then delivers it as one more instant, and the
next phase is ``V + T``. For example, at ``T = 2.0`` with ``P = 0.03`` and
``A = -0.1``, the regular instants are 0.03, 2.03, 4.03 and 6.03,
``Q = 0.03`` and ``V = -0.07``. The beat gets a fifth instant at 7.93 (lane
7, mu 59) and the next beat starts at 1.93.

We keep the work to one carry-save level, one carry-propagate add and a
select, as follows.

- The multiples ``k T`` for ``k = 1 .. 7`` are never computed in the loop.
  ``S``, ``3S``, ``5S`` and ``7S`` are registers that the step update writes
  together with ``S``, and the even multiples are shifts. The same four
  multiples of the clamped zone step are registered every cycle from
  ``cfg_step``.
- The instants ``P + k T`` are formed for both steps, so the start decode
  only picks among finished sums. The count ``n_0`` comes from the carry out
  of each of these adds, which a parallel-prefix tree gives long before the
  sum, and the same sums give the lane and mu of every regular instant.
- The adjustment is saturated to ``sat_20`` and checked against the epoch
  when it arrives, and zeroed if the check fails. The register holds
  ``A - 8`` samples, so each candidate ``V_j = P + j T - 8 + A`` is one
  carry-save level and one carry-select add, and its sign comes from a
  prefix tree on the carry-save pair. Because ``V_j + T = V_(j+1)``, the
  same candidates cover a negative ``V``.
- A beat with ``A = 0`` (start, inactive or held) needs no candidate. Its
  next phase is ``c_(n_0) - 8``, which is the low 25 bits of the instant
  ``c_(n_0)``. No select stands in front of the adders, and hold acts only
  in the final pick.
- The extra instant is ``c_(n_0) + A = 8 + V``, which always lies in lane
  7. Its mu is bits [21:16] of ``V_(n_0)``, and it takes slot ``n_0``.

On the hand-off beat the jump takes the place of ``A``, and from the moved
instant on the instants are ``S_a`` apart. ``acq_jump`` and ``acq_step``
arrive a cycle ahead, and on arrival we register ``J - 8``, ``J + S_a - 8``
and ``J - S_a - 8``, which give the candidates ``V``, ``V + S_a`` and
``V - S_a`` for every count, and ``J + S_a - 16`` and ``J - 7``, whose
carry-save sums we only take the signs of. The rows of the rule then
follow from three signs and the lane of the last regular instant:

========================================== ========= ============ ======
case                                       ``n``     ``P_next``   ``m``
========================================== ========= ============ ======
``V >= 0`` and ``V + S_a - 8 < 0``         ``n_0``   ``V``        0
``V + S_a - 8 >= 0``                       ``n_0``   ``V - S_a``  -1
``V < 0`` and the lane is free             ``n_0+1`` ``V + S_a``  0
``V < 0`` otherwise                        ``n_0``   ``V + S_a``  +1
========================================== ========= ============ ======

The moved instant lies at ``8 + V``, in lane 6 or 7 because
``|J| <= S_a / 2``. It is later than the lane ``L`` of the last regular
instant when ``L <= 5``, or when ``L = 6`` and ``V >= -1`` (the sign of
``V + 1``), and never when ``n_0 = 7``. Its lane and mu are bits [24:16]
of ``V_(n_0)``, as for a loop adjustment. ``m`` rides with the beat
(``itp_wrap_s1``) to the baud index, and leaves the unit from the same
register on ``itp_wrap`` with ``itp_wrap_valid``, a cycle after the NCO
cycle, so that no path runs from the NCO's last select into the register
file.

The hand-off adds 27 carry-save levels beside the 7 of the loop, so the
phase register has a large fan-out. The worst NCO path is the pick of the
next phase, with the slack given in the Timing document.

Frequency limit
~~~~~~~~~~~~~~~

The NCO keeps the tracking reference ``S_0`` and the limit ``L`` beside
``S``. A start beat loads ``S_0`` with the clamped zone step and takes
``L`` and its enable from ``cfg_freq_lim`` (zone word FREQ_LIM) with the
other zone fields, and a hand-off loads ``S_0`` with ``S_a``. A loop update
forms ``X = S + dS`` and compares it with four bounds: ``S_0 - L``,
``S_0 + L`` and the legal range. Each compare is the sign of ``S`` plus a
value registered on arrival, ``dS`` minus the bound, so no compare follows
an add.

``S_0 - L`` and ``S_0 + L`` are registered in the cycle after a load of
``S_0`` or ``L``. The next cycle registers their intersection with the
legal range, with a flag for each that falls outside it, and the cycle
after that the multiples 3, 5 and 7 of the two intersected bounds. The first loop
result after a start or a hand-off reaches the NCO nine beats later, so the
bounds and their multiples are settled by then. An update below ``S_0 - L``
or below the legal minimum loads the lower bound with its multiples, and an
update above either upper bound loads the upper one. FREQ_LIM is raised
when the limit bounded the update, and STEP_SAT when the legal range did,
which for a bound at the limit is the flag registered with it.

=================================== ============= ========== ==========
case                                new ``S``     FREQ_LIM   STEP_SAT
=================================== ============= ========== ==========
``X`` within both ranges            ``X``         0          0
``X < S_0 - L``, bound legal        ``S_0 - L``   1          0
``X < S_0 - L``, bound below range  minimum       1          1
``S_0 - L <= X <`` minimum          minimum       0          1
=================================== ============= ========== ==========

The upper side mirrors these rows.

Timing loop
-----------

A loop result for NCO beat ``t`` arrives on ``tl_loop_*`` in cycle
``t + 35``. It is registered and used in cycle ``t + 36``, which is the NCO
cycle of beat ``t + 9``. It is applied only if it is valid, its epoch equals
the epoch of beat ``t + 9``, and beat ``t + 9`` is active, is not a start
beat and has no hold. The unit does not check that beat ``t`` was tracking
and had no hold, because ``ous_tl`` raises the valid bit only for such
beats. A result that is not applied leaves ``A`` and ``dS`` at 0. Nothing
of an adjustment outlives the beat after the one it reached, so the end of
a sector leaves no state behind in the NCO apart from ``S``, ``S_0`` and
``L``.

The step is updated at the end of the NCO cycle, first match wins:

1. a start beat loads the clamped zone step into ``S`` and ``S_0``, also
   under hold;
2. hold keeps ``S``;
3. the hand-off beat loads the acquisition estimate into ``S`` and ``S_0``;
4. an applied loop result gives ``S + dS`` within the frequency limit and
   the legal range;
5. otherwise ``S`` is kept.

``S`` always lies within both ranges, so an active beat without a loop
result, for which the specification adds ``dS = 0``, keeps it too.

Acquisition hands off through the same door as a loop result. ``acq_*`` for
NCO beat ``t`` arrives in cycle ``t + 26``, one cycle ahead of the beat.
On ``acq_handoff`` the adjustment register takes ``acq_jump`` instead of
the loop result (there is none before the loop closes). The estimate and
its multiples 3, 5 and 7 are registered every cycle from ``acq_step``,
which is steady well before the hand-off, so rule 3 loads finished
multiples. The epoch moves on at the end of the hand-off beat, and the
epoch test of a loop result arriving in that cycle compares with the moved
epoch. The NCO also keeps ``P`` of the last start beat on
``itp_start_phase`` for acquisition. ``itp_step_sat`` and ``itp_freq_lim``
are high for one cycle after an update that raised them, and
``itp_step_sat`` also after a start beat whose zone step was clamped. ``itp_step`` is the ``S`` register
itself. A zone-error beat is not a start beat here, so it neither loads
the step nor moves the epoch.

Indexes and tracking
--------------------

``ous_itp_seq`` restarts the baud index, the sample index and the tracking
flag on every start beat (not on a zone-error beat) and captures HANDOFF and BYPASS from
``cfg_acq_mode`` when a start beat without zone error is on ``lad_sf``. The
baud index of a beat is the sum of the counts of the earlier active beats of
its sector, plus the ``m`` of a hand-off among them, and the sample index
advances by 8 every beat. In bypass mode the
first active beat whose baud index is at least HANDOFF sets the tracking
flag, which then stays set on every active beat until the next start.
Without BYPASS the flag is set from the beat after the one that
acquisition released (``acq_release``, hand-off or failure).

Interpolator bank
-----------------

A bank registers the beat under work with the last sample of the beat before
it, and takes samples 8 and 9 from ``lad_data``. Lane ``i`` gets
``x_(i-1) .. x_(i+2)`` and the mu of the instant in that lane (0 when the
lane did not fire). The Farrow stages hold these widths:

================== ======= ==========================================
value              bits    range
================== ======= ==========================================
``C1``, ``C2``     14      within 12 x 512
``C3``             14      within 8 x 512
``m1``             10      ``16 mu``, at most 1008
``m2``, ``m3``     10      from the table, at most 992 and 976
``T``              27      within 2^24
scaled sum         39      ``683 T + 2^21 + 2^22 x``
================== ======= ==========================================

Adding ``x`` at weight ``2^22`` before the shift gives the same result as
adding it after the shift, and saves an add. The compactor picks, for slot
``s``, the Farrow output of the lane of instant ``s``.

The bank is instantiated once per reader. With one reader (``OFFSET = 0``)
it is exactly the bank above.

Reader offsets
--------------

With ``READERS = 2`` each bank has ``OFFSET = 1`` and applies its reader's
offset from zone word OFFSET, following the datapath specification (reader
offsets). The offsets reach ``cfg_offset`` already clamped to [-128, 128] by
``ous_core``, which clamps them once for the interpolator and acquisition.
``ous_itp`` captures them when a start beat without zone error is on
``lad_sf``, which is the cycle before the banks interpolate that beat. The
NCO, the lane decoder, the slot lanes, the phases and the indexes are
shared, so both banks fire the same lanes and deliver the same count every
beat.

The offset ``o`` splits into an integer part ``I = o >>> 6`` and a fraction
``F = o & 63``. The bank works in the same cycle as before and adds two
small steps in front of the Farrow coefficients:

- The integer part picks one of five 12-sample windows out of samples -3 to
  11 of the beat (the last three samples of the beat before, the beat, and
  the first four of the next, which is on ``lad_data``). This is the static
  delay of the reader's stream. ``I`` changes only at a start beat, so the
  select is quasi-static.
- Each lane adds ``F`` to its ``mu``. The low six bits are the lane's new
  ``mu``, and the carry moves the lane's four samples one sample later in
  the window, so lane 7 with a carry reads samples 7 to 10 of the shifted
  stream.

For example, an offset of +26 (0.41 sample) with an instant in lane 7 at
``mu = 40`` gives ``mu = 2`` with a carry, and lane 7 interpolates between
samples 8 and 9 with window samples 7 to 10. A clamped offset of +128 has
no fraction, so the largest reach is sample 11, and the window holds a
constant zero in its top position that no lane reads.

At a zero offset the bank gives exactly the output of a bank without
offsets, which the two-bank unit tests rely on.

Each reader's equalizer adapts at the instant where its bank took slot 0,
so ``ous_itp`` also puts out, per reader, that lane plus 2 (0 to 11) and
its ``mu`` on ``itp_slot_pos``, reader ``r`` in bits ``[10r+9:10r]`` with
the lane on top. They are formed from slot 0's lane and ``mu`` and the
captured offset in the banks' first cycle, with the same carry, and ride
three registers to leave with the slots. ``ous_1r`` does not use them.

Reset
-----

Reset sets ``S`` and ``S_0`` to 2.0 (OUS_STEP_RESET) with the multiples
of ``S``, clears ``P``, ``L`` and its enable, the epoch, the indexes and
every flag and slot register, and sets the bounds to the legal range. The
registered zone-step multiples and the sample registers stay out of reset
and follow their inputs through it, so a start beat in the first cycle
after reset loads the right step.

Rules taken where the specification is silent
---------------------------------------------

=========================== ===================================================
case                        rule in the RTL and the model
=========================== ===================================================
indexes before any start    not defined after reset, the testbench does not
                            compare them
zone fields at the start    the zone step is taken from ``cfg_step`` of the
                            cycle before the start beat, and HANDOFF and
                            BYPASS from the start beat's own cycle. Both are
                            the same under the capture lock of ``ous_ctl``.
=========================== ===================================================

Verification
------------

The unit testbench (``dv/unit/itp``) drives beats, sector flags, hold and
zone fields, and plays the part of ``ous_tl`` and ``ous_acq``: it sends the
loop result of beat ``t`` in cycle ``t + 35`` whenever the model marks beat
``t`` tracking and without hold, with the model's epoch, unless the test
corrupts it, and it sends hand-offs and failures a cycle ahead of their
beat. Its model (``itp_ref_pkg``) is written from the datapath
specification with plain integer arithmetic. Every beat we compare the
whole slot bus, the indexes, epoch, tracking, flags and hold, and every
cycle ``P``, ``S``, ``S_0``, the epoch and the STEP_SAT and FREQ_LIM
pulses. Each test also fails if the case it is meant to reach never
happened. ``make test-itp`` runs them with fixed seeds, two of them from a
random register state and three with two banks (``tb_ous_itp_two``,
offsets at 0).

============ ===================================================================
test         what it reaches
============ ===================================================================
boundary     instants on lane boundaries with zero fraction, and an instant
             exactly at the end of a beat (steps 2, 1.5 and 4/3)
adj_rule     at steps 8/7 (clamped to OUS_STEP_MIN), 8/6, 8/5, 2, 8/3,
             OUS_STEP_MIN and OUS_STEP_MAX: adjustments of both signs up to
             the eighth-sample limit and past it, runs of them at the limit,
             extra instants at every step and as the seventh slot
handoff      hand-offs at steps from OUS_STEP_MIN to OUS_STEP_MAX with jumps
             over [-S_a/2, S_a/2], both ends included, and jumps aimed from
             the model's phase at each row of the hand-off rule (m = 0, an
             extra instant, m = +1 and m = -1), acquisition failures, and
             tracking after each
freq_lim     the frequency limit reached both ways, also together with the
             legal range at both ends, under hold, across a change of the
             loop's increments as a gear shift makes it, around a hand-off
             estimate, with a zero limit and with the limit disabled
step_sat     ``S`` driven into both limits, zone steps at, below and above them
seven        one-beat sectors at the smallest step (7 slots, then an end beat
             with none)
hold_track   hold during tracking freezes ``S`` and discards loop results
epoch        back-to-back sectors and corrupted epochs discard loop results
start_hold   a start beat under hold loads the zone step
reset        reset in mid-sector with the gate held high, so the first beat after
             it is a start beat
zone_err     zone-error pulses between sectors, which move neither the epoch nor
             the indexes, and loop results dropped after the end of a sector
random       random sectors, steps, limits, hand-offs, holds, zone errors and
             loop results
============ ===================================================================

The NCO has no gears of its own, so ``freq_lim`` stands in for a gear shift
by changing the size of the increments at a fixed beat, which is all that a
shift changes for the NCO.

The checker ``ous_itp_chk`` is bound to every instance of the unit and
asserts:

- the slot count equals the number of instants of the beat on active beats,
  counted from ``P``, ``T`` and ``A`` in the checker, as ``n_0`` or
  ``n_0 + 1`` and never above 7, every active beat has at least two regular
  instants, and empty slots are 0;
- the one-beat rule: ``P_next`` equals ``V`` when ``V >= 0`` and ``V + T``
  otherwise, so an adjustment has taken full effect by the end of the beat
  after the one it was meant for;
- on the hand-off, ``A`` is the jump, ``P_next``, the count and ``m`` follow
  the row of the hand-off rule, and ``P_next + S_a`` stays below 8 samples;
- ``A`` is 0 on beats that are not active and under hold, and a loop
  result's ``A`` is the saturated ``sat_20`` of the result;
- ``S`` equals the clamped zone step after a start beat and the estimate
  after a hand-off, is unchanged under hold and on beats that are not
  active, is always in the legal range, follows rule 4 with its two flags
  on every loop update, and lies within ``[S_0 - L, S_0 + L]`` after a loop
  update with the limit enabled;
- ``S_0`` and ``L`` change only on a start beat and ``S_0`` also on the
  hand-off;
- timestamps rise strictly within a sector, modulo 2^22.
