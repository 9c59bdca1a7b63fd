Detector control unit
=====================

The control unit (``ous_det_ctl``) holds the detector's APB register file,
the profile RAM and the two active sets that the engines read. It is built
from two modules. ``ous_det_regs`` is the APB slave with STATUS, IRQ_EN,
the sector registers and the interrupt. ``ous_det_prof`` holds the profile
RAM, PROF_ACTIVE and PROF_VALID, the active sets with their loader, and the
set choice for each new sector. The profile RAM has two users, the APB
side and the loader, and we arrange that they never meet in one cycle, so
the RAM needs no arbiter: while a copy runs, every APB access waits.

Profile RAM
-----------

The RAM holds two banks of 16 profiles of 32 words in four ``ous_ram_1p``
instances of 256 by 32. Word ``w`` of a profile sits in RAM ``w mod 4`` at
row ``{bank, profile, w / 4}`` (1, 4 and 3 bits), so one row address reads
four consecutive words, one from each RAM. APB reaches the shadow bank of a
profile, whose bank bit is the inverse of its PROF_ACTIVE bit, and the
loader reads the live bank.

For example word 13 of profile 5, with bit 5 of PROF_ACTIVE at 0, is
written at APB address ``0x800 + 128 * 5 + 4 * 13 = 0xAB4``. It goes to
RAM 1, row ``{1, 5, 3}`` (171). After a commit of profile 5 that row is
live, and the loader reads it in the fourth cycle of a copy together with
words 12, 14 and 15.

Only words 0 to 24 are mapped. Row 6 of a profile therefore holds one word
(24, in RAM 0), and RAMs 1 to 3 stay idle in the loader's last read.

Active sets
-----------

Each set keeps its profile number, a loaded bit, a loading bit, a stale bit
and a count of the sectors that use it. The stale bit is the "changed
since the copy began" mark: a commit of the profile a set holds sets it,
and the start of a copy into the set clears it. A set shares only while it
is loaded or loading and not stale, and at most one set is fresh for any
profile, because a copy of ``p`` happens only when no fresh set holds
``p``.

The input unit shows the first beat of a sector at its skid head with
``in_sec_req`` and TDEST on ``in_sec_prof``. From registers and that
request we decide at once:

=============================== ==================================================
case                            outcome
=============================== ==================================================
profile not valid               ``ctl_sec_zero``, granted, no set
a fresh set holds the profile   granted, that set, no copy
otherwise                       the set the last valid-profile sector did not use,
                                granted once its count is 0 and the loader is idle
                                or in its last cycle
=============================== ==================================================

After reset the last set reads as set 1, so the first copy goes to set 0.
When the input unit issues the beat (``in_sec_take``), the set's count
goes up. It goes down when the output unit reports the sector's TLAST beat
on ``out_sec_done`` with ``out_sec_set_use``. A sector that shares a set
still being loaded is granted at once, and its windows wait for
``ctl_set_ready`` in the engines. The count is 8 bits wide, and the order
FIFO limits the sectors in flight to far fewer than 255.

A set keeps its profile and loaded bit through commits and invalidations,
so SET_STATUS of a stale set still shows what its sectors use. The words of
a set change only while it is loading, with ``ctl_set_ready`` low, and the
grant rule keeps a set with sectors from being loaded again.

Example, from reset, with every profile valid and the sectors long enough
that none is done before the next one starts:

=========================== ================= ===========================================
sector                      set               why
=========================== ================= ===========================================
1, profile 3                set 0, copy       no set holds 3, set 0 follows reset
2, profile 3                set 0, shared     set 0 holds 3 and is fresh
3, profile 5                set 1, copy       waits until the loader is in the last
                                              cycle of the first copy
4, profile 3                set 0, shared     set 0 is still fresh
commit of profile 3         set 0 stale       sectors 1, 2 and 4 keep their words
5, profile 3                set 1, copy       set 0 is stale, and sector 4 used set 0,
                                              so it waits until sector 3 leaves
=========================== ================= ===========================================

Loader
------

A copy moves one row of four words a cycle from the live bank into the
set's registers, one cycle behind its RAM read:

============ ====================================================================
cycle        work
============ ====================================================================
``a``        first beat issues, set profile, loading bit and count take it;
             PROF_ACTIVE takes a commit completing now
``c = a+1``  RAM read of row 0 of the live bank
``c+1..c+6`` set words of row ``k - 1`` written, RAM read of row ``k``
``c+7``      word 24 written, the last cycle ``l`` of the copy
``c+8``      ``ctl_set_ready`` high, loaded bit set
============ ====================================================================

LOAD_DONE and the loaded bit of SET_STATUS read new from ``l + 2`` like
the other timed registers. The copy takes ``OUS_DET_LOAD_CYCLES`` (8)
cycles, and a second copy can start in ``c + 8`` when its first beat
issues in ``c + 7``.

APB
---

Every completion is decided one cycle ahead, so ``apb_pready``,
``apb_pslverr`` and the register read data come from flops. We build the
read data from the value each register takes at the end of the cycle
before PREADY, so a read returns the register as it is in its completion
cycle. A write takes effect at the end of its completion cycle.

============================== =========================================
access                         wait states
============================== =========================================
register read or write         0
profile-table write            0
profile-table read             1
error (PSLVERR)                0
any access during a copy       none completes in ``c`` to ``c + 7``
============================== =========================================

A profile-table read issues its RAM read in its first access cycle in
which the loader does not read the RAM, and completes in the next cycle.
The decision that holds PREADY low for a copy is made in cycle ``a`` from
``in_sec_take``, which is combinational from the input unit. A waiting
access therefore completes in ``c + 8`` at the earliest, a table read
included, since its RAM read can go in ``c + 7``.

To meet the register timing of the interface specification, the events
from the datapath pass a flop before they reach their registers: an
invalid-profile first beat in cycle ``a``, a sector report in cycle ``w``
and the last cycle ``l`` of a copy. ``in_frame_err`` arrives one cycle after
its beat issues and is taken directly. Each register therefore changes at
the end of the cycle after its event and reads new one cycle later.
SET_STATUS shows the set state of the cycle before the read completes,
which gives the same ``a + 2``, ``l + 2`` and ``w + 2``, while the sets
themselves change at the end of the event's cycle because the next grant
must see them.

Meeting cases inside the unit
-----------------------------

================================================= ==============================
case                                              outcome
================================================= ==============================
commit of ``p`` and a first beat on ``p`` in one  the choice uses the stale bits
cycle                                             and PROF_VALID before the
                                                  commit; a copy that starts
                                                  reads the new live bank and
                                                  leaves its set fresh
PROF_INVAL of ``p`` and a first beat on ``p`` in  the beat sees ``p`` valid
one cycle
first beat that starts a copy and an access that  the access waits for the whole
could complete in the next cycle                  copy
sector report and first beat on one set in one    the count is unchanged
cycle
first beat that starts a copy in the last cycle   the copies run back to back
of a copy
================================================= ==============================

Checker and tests
-----------------

``ous_det_ctl_chk`` is bound to ``ous_det_ctl``. It checks that PREADY and
PSLVERR come only in an access phase and never in reset or the first cycle
after it, that no access completes while the loader runs, that the RAM has
one user a cycle, that a copy runs its whole length, that a set count never
goes below 0 or past its maximum, that a copy starts only into a set with
no sector, and that ``ctl_set_ready`` and the set words hold while sectors
use the set. It also checks the bus master's side and the interrupt.

``make test-det-ctl`` runs the unit testbench. Its model follows the
interface specification cycle by cycle and checks every grant, set choice,
set word, ready bit, APB completion cycle, read value and PSLVERR, and
``irq``, in directed register tests and in random sector and register
traffic with resets in mid-traffic. ``make lint-det-ctl`` and
``make elab-det-ctl`` lint the unit and read it through synthesis. The
targets live in the unit's make include under the testbench folder.
