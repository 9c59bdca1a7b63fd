Unit contracts
==============

The core is a chain of fixed-latency units. Nothing before the packer
stalls, so the only handshake inside the block is the slot count of each
beat. Every unit takes ``clk`` and the synchronized active-low reset
``rst_n``, and registers its outputs. This page lists what passes between
units and when. Formats are those of the datapath specification.

An output is named after the unit that drives it (``fe_``, ``fse_``,
``acq_``, ``lad_``, ``itp_``, ``jeq_``, ``tl_``, ``sm_``, ``pck_``, ``ctl_``). Zone
and global fields reach a unit as ``cfg_`` inputs straight from the staging
registers; the unit captures them on its own start beat. The reader offsets
of zone word OFFSET are the one exception: ``ous_core`` clamps them to
[-128, 128] in the same cycle, once for ``ous_itp`` and ``ous_acq``.
Multi-lane buses put lane or slot ``i`` in bits ``[W*i+W-1:W*i]``.

Beat bus
--------

Every stage passes the sector flags (``_sf``, 4 bits: start, end, active,
zone_err, see ``OUS_SF_*``) and the hold bit (``_hold``) with its data.

ous_ctl
-------

Register file, zone table, staging, read-gate sequencer and interrupt.

=================== === ==== ============================================
signal              dir bits meaning
=================== === ==== ============================================
rd_gate, zone_sel   in  1, 4 top-level inputs, sampled with the ADC beat
apb_*               i/o      APB4 slave
ctl_sf              out 4    flags of ADC beat b, valid in cycle b+1
ctl_zone_stage      out 1024 staging copy, word w in [32w+31:32w]
ctl_sync_pattern    out 32   SYNC_PATTERN register
ctl_sync_ctrl       out 32   SYNC_CTRL register
ctl_sync_window     out 32   SYNC_WINDOW register
ctl_ta_ctrl         out 32   TA_CTRL register
ctl_dropout_ctrl    out 32   DROPOUT_CTRL register
irq                 out 1    interrupt
fe_hold_event       in  1    hold on an active beat (STATUS.HOLD)
itp_step            in  24   NCO step (NCO_STEP)
itp_step_sat        in  1    step clamped (STATUS.STEP_SAT)
sm_found            in  1    mark accepted, with sm_stamp_bidx/time
sm_stamp_bidx       in  16   baud index of the mark
sm_stamp_time       in  22   timestamp of the mark
sm_miss             in  1    sync miss (STATUS.SYNC_MISS)
acq_fail            in  1    acquisition failure (STATUS.ACQ_FAIL)
acq_rb_valid        in  1    write ACQ_STEP, ACQ_PHASE and ACQ_MAG
acq_rb_step         in  32   with acq_rb_phase and acq_rb_mag, 32 each
pck_close_valid     in  1    a close was decided, with pck_close_info
pck_close_info      in  22   [15:0] bauds, [16] bad, [17] sync found,
                             [18] sync miss, [19] acq fail, [20] zone
                             error, [21] drop (SECTOR_INFO layout)
pck_tlast_written   in  1    a TLAST beat entered the FIFO
pck_overflow        in  1    STATUS.OVERFLOW
pck_close_lost      in  1    STATUS.CLOSE_LOST
fse_taps            in  160R taps in use of every reader, for the snapshot
fse_end             in  1    end flag of the beat in the first FIR stage
=================== === ==== ============================================

ous_fe (one per reader)
-----------------------

=================== === ==== ============================================
adc_data            in  48   ADC beat, registered on entry
ctl_sf              in  4    flags aligned with the first register stage
cfg_fe_ctrl         in  32   zone word FE_CTRL
cfg_fe_gain         in  12   zone word FE_GAIN [11:0]
cfg_ta_ctrl         in  32   TA_CTRL
cfg_dropout_ctrl    in  32   DROPOUT_CTRL
fe_data             out 64   8 x 8-bit FE output of beat b in cycle b+3
fe_sf, fe_hold      out 4, 1 flags and hold of the same beat
fe_hold_event       out 1    pulse: hold on an active beat
=================== === ==== ============================================

ous_fse (one per reader)
------------------------

Parameter ``READERS`` (1 or 2).

=================== === ==== ============================================
fe_data/sf/hold     in       FE output
cfg_fse_taps        in  160  tap m in [10m+9:10m]
cfg_fse_ctrl        in  32   zone word FSE_CTRL
cfg_fse_flip        in  1    sign of the reader's centre joint tap
tl_lms_valid        in  1    update from beat b, in cycle b+33 (b+36)
tl_lms_err_neg      in  1    error of its slot 0 is negative
tl_lms_lane         in  3/4  lane of its slot 0 (plus 2 with two readers)
tl_lms_mu           in  6    mu of its slot 0
fse_data            out 80   8 x 10-bit output of beat b in cycle b+7
fse_sf, fse_hold    out 4, 1
fse_taps            out 160  taps in use, tap m in [10m+9:10m]
fse_end             out 1    end flag of the beat in the first FIR stage
=================== === ==== ============================================

The LMS inputs of beat ``b`` arrive in cycle ``b + 33``. Its update is
written at the end of cycle ``b + 35`` and first used for beat ``b + 32``.
With ``READERS = 2`` every one of these is three cycles later, and the
update is first used for beat ``b + 35``.
The design note ``units/ous_fse.rst`` explains the filter and the
adaptation.
ous_acq
-------

Parameter ``READERS`` (1 or 2).

=================== === ======= =========================================
fse_data            in  80R     equalizer output of beat b in cycle b+7
fse_sf, fse_hold    in  4, 1    flags of reader 0, OR of the readers' hold
cfg_step, cfg_rstep in  24, 24  zone STEP and RSTEP
cfg_acq_mode        in  32      zone word ACQ_MODE (BYPASS)
cfg_acq_win         in  32      zone word ACQ_WIN
cfg_acq_limit       in  32      zone word ACQ_LIMIT
cfg_acq_ref         in  32      zone word ACQ_REF
cfg_offset          in  9R      reader offsets, clamped (READERS = 2)
cfg_jeq             in  160     zone words JEQ_TAP (READERS = 2)
itp_start_phase     in  25      P_s from ous_itp
acq_handoff         out 1       to ous_itp, for NCO beat t in cycle t+26
acq_release         out 1
acq_jump            out 26
acq_step            out 24
acq_fail            out 1       pulse: STATUS.ACQ_FAIL, cycle t+26
acq_bad             out 1       to ous_pck: sector failed, with its end
                                beat in cycle e+35
acq_rb_valid        out 1       pulse: write the readback registers
acq_rb_step         out 32      ACQ_STEP layout
acq_rb_phase        out 32      ACQ_PHASE layout
acq_rb_mag          out 32      ACQ_MAG layout
=================== === ======= =========================================

The unit reads its zone fields in cycles s+6 to s+22 of a sector that
starts with beat s (from s+5 with two readers, which take RSTEP and OFFSET
a cycle earlier for the offset angles), stage by stage, and relies on the
capture lock of ``ous_ctl`` to keep ``cfg_*`` steady over that span. Its
results for NCO beat t are on ``acq_*`` in cycle t+26.

ous_lad
-------

A delay line of ``DEPTH`` beats (20) and ``WIDTH`` bits, holding the
equalizer output, flags and hold of every reader. Parameters ``WIDTH`` and
``DEPTH``; ports ``lad_in`` and ``lad_out``. Output of beat b in cycle b+27.

ous_itp
-------

Parameter ``READERS`` (1 or 2).

=================== === ======= =========================================
lad_data            in  80R     equalizer output per reader
lad_sf, lad_hold    in  4, 1
cfg_step            in  24      zone STEP
cfg_acq_mode        in  32      zone word ACQ_MODE
cfg_offset          in  9R      reader offsets, clamped, applied when
                                READERS = 2
tl_loop_valid       in  1       loop result of NCO beat t in cycle t+35
tl_loop_adj         in  26      A
tl_loop_dstep       in  16      dS
tl_loop_epoch       in  4       epoch of beat t
acq_handoff         in  1       NCO beat t is the hand-off beat, cycle t+26
acq_release         in  1       beat t ends acquisition (hand-off or
                                failure), cycle t+26
acq_jump            in  26      J of the hand-off, with acq_handoff
acq_step            in  24      S_a, steady from before the hand-off
itp_slot_cnt        out 3       n, 0 on beats that are not active
itp_slot_data       out 70R     7 x 10-bit interpolated samples
itp_slot_lane       out 21      7 x 3-bit lane
itp_slot_mu         out 42      7 x 6-bit mu
itp_slot_pos        out 10R     per reader, slot 0's lane plus 2 and mu
                                after the offset
itp_bidx            out 16      baud index of slot 0
itp_sidx            out 16      sample index of lane 0
itp_epoch           out 4
itp_track           out 1       the beat is tracking
itp_sf, itp_hold    out 4, 1
itp_start_phase     out 25      P of the last start beat, from cycle s+28
itp_step            out 24      the S register
itp_step_sat        out 1       pulse: S clamped
=================== === ======= =========================================

The slot outputs of NCO beat t are valid in cycle t+31. A loop result on
``tl_loop_*`` or a hand-off on ``acq_*`` in cycle c is registered and used
by the NCO in cycle c+1. A bench that drives ``ous_itp`` alone ties the
``acq_*`` inputs to 0, which is acquisition that never releases the loop.
Both banks deliver the same count, lanes and phases; only the data differ.

ous_jeq (ous_2r only)
---------------------

=================== === ======= =========================================
itp_*               in          slot bus of both readers (``itp_slot_data``
                                140 bits, reader r in [70r+69:70r])
lad_sf              in  4       flags on the NCO input, to load the taps
                                and clear the history before a start beat
cfg_jeq_taps        in  100     reader r tap m in [50r+10(m+2)+9:50r+10(m+2)]
jeq_slot_cnt        out 3       joint slot bus of beat t in cycle t+34,
jeq_slot_data       out 70      with the layout of the ``itp_*`` bus of
jeq_slot_lane/mu    out 21, 42  one reader
jeq_bidx, jeq_sidx  out 16, 16
jeq_epoch           out 4
jeq_track           out 1
jeq_sf, jeq_hold    out 4, 1
=================== === ======= =========================================

In ``ous_1r`` the ``jeq_*`` wires of the core carry the ``itp_*`` bus
unchanged.

ous_tl
------

=================== === ==== ============================================
itp_*               in       slot bus of the single stream (the joint
                             stream in ous_2r, three cycles later)
cfg_target          in  32   zone word TARGET
cfg_loop_gain       in  32   zone word LOOP_GAIN
cfg_gear            in  32   zone word GEAR
tl_loop_*           out      loop result of beat t in cycle t+35
tl_slot_cnt         out 3    decisions of beat t in cycle t+33
tl_slot_sample      out 56   7 x 8-bit stream samples
tl_slot_bit         out 7    tentative bits
tl_slot_lane/mu     out      passed through
tl_bidx, tl_sidx    out 16   passed through
tl_sf               out 4
tl_lms_valid        out 1    beat t may adapt the equalizer (tracking, no
                             hold, gear 1 or 2), in cycle t+33
tl_lms_err_neg      out 1    z - d of slot 0 of beat t is negative
=================== === ==== ============================================

ous_sm
------

=================== === ==== ============================================
tl_slot_*, tl_*     in       stream bus
cfg_sync_pattern    in  32
cfg_sync_ctrl       in  32
cfg_sync_window     in  32
sm_slot_cnt         out 3    stream bus delayed to cycle t+35
sm_slot_sample      out 56
sm_slot_bit         out 7
sm_sf               out 4
sm_sync_found       out 1    on the end beat: a mark was accepted
sm_sync_miss        out 1    on the end beat: the sector is a sync miss
sm_found            out 1    pulse to ous_ctl, with the stamp
sm_stamp_bidx       out 16
sm_stamp_time       out 22
sm_miss             out 1    pulse to ous_ctl
=================== === ==== ============================================

ous_pck
-------

Parameters ``LANES`` (8, or 4 for the proof) and ``SAMPLE_W`` (8).

=================== === ======== ========================================
sm_slot_cnt         in  3        0 to LANES-1 samples this cycle
sm_slot_sample      in  (L-1)SW
sm_slot_bit         in  L-1
sm_sf               in  4
sm_sync_found/miss  in  1, 1     on the end beat
sec_acq_fail        in  1        on the end beat (acq_bad)
axis_*                           AXI4-Stream master
pck_*               out          events and close info to ous_ctl
=================== === ======== ========================================

A beat completed by the input of cycle c is written into the FIFO at the
end of cycle c+1 and can be on ``axis_tvalid`` in cycle c+2.

Wrappers
--------

``ous_rst_sync`` (two-stage reset synchronizer), ``ous_ram_1p`` (one-port RAM
with a one-cycle read) and ``ous_ram_1r1w`` (one read and one write port, one
cycle read). Under the define ``OUS_MACROS`` the RAM wrappers map onto the
ASAP7 fake macros; otherwise they are arrays of flops.

Both stages of ``ous_rst_sync`` sample the port's ``rst_n`` on the rising
edge of ``clk``, and have no reset of their own. The synchronized reset
therefore falls just after the second rising edge after ``rst_n`` falls, and
rises just after the second rising edge after ``rst_n`` rises. The units'
registers take it on their asynchronous reset pins, so they too enter and
leave reset only just after a clock edge.
