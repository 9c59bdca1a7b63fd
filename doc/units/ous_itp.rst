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
b+27   NCO recurrence, instants and count ``n``,     ``itp_phase``, ``itp_carry``,
       step update                                   ``itp_step``, ``itp_cnt_s1``,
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

The recurrence takes the phase ``P`` and carry ``C`` of the previous beat
and must produce the next ones in the same cycle. We keep it to one
carry-save level, one carry-propagate add and a select, as follows.

- The multiples ``k T`` for ``k = 1 .. 8`` are never computed in the loop.
  ``S``, ``3S``, ``5S`` and ``7S`` are registers that the step update writes
  together with ``S``, and the even multiples are shifts. The same four
  multiples of the clamped zone step are registered every cycle from
  ``cfg_step``.
- The instants ``P + k T`` are formed for both steps, so the start decode
  only picks among finished sums. Their top bits give the count, and the
  same sums give the lane and mu of every instant.
- A loop result is checked against the epoch when it arrives, and ``A`` is
  zeroed then if the check fails. Hold is the only select left in front of
  the adders.
- Each candidate ``R_k = P + k T + A + C`` is one carry-save level and one
  carry-select add. From them we form, for every possible count ``j``,
  ``V_j = R_j - 8`` and ``W_j = R_(j+1) - 16 + 1/64``, with the constants
  folded into the carry-save step. ``W_j`` equals ``V_j - U`` with the clamp
  ``U = 8 - T - 1/64``, because ``R_(j+1) = R_j + T``.
- The count and the clamp result pick ``P_next`` and ``C_next`` in one step:
  ``P_next`` is 0, ``U`` or ``V``, and ``C_next`` is ``sat_26(V)``,
  ``sat_26(W)`` or 0. A start beat or an inactive beat takes
  ``P_next = c_n - 8`` from its own instants, with ``C_next = 0``.

The step update runs beside the recurrence. A loop result registers ``dS``
together with ``3 dS``, ``5 dS`` and ``7 dS``, so the new multiples of ``S``
are one add each. The clamp tests ``S + dS`` against the limits and, when it
fires, loads the constant multiples of the limit.

The worst NCO path in the full-size synthesis has 189 ps of slack at
3.0 ns (``make synth``, see the timing page).

Timing loop
-----------

A loop result for NCO beat ``t`` arrives on ``tl_loop_*`` in cycle
``t + 35``. It is registered and used in cycle ``t + 36``, which is the NCO
cycle of beat ``t + 9``. It is applied only if it is valid, its epoch equals
the epoch of beat ``t + 9``, and beat ``t + 9`` is active, is not a start
beat and has no hold. The unit does not check that beat ``t`` was tracking
and had no hold, because ``ous_tl`` raises the valid bit only for such
beats. A result that is not applied leaves ``A`` and ``dS`` at 0. The carry
is used on the same beats, so it is dropped on the end beat of a sector and
starts from 0 in the next one.

The step is updated at the end of the NCO cycle, first match wins:

1. a start beat loads the clamped zone step, also under hold;
2. hold keeps ``S``;
3. the hand-off beat loads the acquisition estimate;
4. an applied loop result gives ``S + dS``, clamped to the legal range;
5. otherwise ``S`` is kept.

``S`` is always in range, so an active beat without a loop result, for which
the specification adds ``dS = 0``, keeps it too.

Acquisition hands off through the same door as a loop result. ``acq_*`` for
NCO beat ``t`` arrives in cycle ``t + 26``, one cycle ahead of the beat.
On ``acq_handoff`` the adjustment register takes ``acq_jump`` instead of
the loop result (there is none before the loop closes), so the jump goes
through the carry-save candidates, the clamp and the carry like any ``A``.
The estimate and its multiples 3, 5 and 7 are registered every cycle from
``acq_step``, which is steady well before the hand-off, so rule 3 loads
finished multiples. The epoch moves on at the end of the hand-off beat, and
the epoch test of a loop result arriving in that cycle compares with the
moved epoch. The NCO also keeps ``P`` of the last start beat on
``itp_start_phase`` for acquisition. ``itp_step_sat`` is high for
one cycle after a clamp, including the clamp of a zone step outside the
range. ``itp_step`` is the ``S`` register itself. A zone-error beat is not a
start beat here, so it neither loads the step nor moves the epoch.

Indexes and tracking
--------------------

``ous_itp_seq`` restarts the baud index, the sample index and the tracking
flag on every start beat (not on a zone-error beat) and captures HANDOFF and BYPASS from
``cfg_acq_mode`` when a start beat without zone error is on ``lad_sf``. The
baud index of a beat is the sum of the counts of the earlier active beats of
its sector, and the sample index advances by 8 every beat. In bypass mode the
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
offsets). ``ous_itp`` clamps each offset to [-128, 128] and captures it when
a start beat without zone error is on ``lad_sf``, which is the cycle before
the banks interpolate that beat. The NCO, the lane decoder, the slot lanes,
the phases and the indexes are shared, so both banks fire the same lanes and
deliver the same count every beat.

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

Reset sets ``S`` to 2.0 (OUS_STEP_RESET) with its multiples and clears
``P``, ``C``, the epoch, the indexes and every flag and slot register. The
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
zone fields, and plays the part of ``ous_tl``: it sends the loop result of
beat ``t`` in cycle ``t + 35`` whenever the model marks beat ``t`` tracking
and without hold, with the model's epoch, unless the test corrupts it. Its
model (``itp_ref_pkg``) is written from the datapath specification with
plain integer arithmetic. Every beat we compare the whole slot bus, the
indexes, epoch, tracking, flags and hold, and every cycle ``P``, ``C``,
``S``, the epoch and the STEP_SAT pulse. Each test also fails if the case
it is meant to reach never happened. ``make test-itp`` runs them with fixed
seeds, two of them from a random register state and two with two banks
(``tb_ous_itp_two``, offsets at 0).

============ ===================================================================
test         what it reaches
============ ===================================================================
boundary     instants on lane boundaries with zero fraction, and an instant
             exactly at the end of a beat (steps 2, 1.5 and 4/3)
adj_clamp    adjustments of +8 and -8 samples, clamped both ways with carry,
             runs of them that saturate the carry, and the carry dropped at
             the end of a sector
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
random       random sectors, steps, holds, zone errors and loop results
============ ===================================================================

The checker ``ous_itp_chk`` is bound to every instance of the unit and
asserts:

- the slot count equals the number of instants of the beat on active beats,
  counted from ``P`` and ``T`` in the checker, every beat has 1 to 7
  instants, and empty slots are 0;
- the carry is used on every active beat after the start beat, ``A`` and
  ``C`` are 0 on all other beats, ``P_next + C_next = Q + A + C`` whenever
  ``V`` fits the carry, and ``P_next`` never exceeds the clamp;
- ``S`` equals the clamped zone step after a start beat, is unchanged under
  hold and on beats that are not active, and is always in the legal range;
- timestamps rise strictly within a sector, modulo 2^22.
