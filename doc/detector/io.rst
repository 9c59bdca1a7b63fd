Detector input and output units
===============================

``ous_det_in`` takes the stream, deals each window of a sector out to an
engine and records the order of windows and sector ends in the order FIFO.
``ous_det_out`` follows that FIFO, reads the engines' output buffers in
order and packs their rows into output beats. Both FIFOs are instances of
``ous_det_fifo``, a synchronous FIFO whose words sit in an ``ous_ram_1r1w``
wrapper with a bypass register, so a word written into an empty FIFO is at
the head in the next cycle. The order FIFO holds ``OUS_DET_ORDER_DEPTH``
(32) entries of 36 bits and the output FIFO ``OUS_DET_OUT_DEPTH`` (8)
beats of 82 bits.

Input unit
----------

Skid buffer and issue
~~~~~~~~~~~~~~~~~~~~~

Beats wait in a skid buffer of two entries. ``s_axis_tready`` is a flop
that is high whenever the buffer will hold fewer than two beats at the
start of the next cycle, so it never looks at ``s_axis_tvalid`` in the
same cycle, and it is low in reset and in the first cycle after. Each beat
is decoded as it is written into the buffer. We keep its data with the
lanes not taken at zero, the number of bauds taken, TLAST, the bad flag,
its frame error and TDEST, so the issue logic works only from flops.

The head beat issues in the first cycle in which everything it needs is
free:

============================= ================================================
the beat                      needs
============================= ================================================
opens a window                an engine that can take it: ``eng_take`` high
                              and not opened in the cycle before
starts a window or has TLAST  a free slot in the order FIFO
is a sector's first beat      ``ctl_sec_grant``
============================= ================================================

An engine registers an open one cycle after we decide it, so its
``eng_take`` is still high in the next cycle. We mask the engine that
``in_win_open`` names in that cycle, and ``eng_take`` is correct again one
cycle later. Among the engines left we take the first one in turn,
starting from the engine after the one that took the last window. The turn
pointer moves on every open, a cancelled window's included, so a long
sector deals its windows to the engines 0, 1, 2 and so on, and an engine
that is still busy with two windows is passed over.

The sector's first beat raises ``in_sec_req`` with its TDEST while it sits
at the head, and the control unit answers in the same cycle with the grant,
the set and the invalid-profile flag. ``in_sec_take`` is the issue of that
beat. An empty sector asks for its profile like any other, so it counts as
an invalid-profile sector or holds its set until its TLAST beat is written
at the output.

Windows
~~~~~~~

Every beat before TLAST carries eight bauds, counting a malformed beat as
eight, so the beat number ``b`` alone places a beat in its windows. We keep
``b``, its phase ``p = b mod 16`` and the engines of the own window (the
window ``j`` with ``b = 16 j + p``) and of the other open window, which is
the window before in phases 0 to 3 and the next one in phases 11 to 15.

========= ====================================== ============================
phase     captured by, at offset                 window strobes
========= ====================================== ============================
0 to 3    own window at ``p + 5``, the window    the window before closes on
          before at ``p + 21``                   phase 3
4 to 10   own window at ``p + 5``
11        own window at ``p + 5``, the next      the next window opens on
          window at 0                            the next free engine in turn
12 to 15  own window at ``p + 5``, the next
          window at ``p - 11``
========= ====================================== ============================

After phase 15 the next window becomes the own one and the own one becomes
the window before. A sector's first beat opens window 0 on a free engine
when it has a baud (an empty sector has no window) and is captured at
offset 5, so window 0 leaves offsets 0 to 4 unused. The
beat that starts a window (phase 0 with at least one baud) pushes a window
entry into the order FIFO with the window's engine.

The TLAST beat ends the sector. It closes the own window and, in phases 0
to 3, the window before too, and it cancels the next window if its history
was opened (phases 12 to 15). A TLAST beat on phase 0 without bauds cancels
the own window, whose history beats were captured but which has no baud,
and the window before is then the sector's last. A cancelled engine does
not capture the beat that cancels it. The TLAST beat pushes an end entry,
which also carries the window when the beat starts one.

The descriptors follow from the phase and the ``n`` bauds of the TLAST
beat. ``L`` below is ``8 p + n`` and the pad is ``n mod 2``.

=================================== ====== ============== ===== ==== ======
window closed                       len    span           pad   last tail
=================================== ====== ============== ===== ==== ======
own, on TLAST                       L      L + pad        pad   1    n
before, on phase 3 without TLAST    128    160            0     0    unused
before, on TLAST, own window kept   128    128 + L + pad  pad   0    unused
before, on TLAST, own cancelled     128    128            0     1    0
=================================== ====== ============== ===== ==== ======

For example the sector of 301 bauds from the datapath page has 38 beats,
the last with TKEEP 0x1F. Beat 11 opens window 1, beat 16 starts it and
pushes its entry, and beat 19 closes window 0 with span 160. Beat 27 opens
window 2 and beat 32 starts it. Beat 35 closes window 1 with span 160.
Beat 37 is the TLAST beat on phase 5 with five bauds and closes window 2
with ``L = 45``, span 46, pad 1 and tail 5, and it pushes the end entry.
Note that the window before can carry the pad in its warm-up: with TLAST on
phase 1 and three bauds, it closes with span 140 and pad 1.

Sector state
~~~~~~~~~~~~

The first beat latches the set, the invalid-profile flag and TDEST for the
sector's later windows and its end entry. The frame error of every beat is
ORed into the sector and reported by ``in_frame_err`` in the cycle after
the beat issues. The first sector after reset is marked until its TLAST
beat issues. The end entry carries the baud count ``8 b + n`` modulo
2^16, the input bad flag of the TLAST beat and these flags.

Output unit
-----------

The output unit keeps a queue of two order entries and works on its head.
It pops the order FIFO in the cycle it takes the FIFO's head into the queue,
and the next entry is at the FIFO's head in the following cycle, so one
entry a cycle can be taken. Its row pops and releases leave registers,
which gives a three-stage pipeline:

===== =========================================== ===========================
cycle work                                        registered at the end
===== =========================================== ===========================
c     decide from the head entry and the engine's row pop, release, beat's
      registers whether a row or an end beat       keep, TLAST and bad flag,
      goes out                                     sector report
c+1   pop seen by the engine, row read from        beat word, ``out_sec_*``
      ``eng_ob_data`` and masked by TKEEP
c+2   beat written into the output FIFO,           FIFO entry
      sector reported
===== =========================================== ===========================

A window entry takes the window's rows one a cycle as ``eng_ob_rows``
shows them written: all 16 for a window that is not its sector's last, and
``(L - tail) / 8`` for a last window. After its last row a window that is
not last is released, and its saturated count is added to the sector's. A
last window stays in its engine, and we remember that engine for the end
entry.

The end entry writes the TLAST beat. With a tail of one to eight bauds it
pops the tail row of the last window with TKEEP ``2^tail - 1``, otherwise
it writes an empty beat with TKEEP 0, and in both cases it releases the
last window if the sector had one. The bad flag is the OR of the entry's
input bad flag, frame error, invalid profile and first-after-reset flags.
The same cycle reports the sector to the control unit, with
``out_sec_sat`` the sector's sum of ``eng_ob_sat``, held at 0xFFFF. Lanes
outside TKEEP are zero in TDATA and TUSER, whatever the engine shows.

A beat is decided only when the output FIFO will still have room for it
behind the two beats in flight, so the FIFO never overflows and an output
stall stops the unit at once. A stall reaches the engines through their
full output buffers, and the input through the engines.

The queue is refilled in the cycle its head is used up, so a run of
sectors of one beat (empty, or 8 bauds or fewer), whose entries each take
one beat, goes out at one beat a cycle.

One hazard comes from the registered releases. An engine sees a release
one cycle after we decide it and shows its next window from the cycle after
that, so we do not read an engine in the cycle its release is on
``out_ob_release``. At one beat a cycle the next window in order is always
on another engine, because the one before was still open when it was dealt,
so this costs a cycle only after an idle input.

Checkers
--------

``ous_det_in_chk`` and ``ous_det_out_chk`` are bound to the two units
(``dv/sva/ous_det_sva.f``).

================ =============================================================
checker          asserts
================ =============================================================
ous_det_in_chk   TREADY low in the first cycle after reset and equal to its
                 register, the skid buffer never above two beats, an issue
                 only with its engine, order slot and grant, no order FIFO
                 overflow or underflow, one order entry per window start and
                 per TLAST beat counted at the port, every opened window
                 started or cancelled, opens only to a free engine, closes,
                 cancels and captures only on an open window, descriptors
                 within the window rules
ous_det_out_chk  order pops only when valid, rows popped only when written,
                 one release per window after all its rows, no output FIFO
                 overflow, the output held under a stall, one sector report
                 per TLAST beat written
================ =============================================================
