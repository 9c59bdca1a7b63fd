Control unit
============

The control unit (``ous_ctl``) holds the register file, the two-bank zone
table, the staging registers and the read-gate sequencer. It is built from
three modules: ``ous_ctl_regs`` is the APB slave with every register,
``ous_ctl_seq`` turns the read gate into sector flags and runs the staging
copy, and ``ous_ram_1p`` holds the zone table. The zone table RAM has two
users, the APB side and the staging copy, and we arrange that they never
meet in one cycle, so the RAM needs no arbiter.

The zone table is 1024 words of 32 bits. A word is found at RAM address
``{bank, zone, word}`` (1, 4 and 5 bits). APB reaches the shadow bank of a
zone, whose bank bit is the inverse of its ZONE_ACTIVE bit, and the copy
reads the live bank. With the define ``OUS_MACROS`` in synthesis the RAM is
four ``fakeram7_256x32`` macros, selected by address bits 9 and 8, so each
macro holds one bank of eight zones. Simulation always uses the behavioural
array.

Sector flags
------------

The sequencer keeps the gate of the previous cycle and an open bit. A rise
is a cycle with ``rd_gate`` high and the previous gate low, and the previous
gate reads low after reset, so a gate that is already high when reset ends
is a rise. At a rise we check the staging with the ``zone_sel`` of that
same cycle. The zone is bad when the staging is stale, a copy is running,
the staged zone is invalid or ``zone_sel`` differs from the staged zone.
The flags of beat ``b`` are registered at the end of cycle ``b``:

========= ====================================================
flag      set when, in cycle ``b``
========= ====================================================
start     rise
zone_err  rise on a bad zone
active    rise on a good zone, or gate high while open
end       rise on a bad zone, or gate low while open
========= ====================================================

The open bit follows ``active``. A zone-error rise leaves it clear, so the
rest of that pulse produces no flags and no end beat. For example a good
pulse high in cycles 10 to 12 gives ``start`` and ``active`` in cycle 11,
``active`` in 12 and 13, and ``end`` in 14.

Staging
-------

The staging state is a stale flag, a copy-running bit and the staged-zone
valid bit, with the staged zone number beside them. The stale flag records
what happened to the staging itself. It is set by reset, by the start of a
copy, by a completed commit of the staged zone and by ZONE_INVAL naming the
staged zone, and it is cleared when a copy ends. A ``zone_sel`` that differs
from the staged zone makes the staging stale only in the cycles in which it
differs, so a zone select that moves and comes back before the gate falls
costs no copy. SEQ_STATUS shows the OR of the two as its stale bit.

A copy starts in a cycle where the staging is stale, the read gate is low,
the capture lock is clear and no APB access is in its access phase. The start cycle latches ``zone_sel`` as the
staged zone. The capture lock is a counter loaded with OUS_CAPTURE_LOCK
(40) on every rise on a good zone, so the staging cannot change before the
last unit has captured it. A sequencer in the lock with a stale staging
simply waits.

Copy timing
~~~~~~~~~~~

A copy that starts in cycle ``s`` holds the RAM for 33 cycles:

================ ================================================
cycle            work
================ ================================================
``s``            start condition holds, staged zone := zone_sel
``s+1..s+32``    RAM read of word ``k`` in cycle ``s+1+k``
``s+2..s+33``    staging word ``k`` written in cycle ``s+2+k``
end of ``s+33``  stale cleared, valid bit of the zone taken,
                 COPY_DONE set
================ ================================================

A stale event in any running cycle (in practice a change of ``zone_sel``,
because commits and invalidations wait for the copy) restarts the copy.
The restart cycle latches the new ``zone_sel`` and then counts as the start
cycle ``s`` of the table above. The staging words written before a restart
stay stale until the copy ends.

Because a copy cannot start while the gate is high, but a running copy is
allowed to finish, a gate that rises during a copy gives a zone-error
sector and the copy completes behind it.

APB
---

Every completion is decided one cycle ahead, so ``apb_pready``,
``apb_pslverr`` and the register read data come straight from flops. The
read data is built from the value each register takes at the end of the
cycle before PREADY, which is the value it holds while PREADY is high, so a
read returns the register as it is in its completion cycle. NCO_STEP is the
exception and is one cycle older. A write takes effect at the end of the
cycle in which PREADY is high. A zone-table read issues its RAM read in its
first access cycle that finds the RAM free and returns the RAM output in the
next.

========================== =========================================
access                     wait states
========================== =========================================
register read or write     0
zone-table write           0
zone-table read            1
error (PSLVERR)            0
any access during a copy   until the copy ends, then as above
========================== =========================================

With the copy running up to cycle ``e``, a register access or a zone-table
write waiting on it completes in cycle ``e + 1`` and a zone-table read in
``e + 2``. A read of SEQ_STATUS or STATUS after such a wait already sees the
copy finished and COPY_DONE set. Since an APB transfer always has a setup
cycle, and a copy may start in a setup cycle, back-to-back APB traffic never
holds off a copy for long. The reverse is not true: a ``zone_sel`` that
changes more often than every 34 cycles restarts the copy each time, and APB
waits for as long as that goes on.

PSLVERR is raised, with read data 0 and no effect, for an address that is
not word aligned, an address below 0x800 that is not in the register map,
a write to a read-only register and a zone-table write with PSTRB other
than 0xF. ZONE_COMMIT and ZONE_INVAL are write-only and read 0 without an
error. A commit needs PSTRB bit 0, and ZONE_INVAL uses bytes 0 and 1.

Status and events
-----------------

STATUS bits are set by single-cycle events from the datapath and from the
sequencer, and a W1C write clears the bits named in the write data under
its byte strobes. The new value is ``(STATUS & ~clear) | set``, so an event
in the completion cycle of a clear keeps its bit. ZONE_ERR and COPY_DONE are
set at the same clock edge as the zone-error flag and the end of the copy.
``irq`` is a flop of ``|(STATUS & IRQ_EN)``.

STEP_SAT and FREQ_LIM (bit 10) both come from the NCO as one-cycle pulses
(``itp_step_sat`` and ``itp_freq_lim``) registered at the end of the NCO
cycle of the beat, so both read new from ``b + 29`` for the update of ADC
beat ``b``. One loop update can raise both. IRQ_EN has the same 11 bits as
STATUS.

SYNC_INDEX and SYNC_TIME are loaded on ``sm_found``, SECTOR_INFO on
``pck_close_valid`` and SECTOR_COUNT counts ``pck_tlast_written``, wrapping
at 16 bits. NCO_STEP reads ``itp_step`` directly.

ACQ_STEP, ACQ_PHASE and ACQ_MAG are written from ``acq_rb_*`` at the end
of cycle ``t + 26``, with ACQ_STEP [30:29] cleared. The hand-off's ``m``
leaves the NCO from a register two cycles later (``itp_wrap`` with
``itp_wrap_valid``) and is written to [30:29] at the end of that cycle, so
a read that completes in ``t + 29`` sees it. A failure leaves the field at
0.

The staging copy always moves all 32 words of a zone, so zone word 26
(FREQ_LIM) reaches the datapath like every other field. The NCO takes the
limit and its enable when its own start beat passes, as it does with the
zone step, and the control unit knows nothing else about them.

Reset
-----

Reset leaves the staging stale and every zone invalid. As soon as the gate
is low and no access is in its access phase, a copy of the selected zone
starts. No zone is valid yet, so that copy leaves the staged-zone valid bit
clear. A commit of the zone makes the staging stale again, and the next
copy takes the valid bit. A gate that is high when reset
ends is a rise on a stale staging, so it gives a zone-error sector.

PREADY leaves a flop that is held low through reset, so it is also low in
the first cycle after the synchronized release. An access that is waiting
at the release, or whose access phase falls in that first cycle, completes
in the second cycle at the earliest.

Meeting cases inside the unit
-----------------------------

=============================================== ===========================
case                                            outcome
=============================================== ===========================
commit of the staged zone in the rise cycle     the sector starts on the
                                                old staging, which is still
                                                whole, and the staging is
                                                stale from the next cycle
ZONE_INVAL of the staged zone in the rise cycle the same as a commit
zone_sel change in the last copy cycle          the copy restarts and does
                                                not end
APB setup in the cycle a copy starts            the access waits for the
                                                whole copy
=============================================== ===========================

Checker
-------

``ous_ctl_chk`` is bound to ``ous_ctl``. Besides the APB slave rules, it
checks the bus master's side (setup followed by access, address, data and
strobes held until PREADY), that the RAM never has two users in a cycle,
that the copy reads live banks and APB only shadow banks, that a completed
copy read all 32 words in order from one zone, that ZONE_ACTIVE changes only
by a commit, and that every start beat carries ``zone_err`` exactly when the
staging was stale, copying, invalid or of another zone in the rise cycle.
It also checks that a FREQ_LIM pulse from the NCO is in STATUS in the next
cycle, and that ACQ_STEP [30:29] is cleared by the acquisition write and
takes the hand-off's ``m`` in the cycle after it.
