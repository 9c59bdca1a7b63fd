Packer and stream FIFO
======================

``ous_pck`` turns the slot bus of ``ous_sm`` into AXI4-Stream beats. It has
two pipeline stages in front of the output FIFO (``ous_pck_fifo``), whose
storage sits in two ``ous_ram_1r1w`` wrappers. The lane count ``LANES`` and
the sample width ``SAMPLE_W`` are parameters, and so are the FIFO address
width ``FIFO_AW`` and the pending-close counter width ``PEND_W``, which the
proof sets small. The block uses 8, 8, 6 and 8.

Pipeline
--------

=========== ======================================== ===========================
cycle       work                                     registered at the end
=========== ======================================== ===========================
c           slots of the input merged behind the     ``pck_residue_*_q``,
            residue, a beat is due when the merge    ``pck_due_s1`` or
            holds ``LANES`` samples, an end beat     ``pck_close_s1`` with the
            takes the residue as a close             beat in ``pck_*_s1``
c+1         write, drop or defer the beat or close,  FIFO entry, ``pck_pend_q``,
            write a pending close                    ``pck_dropping_q``, events
c+2         beat on ``axis_tvalid`` if the FIFO was
            empty, events on the ``pck_`` outputs
=========== ======================================== ===========================

Only active beats bring samples. The residue register keeps the lanes above
its count at zero, so the merge is a left shift of the masked slots by the
residue count, ORed with the residue. Because the residue holds at most
``LANES - 1`` samples and the input at most ``LANES - 1``, at most one beat
is due per cycle. The end beat never carries samples, so it never completes
a beat, and its close carries the residue with TKEEP set for lanes 0 to
``r - 1``. Lanes above ``r`` are zero in TDATA and TUSER, and a sector of 16
samples ends with an empty close (TKEEP 0).

Example at 8 lanes: a sector of slot counts 7, 0, 7, 3 and then its end
beat. The third input completes the first beat (7 + 7 = 14, residue 6), the
fourth completes the second (6 + 3 = 9, residue 1), and the end beat closes
one sample with TKEEP 0x01.

Write decision
--------------

The second stage works with the state at the start of its cycle: the FIFO
count, the pending-close count and the sector's drop state. A start beat in
``pck_start_s1`` clears the drop state before its own decision, which
matters for a zone-error beat that follows a dropped sector.

================================ ============================== ==============================
case, checked in this order      due beat                       close
================================ ============================== ==============================
close pending or sector dropping dropped, sector bad and        pending
                                 dropping
FIFO count 64                    dropped, OVERFLOW, sector bad  pending, OVERFLOW
                                 and dropping
otherwise                        written                        written
================================ ============================== ==============================

Either way a dropped beat sets the sector dropping, which drops every later
beat of the sector and defers its close, so a sector delivers its samples
up to its first drop and never has a hole. One register, ``pck_dropping_q``,
holds this state and is also the sector's bad mark for the close. OVERFLOW
comes only from the second row. A drop behind a pending close does not set
it, because the close became pending through an overflow that already did.
A pending close is written in any cycle that starts with a non-zero
count and a FIFO that is not full. That cycle writes nothing else, because
a non-zero count defers every other beat and close. A close deferred in a
cycle is counted at its end, so it is written one cycle later at the
earliest. A close that finds the count at 255 with no pending write in the
same cycle is lost and pulses ``pck_close_lost``. With a write in the same
cycle the count stays at 255 and nothing is lost.

A close writes TUSER[8] as the sector's bad flag, which is the OR of zone
error, sync miss, acquisition failure, any dropped beat of the sector and
the close being deferred. Pending closes are empty beats with the bad flag.

Every beat carries the zone of its sector from the flags on ``sm_sf`` into
the FIFO word, and TDEST reads it from there. A deferred close has left the
pipeline by the time it is written, so its zone waits in a queue beside the
pending count, 255 entries in an ``ous_ram_1r1w`` wrapper, written with the
count's increment and read a cycle ahead, as the FIFO reads its head. A
zone written to the entry being read is caught by a bypass register.

Events
------

Every event is registered, so it shows in the cycle after the decision
(cycle ``c + 2`` of the end beat on ``sm_sf``).

=================== ==========================================================
output              pulse when
=================== ==========================================================
pck_tlast_written   a close or a pending close was written into the FIFO
pck_overflow        a due beat or a close met a full FIFO (rule 2)
pck_close_lost      a close was lost at a count of 255
pck_close_valid     a close was decided, with ``pck_close_info`` held until
                    the next one
=================== ==========================================================

``pck_close_info`` has the SECTOR_INFO layout. Its baud count is the number
of samples that entered the sector, modulo 2^16, whether they were
delivered or not. Bit 21 is set when any beat of the sector or its close
was dropped.

FIFO
----

Every beat stays in the RAM from its write to its transfer, and the head of
the FIFO is the RAM's read register. We read the head address every cycle
and step the read address in the cycle of a transfer, so that the next beat
is on the port one cycle later without a bubble. A beat written to the
address that is being read (into an empty FIFO, or behind the last beat
while it transfers) is caught in a bypass register, so it can show on
``axis_tvalid`` in the cycle after its write. The count includes the beat on
the port, and the FIFO holds exactly 64 beats.

The entry is 82 bits: 64 bits of samples in one RAM, and the tentative bits,
TKEEP, TLAST and the bad flag in the other. Under ``OUS_MACROS`` in
synthesis the sample RAM is the platform's ``fakeregfile_64x64`` and the
rest stays in flops. Note that ``axis_tready`` steers the RAM read address in
the same cycle, so the stream ready input has a path into the RAM.

Synthesis of the unit alone at the slow corner, with the sample RAM on the
macro, gave the figures below. The slack is the synthesis estimate of the
layout.

================ ===========================
cells            5,624
registers        1,478
slack at 3.0 ns  1.2 ns
================ ===========================

Checker
-------

``ous_pck_chk`` (dv/sva) is bound to every instance.

================================== ============================================
assertion                          rule
================================== ============================================
a_tvalid_known                     TVALID is never X out of reset
a_tvalid_held, a_payload_stable    TVALID and the payload hold until TREADY
a_keep_contiguous, a_keep_full     TKEEP from lane 0, all ones unless TLAST
a_lanes_clear, a_bad_on_last       lanes outside TKEEP are 0, TUSER[8] only on
                                   TLAST
a_fifo_not_written_full,           the FIFO is never written full or read
a_fifo_not_read_empty,             empty, and writes at most one beat a cycle
a_fifo_count_range, a_one_write
a_drop_rule                        a drop or deferral only under rule 1 or 2
a_pend_top, a_pend_bottom,         the pending count saturates at 255 and
a_pend_lost_full                   never wraps, and a loss happens only there
a_close_account                    closes seen equal TLAST beats written plus
                                   pending plus lost plus the close in stage 1
a_close_bauds                      close info counts the samples of its sector
a_pack_order                       each due beat holds the next ``LANES``
                                   samples in order, each close exactly the
                                   rest of its sector
a_stream_order                     the stream delivers the written beats in
                                   order, each once
a_drop_marked_bad                  a sector that lost a beat closes bad
a_drop_rest                        after a drop, no later beat or close of the
                                   sector is written
a_tlast_from_close                 no TLAST beat leaves without a close
a_drain                            with quiet input and TREADY high, the FIFO
                                   empties and every close is delivered or
                                   lost within ``2^FIFO_AW + 2^PEND_W + 4``
                                   cycles
================================== ============================================

The last eight follow the samples and closes through a scoreboard of
queues inside the checker, so they are the conservation and order rules of
the proof in simulation form.

Proof
-----

``formal/pck`` proves the packer at ``LANES = 4``, ``FIFO_AW = 1`` (2 beats)
and ``PEND_W = 1`` (1 pending close), so that overflow, pending closes and
close loss are a few cycles from reset. The harness ``pck_formal`` drives
the sector flags as ``ous_sm`` does: a closed stream takes idle, start or
zone-error beats, an open sector takes active beats of 0 to 3 samples until
its end beat. TREADY and the sector status bits are free, and reset is
asserted in the first cycle only.

The packer never looks at sample values, so one sample (A) is picked by the
solver in any slot of any cycle, the sample after it is B, and every other
sample is 0. One sector, also picked by the solver, has its samples counted.
Only A has its tentative bit set. A check on A therefore holds for every
sample, and a check on the watched sector for every sector.

=========== ============================================= ======================
task        properties                                    result
=========== ============================================= ======================
order       A and B are delivered at most once each, and  proved for every
            B never before A. When B is in A's sector,    depth (PDR)
            B is not delivered unless A was, so a sector
            has no hole. Tentative bits stay with their
            samples. TVALID and the payload hold
            until TREADY. TKEEP is contiguous and all
            ones unless TLAST, lanes outside TKEEP are
            0, and TUSER[8] is set only on TLAST.
frame       A and B leave inside their own sector, as     bounded, 16 cycles
            long as no close was lost.                    from reset (BMC)
size        The watched sector comes out whole, or short  bounded, 14 cycles
            with the bad flag after an overflow. Its      (BMC)
            close info counts its samples.
drain       No TLAST leaves without a close. After 8      bounded, 16 cycles
            cycles of quiet input with TREADY high,       (BMC)
            TVALID is low and every close was delivered
            or lost.
reach       Covers of an overflow, a lost close, A        every cover reached by
            delivered after a loss, a short bad sector    cycle 14
            delivered, a drain after a loss, and a due
            beat that finds room and no close pending in
            a sector whose first drop was behind a
            pending close.
=========== ============================================= ======================

The reach task shows that the bounds are deep enough to matter. A lost
close is reached in cycle 7, and a full drain after it in cycle 14. The
last cover, reached in cycle 8, is the case in which a sector would get a
hole if a drop behind a pending close did not drop the rest of it.
``make formal-pck`` runs these five tasks in about a minute.
``make formal-pck-prove`` runs the frame task with PDR for every depth,
which has passed in two to four minutes, so it stays outside CI. The
counting of the size and drain tasks did not converge under PDR in five
minutes, so those two stay bounded.

The same rules run in simulation at full size as ``a_pack_order``,
``a_stream_order``, ``a_drop_marked_bad``, ``a_drop_rest``,
``a_close_bauds``, ``a_close_account``, ``a_tlast_from_close`` and
``a_drain`` of the checker.

Tests
-----

The unit testbench (dv/unit/pck) compares every output beat and every event
of every cycle with a transaction model written from the datapath and
interface specifications. Each test runs 20,000 cycles of traffic and then
drains the FIFO with TREADY high. ``make test-pck`` runs the tests below on
fixed seeds, and random, reset and backpressure again from a random
register state (seeds 21, 22 and 23).

============ ============================================================ ======
test         what it drives                                               seeds
============ ============================================================ ======
random       slot counts 0 to 7 with runs of 7 then none, sectors of 1    1, 7,
             to 40 beats, zone errors, TREADY at 70% with stalls of 20     13
             to 120 cycles
backpressure long sectors at 5 to 7 slots and stalls of 100 to 400        2, 12
             cycles, so that sectors overflow and closes go pending
overflow     one sector of 1,500 beats with a stall of 150 cycles inside  3
pending      short sectors and a stall of 250 cycles, after which later   4, 14
             sectors drop beats behind the pending closes
dr6          one-cycle read gates every two cycles at 5 to 7 slots and a  5, 15
             stall of 300 cycles, so that close after close goes pending
zone         40% zone-error sectors among short ones, with backpressure   6, 16
reset        reset at random points of traffic with stalls of 100 to 300  8, 9,
             cycles, so that some resets meet pending closes, and a       19
             sector start in the first cycle after each release
saturate     one-cycle read gates with a stall of 900 cycles, then TREADY 10, 20
             at 40%, so the count sits at 255, closes are lost, and
             closes arrive in cycles that also write a pending one
============ ============================================================ ======

Each test must reach its case, or it fails. For example, dr6 needs at
least 50 closes pending at once, reset needs a reset with a close pending,
and saturate needs the count at 255, a
lost close and a close added in a cycle that writes a pending one. All 20
runs pass.
