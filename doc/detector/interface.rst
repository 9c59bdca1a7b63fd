Detector interface specification
================================

The soft detector ``ous_det`` takes the equalized baud samples of a sector
on an AXI4-Stream slave port, in the front end's stream format, and
delivers one log-likelihood ratio (LLR) and one hard decision for every
baud on an AXI4-Stream master port, framed like its input. It has one
clock, ``clk`` at 333.33 MHz (the front end's), one active-low reset that
may come from logic not on ``clk``, an APB4 register file with 16 profile entries, and an interrupt.
This page specifies what is seen at the ports and in the registers. The
bit-exact datapath, the window rules and the latencies are in the
detector's datapath specification (datapath.rst in this folder).

Ports
-----

================ ===== ====== ===============================================
port             dir   width  description
================ ===== ====== ===============================================
clk              in    1      clock, 333.33 MHz
rst_n            in    1      reset, active low, synchronized inside
s_axis_tvalid    in    1      input stream valid
s_axis_tready    out   1      input stream ready
s_axis_tdata     in    64     lane i sample in bits [8i+7:8i]
s_axis_tuser     in    9      bits [7:0] ignored; bit 8: bad, on TLAST
s_axis_tkeep     in    8      lanes holding samples
s_axis_tlast     in    1      last beat of a sector
s_axis_tdest     in    4      profile, read on a sector's first beat
m_axis_tvalid    out   1      output stream valid
m_axis_tready    in    1      output stream ready
m_axis_tdata     out   64     lane i LLR in bits [8i+7:8i]
m_axis_tuser     out   9      bit i: hard decision of lane i; bit 8: bad
m_axis_tkeep     out   8      lanes holding LLRs
m_axis_tlast     out   1      last beat of a sector
apb_psel         in    1      APB4 select
apb_penable      in    1      APB4 enable
apb_pwrite       in    1      APB4 write
apb_paddr        in    12     APB4 byte address
apb_pwdata       in    32     APB4 write data
apb_pstrb        in    4      APB4 write strobes
apb_pprot        in    3      APB4 protection, ignored
apb_pready       out   1      APB4 ready
apb_prdata       out   32     APB4 read data
apb_pslverr      out   1      APB4 error
irq              out   1      interrupt, level, active high
================ ===== ====== ===============================================

The input port takes the front end's ``axis_*`` outputs by wires, its
``axis_tdest`` included, so the two blocks chain with no glue.

Input stream
------------

A beat transfers when ``s_axis_tvalid`` and ``s_axis_tready`` are both
high. Samples are 8-bit two's complement, lane 0 the oldest. A sector is
the run of beats up to and including a beat with TLAST. The first beat
after a TLAST beat, or after reset, starts the next sector, and its TDEST
selects the sector's profile when the beat leaves the input unit. TDEST on the other beats is ignored, as are
TUSER [7:0] (the front end's tentative bits). TUSER[8], the bad flag, is
read on the TLAST beat only.

A well-formed sector has TKEEP 0xFF on every beat before the TLAST beat,
and TKEEP ``2^r - 1`` on the TLAST beat, where ``r`` (0 to 8) is the number
of bauds it carries. The front end closes a sector whose baud count is a
multiple of 8 with a TLAST beat of TKEEP 0, and that beat carries no baud.
A sector of one TLAST beat with TKEEP 0 is empty.

A malformed beat sets the sticky FRAME_ERR status bit when it leaves the
input unit, and closes its
sector with the bad flag. The sector is still detected and framed:

================================== ==========================================
beat                               bauds taken
================================== ==========================================
before TLAST, TKEEP not 0xFF       8, as if TKEEP were 0xFF
TLAST, TKEEP with a hole (a 1      lanes 0 up to the lane before the first
above a 0)                         0 of TKEEP
================================== ==========================================

The samples of lanes that are not taken are never used.

``s_axis_tready`` comes from a register and never depends on
``s_axis_tvalid`` in the same cycle. The input unit holds two beats. A beat
leaves it in the first cycle in which every resource the beat needs is
free: the sample buffer half of the engine that captures it (and of a
second engine where the beat also belongs to the next window), a slot in
the order FIFO, and, on a sector's first beat, an active profile set
(Profiles). While a beat waits, the input unit fills and ``s_axis_tready``
falls. With the output ready, the datapath specification states the sector
lengths for which it never falls.

Output stream
-------------

A beat transfers when ``m_axis_tvalid`` and ``m_axis_tready`` are both
high, and a beat on the port holds its content until it transfers. Every
input sector that no reset drops gives exactly one output sector, in input
order, with one
output beat for every input beat: the same number of beats, TLAST on the
last, and on each beat TKEEP for the bauds taken from the matching input
beat. So a well-formed input sector comes out with the input's TKEEP and
TLAST, and an empty sector comes out as one beat with TKEEP 0 and TLAST.

Lane ``i`` of an output beat carries the LLR of the baud of input lane
``i``: TDATA[8i+7:8i] is ``llr_k`` (8-bit two's complement, -127 to 127,
positive means bit 1) and TUSER[i] is the hard decision ``d_k``. Lanes
outside TKEEP carry 0 in TDATA and TUSER. TUSER[8] is the bad flag on the
TLAST beat and 0 on every other beat. The bad flag is the OR of:

- the input's bad flag on the sector's TLAST beat;
- a frame error in the sector;
- an invalid profile (Profiles);
- the first sector after a reset (Reset).

A sector whose profile is not valid is delivered with every LLR 0 and every
hard decision 0, bad, and sets the sticky PROF_ERR status bit. The
datapath runs it with all branch metrics 0, which gives exactly that.

Output backpressure of any length stops the engines and then the input,
and nothing is lost, duplicated or reordered.

Reset
-----

A two-stage synchronizer samples ``rst_n`` on every rising edge of ``clk``,
on its fall as on its rise, and drives the asynchronous reset of every
register. When edge k is the first to sample ``rst_n`` low, the logic is
in reset from edge k + 1, and when edge j is the first to sample it high
again, the logic leaves reset at edge j + 1. Cycle j + 1, which follows
edge j + 1, is the first cycle after reset. A pulse that no rising edge
samples has no effect, and reset takes effect only while ``clk`` runs. A
source that is not on ``clk`` must hold ``rst_n`` low for at least two
rising edges, so that one edge samples it with its setup and hold met.
At power-up the port outputs are unknown until edge k + 1.

Every port output changes only at a rising edge of ``clk``, in reset as at
any other time. The stream consumer and the APB master need not be reset
with the detector, and each sees its reset as it sees any register change:
a beat or an access is either taken at an edge or refused there. The edge
at which the logic enters reset still completes a transfer that is offered
and accepted before it (a beat with TVALID and TREADY high on either
stream, or an APB access with PREADY high). A beat or a register write
taken there is lost with the rest of the detector's state, and a
profile-table write that completes there is written into the RAM. From
that edge until the end of the first cycle after reset:

- ``s_axis_tready`` is low, so no input beat is accepted;
- ``m_axis_tvalid``, ``m_axis_tlast`` and ``irq`` are low. A beat that was
  waiting on the output port is withdrawn without a transfer, the one
  exception to the rule that a beat holds until it transfers, so a
  consumer that is not reset must accept TVALID falling without one;
- ``apb_pready`` is low, so no APB transfer completes.

The APB slave needs no setup phase of its own. An access that is in its
access phase at the edge where the logic enters reset, or that reaches it
during reset, waits through the reset and then completes as an access in
its access phase in the first cycle after reset would. It sees the
registers as reset left them, so a read returns reset values and a write
takes effect after reset. An access whose setup phase is in the first cycle
after reset follows the APB rules above.

Reset drops every sector in flight, at the input and the output alike,
without a TLAST beat, clears every register below to its reset value, and
empties the engines and the FIFOs. The profile RAM is not cleared, but
every profile is invalid after reset and both active sets are empty.

The detector can be reset alone, while the block feeding it and the block
it feeds are not. The converse does not hold: the front end's interface
specification requires its stream sink to be reset with it, so the
detector must be reset whenever the front end is. A reset can therefore cut an output sector that the
consumer still holds open, and start the input in the middle of an
upstream sector. To keep both visible, the first output sector after every
reset closes with the bad flag. That sector is whatever the input delivers
up to its first TLAST beat, and a consumer that saw the cut sector joins it
to this one, so the joined packet is bad too.

APB
---

The slave follows APB4 with the front end's rules. An access takes a setup
cycle and at least one access cycle. Register accesses and profile-table
writes have no wait state, and a read of a mapped profile-table word has
one. An access answered with PSLVERR has no wait state. While the
loader copies a profile into an active set, every access waits (PREADY
low) until the copy ends, and then completes as it would have.

The slave answers with PSLVERR, with no effect and read data 0, for an
unmapped or unaligned address, a write to a read-only register, and a
write to the profile table with PSTRB other than 0xF. Register writes
honour PSTRB byte by byte, so a commit needs PSTRB bit 0, and a write with
PSTRB 0 has no effect and no error. A write to a read-only register
answers PSLVERR whatever its PSTRB. PSTRB is ignored on reads, and PPROT is
ignored. A read returns the register's value in the cycle PREADY is high.

Register map
------------

============= ====== ====== ==================================================
name          offset access description
============= ====== ====== ==================================================
ID            0x000  RO     0x4F440100
CONFIG        0x004  RO     [3:0] engines (6), [15:8] window in beats (16),
                            [23:16] warm-up in bauds (32)
STATUS        0x008  W1C    sticky status bits (below)
IRQ_EN        0x00C  RW     interrupt enables, one per STATUS bit
PROF_COMMIT   0x010  WO     [3:0] profile to commit; reads 0
PROF_ACTIVE   0x014  RO     [15:0] live bank of each profile
PROF_VALID    0x018  RO     [15:0] valid bit of each profile
PROF_INVAL    0x01C  WO     [15:0] write 1 to mark profiles invalid; reads 0
SET_STATUS    0x020  RO     active sets (below)
SECTOR_INFO   0x024  RO     the last sector written to the output FIFO
                            (below)
SAT_COUNT     0x028  RO     [15:0] saturated LLRs of that sector, holding at
                            0xFFFF
SECTOR_COUNT  0x02C  RO     [15:0] TLAST beats written to the output FIFO,
                            modulo 2^16
profile table 0x800  RW     shadow bank of profile p, word w at 0x800+128p+4w,
                            w from 0 to 24
============= ====== ====== ==================================================

Every register resets to 0 except ID and CONFIG. Bits not listed read 0
and ignore writes. Profile-table words 25 to 31 of every profile are
unmapped.

STATUS bits. Each is set by its event and cleared by writing 1. When an
event and a clear meet in one cycle, the bit stays set. ``irq`` is the OR
of STATUS AND IRQ_EN, registered, so it follows a change one cycle later.

=== =========== =============================================================
bit name        set when
=== =========== =============================================================
0   SECTOR_DONE a TLAST beat is written into the output FIFO
1   PROF_ERR    a sector's first beat is issued on a profile that is not
                valid
2   FRAME_ERR   a malformed input beat is issued (Input stream)
3   LLR_SAT     a sector with a saturated LLR is written into the output
                FIFO
4   LOAD_DONE   the loader finishes copying a profile into an active set
=== =========== =============================================================

SECTOR_INFO fields: [15:0] baud count modulo 2^16, [16] bad flag as
delivered, [17] invalid profile, [18] frame error, [19] first sector after
reset, [23:20] profile (the sector's TDEST), [24] input bad flag.

SET_STATUS fields, for set ``i`` in [16i+15:16i]: [3:0] profile held,
[4] loaded, [5] loading, [15:8] sectors that use the set and have not yet
been written into the output FIFO. A set keeps its profile and its loaded
bit until its next copy begins, whatever commits and invalidations come.
The first beat of a sector that needs a copy changes the profile field,
sets loading and clears loaded together, and the end of the copy sets
loaded and clears loading.

Profiles
--------

A profile holds the tables of the branch metric for one zone. The profile
RAM holds two banks of 16 profiles of 32 words. PROF_ACTIVE says which bank
of each profile is live. APB reads and writes reach only the shadow bank,
the one that is not live. Writing p to PROF_COMMIT flips bit p of
PROF_ACTIVE, sets bit p of PROF_VALID and marks profile p as changed, so a
profile changes whole and never word by word. The shadow bank after a
commit holds the old words, and software rewrites every word it needs
before the next commit. The profile RAM is not cleared by reset, so a word
that was never written reads an unknown value.

Profile words (``TAP_W``, ``LAMBDA_W`` and ``MEAN_W`` are the datapath
widths, and a field narrower than its space takes the low bits):

===== ========== ===========================================================
word  name       fields
===== ========== ===========================================================
0-7   CLASS      class ``c`` in word ``c``: [7:0] ``w0_c``, [15:8] ``w1_c``,
                 [23:16] ``w2_c``, signed; [31:24] ``lambda_c``, unsigned
8-23  MEAN       word ``8 + i``: [15:0] ``m_(2i)``, [31:16] ``m_(2i+1)``,
                 signed
24    SHIFT      [3:0] SHIFT_E, [10:8] SHIFT_LLR
===== ========== ===========================================================

The datapath specification gives how they are used, and its guidance to
software (the training page) gives how software computes them from noise
statistics.

Active sets
~~~~~~~~~~~

The engines never read the profile RAM. The detector has two active sets,
register copies of one profile each, and every window carries the index of
the set it uses. When the first beat of a sector leaves the input unit
(is issued), its TDEST ``p`` selects the profile with the valid bits,
marks and sets of that cycle, whatever happened while the beat waited:

1. If profile ``p`` is not valid, the sector is an invalid-profile sector.
   It uses no set, and its first beat is accepted at once.
2. Otherwise, if a set holds profile ``p`` and no commit of ``p`` has come
   since that set's copy began, the sector shares that set.
3. Otherwise the sector needs a new copy. It takes the set that the most
   recent sector with a valid profile did not use (set 0 for the first one
   after reset), and its first beat waits in the input unit until no sector
   in flight uses that set,
   that is until every sector that used it has been written into the output
   FIFO, and until the loader is idle or in the last cycle of a copy. The
   loader then copies the live bank of ``p`` into the set.

The copy starts in the cycle after the first beat leaves the input unit
and takes
``OUS_DET_LOAD_CYCLES`` cycles (8), reading four profile words a cycle. The
sector's windows wait for it only if their backward pass could otherwise
start earlier, which happens for sectors shorter than about 20 beats. While
the copy runs every APB access waits, so a commit or a shadow write never
meets a copy.

Where requests meet
~~~~~~~~~~~~~~~~~~~

=========================================== =================================
requests                                    outcome
=========================================== =================================
commit of ``p`` and a first beat selecting  the beat chooses as if the
``p`` in the same cycle                     commit had not come; a sector
                                            that shares a set keeps the old
                                            profile, and a copy, which
                                            starts in the next cycle, reads
                                            the committed bank
commit of ``p`` while a set holds ``p``     the set keeps its copy for the
                                            sectors that use it; the next
                                            sector on ``p`` copies again
PROF_INVAL of ``p`` while sectors use it    they finish on their set; later
                                            sectors on ``p`` are
                                            invalid-profile sectors
PROF_INVAL of ``p`` and a first beat        the beat chooses as if the write
selecting ``p`` in the same cycle           had not come
commit or PROF_INVAL of ``p`` while the     the beat chooses when it is
first beat selecting ``p`` waits in the     issued, so it sees the commit
input unit                                  or the invalidation
APB access and a copy                       the access waits for the copy
two sectors in a row on one profile         the second shares the set, with
                                            no copy
sector needing a copy while both sets are   the first beat waits in the
in use                                      input unit
=========================================== =================================

Register timing
---------------

Cycle ``w`` is the cycle at whose end a TLAST beat is written into the
output FIFO, cycle ``a`` the cycle in which an input beat leaves the input
unit (the cycle after it is accepted at the port when nothing waits), and
cycle ``l`` the last cycle of a copy. A value that "reads new from cycle t"
is returned by a read whose PREADY is high in cycle ``t``, and by none that
completes earlier.

=============================== ============================= ===============
register or bit                 event                         reads new from
=============================== ============================= ===============
STATUS.SECTOR_DONE,             TLAST beat written into the   ``w + 2``
SECTOR_COUNT, SECTOR_INFO,      output FIFO
SAT_COUNT, STATUS.LLR_SAT
STATUS.PROF_ERR                 first beat on an invalid      ``a + 2``
                                profile accepted
STATUS.FRAME_ERR                malformed beat accepted       ``a + 2``
SET_STATUS                      first beat accepted, copy     ``a + 2``,
                                ends, sector written          ``l + 2``,
                                                              ``w + 2``
STATUS.LOAD_DONE                copy ends                     ``l + 2``
``irq``                         STATUS bit set or cleared,    one cycle after
                                IRQ_EN written                STATUS
=============================== ============================= ===============
