Interface specification
=======================

Ouessant-RC has one clock, ``clk`` at 333.33 MHz, for the ADC input, the
register bus and the stream alike, and one active-low reset, which may
come from logic that is not on ``clk``. Every input is sampled on the rising
edge of ``clk``. This page gives what
is seen at the ports and in the registers. The bit-exact datapath and its
latencies are in the datapath specification (datapath.rst).

Ports
-----

``ous_1r`` has the ports below. ``ous_2r`` has the same ports except for
the ADC input, as the second table shows.

================ ===== ====== ===============================================
port             dir   width  description
================ ===== ====== ===============================================
clk              in    1      clock, 333.33 MHz
rst_n            in    1      reset, active low, synchronized inside
adc_data         in    48     ADC beat, lane i in bits [6i+5:6i], 6-bit
                              two's complement, lane 0 oldest
rd_gate          in    1      read gate
zone_sel         in    4      zone select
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
axis_tvalid      out   1      stream valid
axis_tready      in    1      stream ready
axis_tdata       out   64     lane i sample in bits [8i+7:8i]
axis_tuser       out   9      bit i: tentative bit of lane i; bit 8: bad
axis_tkeep       out   8      lanes holding samples
axis_tlast       out   1      last beat of a sector
axis_tdest       out   4      zone of the sector
irq              out   1      interrupt, level, active high
================ ===== ====== ===============================================

In ``ous_2r`` the one ADC port is replaced by one port per reader. Every
other port, with its name, width and behaviour, is that of ``ous_1r``.

================ ===== ====== ===============================================
port             dir   width  description
================ ===== ====== ===============================================
adc0_data        in    48     ADC beat of reader 0, format of ``adc_data``
adc1_data        in    48     ADC beat of reader 1, format of ``adc_data``
================ ===== ====== ===============================================

Both readers are sampled on the same edge, so lane ``i`` of ``adc0_data``
and of ``adc1_data`` in one cycle are taken at the same instant.

ADC input
---------

A beat is taken on every rising edge. There is no valid signal and no
backpressure.

Read gate and zone select
-------------------------

``rd_gate`` and ``zone_sel`` are sampled with the ADC beat of the same cycle.
A rise of the read gate starts a sector, and the sector holds the samples of
the beats taken while the gate stays high. The zone is the one staged when
the gate rises (see the zone table below). A change of ``zone_sel`` while the
gate is high has no effect until the gate falls. A gate pulse of one cycle
gives a sector of one beat (0 to 7 bauds).

A rise while the staging is stale, while the staging copy runs, or while the
staged zone is invalid opens a zone-error sector: ZONE_ERR is set, the
sector is closed at once by an empty TLAST beat with the bad flag, and the
rest of that gate pulse is ignored.

Every rise of the read gate yields exactly one TLAST beat on the stream, in
order, unless CLOSE_LOST is set or a reset drops the sector.

Stream output
-------------

The stream is AXI4-Stream. A beat transfers when ``axis_tvalid`` and
``axis_tready`` are both high, and a beat on the port holds its content until
it transfers. Samples are 8-bit two's complement in the order the bauds were
taken, lane 0 first. Every beat except a sector's last has TKEEP 0xFF and
TLAST 0. The last beat has TLAST 1 and TKEEP set for lanes 0 to r - 1, where
r is the number of samples left (0 to 7). A sector whose sample count is a
multiple of 8 is therefore closed by a beat with TKEEP 0. Lanes outside TKEEP carry 0 in TDATA and TUSER.
TUSER[8] is the bad flag, meaningful on the TLAST beat and 0 elsewhere.

TDEST is the ``zone_sel`` sampled in the rise cycle of the sector, and
every beat of the sector carries it, the TLAST beat included. For a good
sector this is the zone whose fields the sector ran on. A zone-error
sector carries the zone that was selected at its rise, although no field
of that zone was used. A later change of ``zone_sel`` while the gate is
high does not reach TDEST. A detector that follows the block can
therefore pick its per-zone settings from TDEST alone. For example, a
sector started with ``zone_sel`` at 5, during which ``zone_sel`` moves to
2, delivers every beat with TDEST 5, and the next rise, if the zone is
staged by then, starts a sector with TDEST 2.

The output FIFO holds 64 beats. When a beat is due and the FIFO is full the
beat is dropped, OVERFLOW is set, and the rest of the sector is dropped and
marked bad. A beat that is due while an earlier close is still pending is
dropped in the same way, with the rest of its sector, but without a new
OVERFLOW. The datapath specification gives the rules for pending closes.
A sector that lost samples therefore delivers them up to its first drop,
never with a hole, and closes with the bad flag. Every run of drops begins
with an overflow that sets OVERFLOW.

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
any other time, so a neighbour that is not reset with the block sees reset
as it sees any register change. The edge at which the logic enters reset
still completes a transfer that is offered and accepted before it (a beat
with TVALID and TREADY high, or an APB access with PREADY high). A register
write that completes there is lost with the reset, and a zone-table write
that completes there is written into the RAM. From that edge until the
edge at which the logic leaves reset:

- ``apb_pready`` is low, so no APB transfer completes. PREADY is driven from
  a register, so it also stays low in the first cycle after reset;
- ``axis_tvalid`` is low, and ``axis_tlast``, ``axis_tdest`` and ``irq`` are
  low. A beat that was waiting on the port is withdrawn without a transfer,
  the one exception to the rule that a beat holds until it transfers;
- the read gate is not sampled. It is first sampled at edge j + 2, so a
  gate that is high in the first cycle after reset counts as a rise in
  that cycle.

The APB slave needs no setup phase of its own. An access that is in its
access phase at the edge where the logic enters reset, or that reaches it
during reset, waits through the reset and then completes as an access in
its access phase in the first cycle after reset would. It sees the
registers as reset left them, so a read returns reset values and a write
takes effect after reset. An access whose setup phase is in the first cycle
after reset follows the APB rules above.

Reset clears every register below to its reset value, empties the FIFO,
drops any sector in flight without a TLAST beat, and marks the staging
stale. The zone table RAM is not cleared, but every zone is invalid after
reset. A read gate that is already high in the first cycle after reset
opens a zone-error sector, because the staging is stale.

Because a reset drops the sector in flight without its TLAST beat, a stream
sink that is not reset with the block would join the beats it already took
to the next sector, with the next sector's TLAST and bad flag. The sink
must therefore be reset with the block. A sink that can be left out of the
reset should treat a change of TDEST inside a packet as a framing error.

APB
---

The slave follows APB4. An access takes a setup cycle and at least one
access cycle. Register accesses have no wait state. A zone-table read has
one wait state. While the staging copy runs, every access waits (PREADY low)
until the copy ends, and then completes as it would have.

The slave answers with PSLVERR, and with no effect and read data 0, for an
unmapped or unaligned address, a write to a read-only register, and a
write to the zone table with PSTRB other than 0xF. Register writes honour
PSTRB byte by byte, so a commit needs PSTRB bit 0, and a write with PSTRB 0
has no effect and no error. A write to a read-only register answers
PSLVERR whatever its PSTRB. PSTRB is ignored on reads. PPROT is ignored.
A read returns the register's value in the cycle PREADY is high.

The zone table RAM is not cleared by reset, so a word that was never
written reads an unknown value.

Register map
------------

============= ====== ====== ==================================================
name          offset access  description
============= ====== ====== ==================================================
ID            0x000  RO     0x4F550100
CONFIG        0x004  RO     [1:0] reader count (1 in ous_1r, 2 in ous_2r)
STATUS        0x008  W1C    sticky status bits (below)
IRQ_EN        0x00C  RW     interrupt enables, one per STATUS bit
ZONE_COMMIT   0x010  WO     [3:0] zone to commit; reads 0
ZONE_ACTIVE   0x014  RO     [15:0] live bank of each zone
ZONE_VALID    0x018  RO     [15:0] valid bit of each zone
ZONE_INVAL    0x01C  WO     [15:0] write 1 to mark zones invalid; reads 0
SEQ_STATUS    0x020  RO     sequencer state (below)
SYNC_PATTERN  0x024  RW     32-bit sync pattern, bit 0 the last bit
SYNC_CTRL     0x028  RW     [0] enable, [13:8] Hamming tolerance
SYNC_WINDOW   0x02C  RW     [15:0] first baud, [31:16] length in bauds
TA_CTRL       0x030  RW     [9:0] asperity threshold, [23:16] hangover beats
DROPOUT_CTRL  0x034  RW     [13:0] dropout threshold, [23:16] beat count
SYNC_INDEX    0x040  RO     [15:0] baud index of the mark's last bit
SYNC_TIME     0x044  RO     [21:6] sample index, [5:0] mu (1/64 sample)
SECTOR_INFO   0x048  RO     result of the last closed sector (below)
SECTOR_COUNT  0x04C  RO     [15:0] TLAST beats written to the FIFO
NCO_STEP      0x050  RO     [23:0] the NCO step register
LMS_SNAP      0x060  RW     equalizer tap snapshot control (below)
LMS_TAP       0x080  RO     reader 0 tap snapshot, word i at 0x080+4i
LMS_TAP1      0x0A0  RO     reader 1 tap snapshot, word i at 0x0A0+4i
                            (``ous_2r`` only)
ACQ_STEP      0x054  RO     acquisition step estimate and outcome (below)
ACQ_PHASE     0x058  RO     acquisition phase jump (below)
ACQ_MAG       0x05C  RO     acquisition magnitude and counts (below)
zone table    0x800  RW     shadow bank of zone z, word w at 0x800+128z+4w
============= ====== ====== ==================================================

Every register resets to 0 except ID, CONFIG and NCO_STEP, which reads the
NCO's reset step of 2.0 (0x800000). Bits not listed read 0
and ignore writes.

STATUS bits. Each is set by its event and cleared by writing 1. When an
event and a clear meet in one cycle, the bit stays set. ``irq`` is the OR
of STATUS AND IRQ_EN, registered, so it follows a change one cycle later.

=== =========== =============================================================
bit name        set when
=== =========== =============================================================
0   SECTOR_DONE a TLAST beat is written into the FIFO
1   SYNC_FOUND  a sync mark is accepted
2   SYNC_MISS   a sector ends or its window closes with no mark
3   ACQ_FAIL    acquisition fails: deadline, low ``|D|`` or sector end
                before the hand-off
4   ZONE_ERR    a read gate rises on a stale, loading or invalid zone
5   OVERFLOW    a due beat or close meets a full FIFO
6   CLOSE_LOST  a close is lost because 255 are already pending
7   STEP_SAT    the NCO step is clamped to its legal range
8   HOLD        hold is asserted on an active beat
9   COPY_DONE   a staging copy completes
10  FREQ_LIM    a loop update of the NCO step is held at the zone's
                frequency limit
=== =========== =============================================================

SEQ_STATUS fields: [3:0] staged zone, [4] staged zone valid, [5] stale,
[6] copy running, [7] sector open at the sequencer, [8] capture lock. Read
data is registered, so the stale bit compares the staged zone with the
``zone_sel`` of the cycle before PREADY.

SECTOR_INFO is written when a sector's close is decided at the packer:
[15:0] its baud count, [16] bad, [17] sync found, [18] sync miss, [19]
acquisition fail, [20] zone error, [21] a beat of the sector was dropped,
or its close was deferred or lost. SYNC_INDEX and
SYNC_TIME are written when a mark is accepted and keep their value until
the next mark.

Tap snapshot
------------

The equalizer taps change from beat to beat while LMS adapts, so software
reads them through a snapshot that holds all 16 taps of every reader from
one cycle. LMS_TAP word ``i`` holds tap ``2i`` in [9:0] and tap ``2i + 1`` in
[25:16], 10-bit two's complement as in FSE_TAP, and the other bits read 0.
In ``ous_1r`` the LMS_TAP1 words are unmapped.

=== ======== ===============================================================
bit name     meaning
=== ======== ===============================================================
0   TAKE     write 1 to request a snapshot, 0 to cancel a pending one;
             reads 1 while a request is pending (PENDING)
1   AT_END   written with TAKE: take the snapshot at the next end beat
             instead of at once; reads the AT_END of the pending request,
             and 0 when none is pending
2   DONE     read only: set by every snapshot, cleared by a write with TAKE
             set unless a snapshot is taken in the same cycle
=== ======== ===============================================================

A write with TAKE set and AT_END clear takes the snapshot at the end of
the cycle in which the write completes. The snapshot holds the taps that
the equalizer applies in that cycle, which are the taps of the beat in its
first stage (ADC beat ``c - 4`` for a write completing in cycle ``c``).
Nothing is pending, and the next access already reads the new taps.

With TAKE and AT_END set the request is pending. The snapshot is taken at
the end of the first later cycle in which a beat with the end flag (a
zone-error beat included) is in the equalizer's first stage, that is in
cycle ``e + 4`` for end beat ``e``. It holds the taps that equalized the end
beat, so the updates from the sector's last 32 beats, which are still in
flight, are not in it. A write with TAKE clear cancels a pending request,
and any write to LMS_SNAP replaces it.

While a request is pending, LMS_TAP reads return the previous snapshot (0
after reset) and PENDING reads 1. Reads follow the rule of every register,
so a read that completes in the cycle after the snapshot returns the new
taps.

Register timing
---------------

The registers below change on internal events, and each event is tied to
a port event by a fixed number of cycles. Cycle numbers follow the
datapath specification: cycle ``b`` is the cycle in which ADC beat ``b`` is
on ``adc_data``, and ``rd_gate`` is sampled in that cycle. A value that
"reads new from cycle t" is returned by a read whose PREADY is high in
cycle ``t``, and by none that completes earlier. The port events are named
as follows:

- ``r``, the rise: the first cycle in which ``rd_gate`` is seen high, which
  carries the start beat;
- ``e``, the end beat: the first cycle in which ``rd_gate`` is seen low
  after an open sector. For a zone-error sector the end beat is ``r``
  itself;
- ``w``, the cycle at whose end a TLAST beat is written into the FIFO. A
  close that is written at once has ``w = e + 36``, and its beat can show on
  ``axis_tvalid`` from ``w + 1``. Pending closes are written one a cycle,
  in order, each in a cycle that starts with fewer than 64 beats in the
  FIFO (datapath specification), so ``w`` then depends on ``axis_tready``;
- ``s``, the cycle in which a staging copy starts or restarts (Staging).

=================== ====================================== =================
register or bit     event                                  reads new from
=================== ====================================== =================
STATUS.SECTOR_DONE  TLAST beat written into the FIFO       ``w + 2``
SECTOR_COUNT        TLAST beat written into the FIFO       ``w + 2``
SECTOR_INFO         close decided, written, pending or     ``e + 38``
                    lost alike
STATUS.SYNC_FOUND,  mark accepted in the slots of ADC beat ``b + 36``
SYNC_INDEX,         ``b``
SYNC_TIME
STATUS.SYNC_MISS    end beat ``e`` with no mark, or the    ``e + 36`` or
                    ADC beat ``b`` whose slots reach the   ``b + 36``
                    window's last baud with no mark
STATUS.ACQ_FAIL     acquisition fails on ADC beat ``t``    ``t + 27``
                    (datapath specification)
STATUS.ZONE_ERR     zone-error rise                        ``r + 1``
STATUS.OVERFLOW     due beat completed by ADC beat ``b``,  ``b + 38`` or
                    or the close of end beat ``e``, meets  ``e + 38``
                    a full FIFO
STATUS.CLOSE_LOST   close of end beat ``e`` lost           ``e + 38``
STATUS.STEP_SAT     zone step clamped on the start beat,   ``r + 29`` or
                    or loop update of active ADC beat      ``b + 29``
                    ``b`` clamped
STATUS.FREQ_LIM     loop update of active ADC beat ``b``   ``b + 29``
                    held at the frequency limit
NCO_STEP            zone step loaded by the start beat, or ``r + 29`` or
                    loop update of active ADC beat ``b``   ``b + 29``
STATUS.HOLD         hold on active ADC beat ``b``          ``b + 4``
ACQ_STEP, ACQ_PHASE acquisition decided on beat ``t``      ``t + 27``
ACQ_MAG             (below)
ACQ_STEP [30:29]    acquisition decided on beat ``t``,     0 from ``t + 27``,
                    hand-off on beat ``t``                 ``m`` from
                                                           ``t + 29``
STATUS.COPY_DONE    copy ends                              ``s + 34``
SEQ_STATUS [3:0],   copy ends                              ``s + 34``
[4], [5]
SEQ_STATUS [7]      good rise, end beat                    1 from ``r + 1``,
                                                           0 from ``e + 1``
SEQ_STATUS [8]      good rise                              1 from ``r + 1``,
                                                           0 from ``r + 41``
``irq``             STATUS bit set or cleared, IRQ_EN      one cycle after
                    written                                STATUS, ``c + 2``
                                                           for a write that
                                                           completes in
                                                           ``c``
=================== ====================================== =================

For example, a sector whose end beat is ADC beat 1000 and whose close is
written at once has its TLAST beat written at the end of cycle 1036. A
read that completes in cycle 1038 returns SECTOR_DONE set, the new
SECTOR_COUNT and the new SECTOR_INFO, and one that completes in cycle 1037
returns none of them. With SECTOR_DONE enabled in IRQ_EN, ``irq`` rises in
cycle 1039.

NCO_STEP is the one register read straight from the datapath. A read that
completes in cycle ``t`` returns the step register of cycle ``t - 1``,
which the table gives as ``b + 29`` for the update of beat ``b``. The step
changes only on a start beat and on active beats, so NCO_STEP reads the
final step of a sector from ``e + 28`` up to ``r + 28`` of the next
sector. A copy holds every APB access until it ends, so no read completes
in cycles ``s + 1`` to ``s + 33`` and SEQ_STATUS [6] always reads 0. The
tap snapshot section gives the timing of LMS_SNAP.

Most of these events have no port of their own, so software goes by the
sector. Every status bit a sector sets and its SECTOR_INFO read new no
later than ``e + 38``, and its SECTOR_DONE never earlier. Software that
waits for SECTOR_DONE, or starts an access after the sector's TLAST beat
has been transferred, therefore sees all of them. The bits are sticky and
the next sector may start at ``e + 1``, so by then they can also hold
events of the next sector (HOLD from ``r + 4``, SYNC_FOUND, SYNC_INDEX and
SYNC_TIME from ``r + 36`` of that sector), and SECTOR_INFO holds the last
sector closed, which can be a later one when this sector's close went
pending.
The three acquisition registers report what acquisition decided in the
last sector that ran it (zones without BYPASS). They are written together
once per such sector, at the end of cycle ``t + 26`` for the beat ``t`` on
which the sector was released (hand-off or failure) or for its end beat, and
read the new values from cycle ``t + 27``. That is at least ten cycles
before the sector's TLAST beat can be written, so software that reads them
after SECTOR_DONE sees that sector, unless the next sector has already been
released. The symbols are those of the datapath specification.

========= ======= ===========================================================
register  bits    field
========= ======= ===========================================================
ACQ_STEP  [23:0]  estimated step ``S_a``, 2.22, when the estimate was valid
          [24]    estimate valid: the beat was at or after the window's end
          [25]    hand-off made
          [26]    failure at the deadline
          [27]    failure on low ``|D|`` (``MAG`` below its minimum)
          [28]    failure at the sector end
          [30:29] ``m`` of the hand-off, two's complement (+1: a preamble
                  baud got no sample, -1: one got two). After the
                  hand-off, the baud with index ``i`` is sample ``i - m``
                  of the sector's stream, counted from 0. It reads 0 from
                  ``t + 27`` with the other fields and holds the
                  hand-off's ``m`` from ``t + 29``, because it comes from a
                  register in the NCO (register timing). Without a
                  hand-off it stays 0
ACQ_PHASE [31:0]  jump ``J`` in 2^-22 sample, signed, when the estimate was
                  valid and the beat was ``s + 8`` or later (the value
                  applied on a hand-off, before the NCO reduces it modulo
                  ``S_a``)
ACQ_MAG   [15:0]  ``MAG``, about 1.6468 ``|D|`` / 2^16, saturated
          [22:16] accepted blocks ``N``
          [28:23] pairs in the window
========= ======= ===========================================================

Fields of a register whose estimate was not valid read 0, apart from the
outcome bits.

Zone table
----------

The zone table holds two banks of 16 zones of 32 words. ZONE_ACTIVE says
which bank of each zone is live. APB reads and writes reach only the shadow
bank, the one that is not live. Writing z to ZONE_COMMIT flips bit z of
ZONE_ACTIVE and sets bit z of ZONE_VALID, so a zone changes whole and never
word by word. The shadow bank after a commit holds the old words; software
rewrites every word it needs before the next commit.

Zone words:

===== ========== ===========================================================
word  name       fields
===== ========== ===========================================================
0     STEP       [23:0] NCO step S, 2.22 samples per baud
1     RSTEP      [23:0] reciprocal step 1/S, 0.24 (acquisition)
2     FE_CTRL    [7:0] gain reference, [11:8] DC shift k_dc, [15:12] gain
                 shift k_g, [16] GAIN_LOAD, [17] DC loop enable, [18] gain
                 loop enable
3     FE_GAIN    [11:0] gain loaded at sector start, 4.8
4-11  FSE_TAP    tap 2i in [9:0] and tap 2i+1 in [25:16] of word 4+i
12    FSE_CTRL   [3:0] main tap, [8] LMS enable, [15:12] LMS step shift
13    TARGET     [9:0] g0, [19:10] g1, [29:20] g2, signed
14    LOOP_GAIN  gear g: [10g+4:10g] kp shift, [10g+9:10g+5] ki shift
15    GEAR       [15:0] first baud of gear 1, [31:16] first baud of gear 2
16    ACQ_MODE   [15:0] HANDOFF baud for bypass, [16] BYPASS
17    ACQ_WIN    [7:0] settle bauds, [15:8] window bauds, [17:16] block
                 (0: 4, 1: 8, 2 and 3: 16 bauds), [21:18] lag in blocks
                 (0 acts as 1)
18    ACQ_LIMIT  [15:0] deadline baud, [31:16] minimum of ``MAG``
19    ACQ_REF    [15:0] reference phase, 2^-16 of a quarter turn
20    OFFSET     [8:0] reader 0 and [24:16] reader 1 phase offset, signed,
                 1/64 sample, within -128 to +128 (clamped to it)
21-25 JEQ_TAP    word 21+i: joint tap m = i-2 of reader 0 in [9:0], of
                 reader 1 in [25:16], signed, 8 fractional bits
26    FREQ_LIM   [15:0] frequency limit ``L``, 2^-22 sample, [16] enable.
                 The loop keeps the step within ``L`` of the step at the
                 start of tracking
27-31            reserved, kept as storage
===== ========== ===========================================================

``ous_1r`` ignores words 20 to 25. The datapath specification gives how
``ous_2r`` uses them.

Staging
-------

The datapath never reads the zone table directly. The sequencer copies the
live bank of the selected zone into a staging register set, and every unit
captures the staging fields it uses when its own sector-start beat reaches
it, so a sector in flight keeps the fields it started with. The global
registers SYNC_PATTERN, SYNC_CTRL, SYNC_WINDOW, TA_CTRL and DROPOUT_CTRL
are captured the same way. The capture lock does not hold them, so a write
that completes within 40 cycles after a rise may take effect in that sector
or only from the next.

The staging is stale after reset, in every cycle in which ``zone_sel``
differs from the staged zone (the comparison uses the ``zone_sel`` of that
same cycle), after a commit of the staged zone, and after ZONE_INVAL names the
staged zone. A copy starts in a cycle where the read gate is low, the
staging is stale, no capture is pending (the capture lock, OUS_CAPTURE_LOCK
cycles after each sector start without zone error) and no APB access is in
its access phase. It reads the 32 words of the live bank of ``zone_sel`` in
33 cycles and then marks the staging fresh, takes the zone's valid bit and
sets COPY_DONE. If the staging turns stale again during a copy, the copy
restarts from word 0 on the next cycle.

Where requests meet
-------------------

=========================================== =================================
case                                        outcome
=========================================== =================================
APB access while a copy runs                waits, then completes
commit of the staged zone while a copy runs waits as any access, then marks
                                            the staging stale, and a new copy
                                            follows
zone select changed in the rise cycle       zone-error sector, then a copy
                                            once the gate falls
read gate rises during a copy               zone-error sector
read gate rises while the staging is stale  zone-error sector; no copy starts
                                            while the gate is high
commit or ZONE_INVAL of the staged zone in  the sector starts on the old
the rise cycle                              staging, which is still whole;
                                            the staging is stale from the
                                            next cycle
status event and W1C clear in one cycle     the bit stays set
LMS_SNAP write in the cycle of a pending    the pending snapshot is taken,
request's end beat                          then the write replaces the
                                            request
snapshot in the cycle of a tap update       the snapshot holds the taps of
                                            that cycle, before the update
=========================================== =================================
