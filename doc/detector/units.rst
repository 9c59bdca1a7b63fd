Detector unit contracts
=======================

``ous_det`` is built from four kinds of unit: the input unit ``ous_det_in``,
the control unit ``ous_det_ctl``, six engines ``ous_det_eng`` and the
output unit ``ous_det_out``, with the reset synchronizer ``ous_rst_sync``
in front of them. Every unit takes ``clk`` and the synchronized active-low
reset ``rst_n`` and registers its outputs, except where a table marks a
signal as combinational. Both stages of the synchronizer sample the port's
``rst_n`` on the rising edge of ``clk``, so the units enter and leave reset
just after a clock edge. This page lists what passes between the units and
when. Formats are those of the datapath specification, and per-engine buses
put engine ``e`` in bits ``[W*e+W-1:W*e]``.

An output is named after the unit that drives it (``in_``, ``ctl_``,
``eng_``, ``out_``). Inside an engine the submodules are the sample buffer
``ous_det_sbuf``, the branch-metric unit ``ous_det_bmu``, the radix-4
add-compare-select ``ous_det_acs``, the beta LIFO ``ous_det_lifo`` on the
1R1W RAM wrapper, the LLR unit ``ous_det_llr``, the output buffer
``ous_det_obuf`` and the window sequencer ``ous_det_eng_seq``. The generic
synchronous FIFO ``ous_det_fifo`` serves as the order FIFO and the output
FIFO.

Input unit
----------

The input unit holds the stream slave with a two-entry skid buffer, so
``s_axis_tready`` comes from a register. It decodes TKEEP and TLAST, counts
bauds, cuts windows, opens, closes and cancels them on engines, broadcasts
each beat to the engines that capture it, asks the control unit for the
sector's profile set, and pushes the order FIFO. A beat leaves the skid
buffer (is *issued*) in the cycle in which every resource it needs is free;
with the input unit empty, a beat accepted in cycle ``a`` is issued in
cycle ``a + 1``.

=================== === ==== ================================================
signal              dir bits meaning
=================== === ==== ================================================
s_axis_*            i/o      input stream
in_cap_data         out 64   bauds of the issued beat, lanes not taken 0
in_cap_we           out 6    engine e writes the beat into its open half
in_cap_ofs          out 6x5  beat offset in engine e's half, 0 to 24
in_win_open         out 6    engine e opens a window
in_win_first        out 1    the opened window is its sector's window 0
in_win_set          out 1    profile set of the opened window
in_win_zero         out 1    the opened window's sector has an invalid
                             profile (all metrics 0)
in_win_close        out 6    engine e's open window is closed
in_win_len          out 6x8  ``L``, bauds delivered, 1 to 128
in_win_span         out 6x8  ``eb - s``, even, ``Lp`` to 160
in_win_pad          out 6    baud ``s + span - 1`` is the pad baud
in_win_last         out 6    the window is its sector's last
in_win_tail         out 6x4  bauds of the window on the TLAST beat, 0 to 8
                             (last window only)
in_win_cancel       out 6    engine e's open window is dropped
eng_take            in  6    engine e can take a window (combinational
                             use allowed, it comes from engine registers)
in_sec_req          out 1    a sector's first beat is at the skid head
                             (combinational)
in_sec_prof         out 4    its TDEST (combinational)
ctl_sec_grant       in  1    the first beat may issue (combinational)
ctl_sec_set         in  1    set the sector uses (combinational)
ctl_sec_zero        in  1    the profile is not valid (combinational)
in_sec_take         out 1    the first beat issues (combinational)
in_frame_err        out 1    a malformed beat was issued (high in the
                             cycle after it issues)
ord_valid           out 1    order FIFO not empty
ord_data            out 36   head entry (below)
out_ord_pop         in  1    output unit takes the head entry
=================== === ==== ================================================

The capture, open, close and cancel outputs of a beat issued in cycle ``i``
are registered and seen by the engines in cycle ``i + 1``. A window is
opened in the cycle of its first needed beat, together with that beat's
capture. It is closed together with the capture of its last needed beat,
or of the TLAST beat. A window opened for its history beats is cancelled
together with the TLAST beat's capture when its own first beat does not
come. Two windows can close in one cycle (a TLAST beat in the first four
beats of a window closes the window before it too), and one window can
close while another is cancelled.

An engine reads ``in_win_first``, ``in_win_set`` and ``in_win_zero`` with
the open strobe, and ``in_win_len``, ``in_win_span``, ``in_win_pad``,
``in_win_last`` and ``in_win_tail`` with the close strobe. Beat
``16 j - 5 + o`` of a sector is captured at offset ``o`` of window ``j``'s
half, so the window's own first beat is always at offset 5 and window 0
leaves offsets 0 to 4 unwritten. ``in_win_pad`` is set for every window
whose span ends on the pad baud. That includes the window before the last
one when the last window is shorter than its warm-up, and only the last
window delivers LLRs up to the pad. The engine of a cancelled window does
not capture the TLAST beat that cancels it, and a TLAST beat without bauds
is captured, as zeros, by the windows it closes. A TLAST beat on beat
``16 j - 5`` opens no window ``j``, because that window would have no baud,
so it needs no engine and the search for the next engine does not move.
An engine that sees ``win_open`` in cycle ``i + 1`` shows it on
``eng_take`` from cycle ``i + 2`` at the latest, and in cycle ``i + 1`` the
input unit offers no window to that engine.

Order FIFO entry (``OUS_DET_ORDER_DEPTH`` entries), pushed when a beat that
starts a window (``b mod 16 = 0``, with at least one baud) or a TLAST beat
is issued, one entry a cycle at most:

======== ===== ===============================================================
field    bits  meaning
======== ===== ===============================================================
win      0     the entry carries a window
engine   3:1   the window's engine, meaningful only with ``win``
end      4     the entry carries a sector end; a window in the same entry
               comes first
tail     8:5   bauds on the TLAST beat, 0 to 8
in_bad   9     input bad flag
frame    10    frame error in the sector
zero     11    invalid profile
first    12    first sector after reset
prof     16:13 TDEST of the sector
set      17    set of the sector
count    33:18 baud count modulo 2^16
set_use  34    the sector holds a set (valid profile)
rsvd     35    0
======== ===== ===============================================================

Control unit
------------

Register file, profile RAM (four ``ous_ram_1p`` of 256 by 32, word ``w`` of
a profile in RAM ``w mod 4`` at row ``{bank, profile, w / 4}``), the two
active sets with the loader, status and interrupt.

=================== === ==== ================================================
signal              dir bits meaning
=================== === ==== ================================================
apb_*               i/o      APB4 slave
irq                 out 1    interrupt
in_sec_req,         in  1, 4 sector request (combinational)
in_sec_prof
ctl_sec_grant       out 1    combinational from registers and the request:
                             profile invalid, or a set shared, or the set
                             to load is free and the loader idle or in its
                             last cycle
ctl_sec_set         out 1    set to use (combinational)
ctl_sec_zero        out 1    profile not valid (combinational)
in_sec_take         in  1    the first beat issues; a copy starts in the
                             next cycle when one is needed
in_frame_err        in  1    STATUS.FRAME_ERR event, one cycle after the
                             beat issues
ctl_set_data        out 1600 active set i, word w in [800i+32w+31:800i+32w]
ctl_set_ready       out 2    set i holds a finished copy
out_sec_done        in  1    a TLAST beat is written into the output FIFO
out_sec_info        in  32   its SECTOR_INFO value
out_sec_sat         in  16   its saturated count
out_sec_set_use,    in  1, 1 the sector held a set, and which
out_sec_set
=================== === ==== ================================================

A copy that starts in cycle ``c`` reads RAM rows in cycles ``c`` to
``c + 6`` and writes set words in ``c + 1`` to ``c + 7``, so
``ctl_set_ready`` of the set rises in cycle ``c + 8``. No APB access
completes in cycles ``c`` to ``c + 7``. An access that waits for the copy
completes in ``c + 8`` at the earliest, a profile-table read included,
because its RAM read is issued in ``c + 7``.

Engine
------

One window pipeline. Parameters none; the six instances are identical.

=================== === ==== ================================================
signal              dir bits meaning
=================== === ==== ================================================
in_cap_data         in  64   beat bauds
cap_we, cap_ofs     in  1, 5 this engine's capture strobe and offset
win_open, ...       in       this engine's open, close and cancel strobes
                             and descriptor fields (input unit)
eng_take            out 1    a half is free and no window is open
ctl_set_data,       in       active sets
ctl_set_ready
eng_ob_valid        out 1    the output buffer holds a window; the
                             oldest of the two it can hold is the head
eng_ob_rows         out 5    rows of the head window written, 0 to 16; a
                             last partial row counts when written
eng_ob_data         out 72   row at the read pointer: LLR of lane i in
                             [8i+7:8i], hard decisions in [71:64], lanes
                             past the window's bauds 0 (combinational from
                             the buffer registers)
eng_ob_len          out 8    ``L`` of the head window
eng_ob_tail         out 4    its tail, meaningful when last
eng_ob_last         out 1    the head window is its sector's last
eng_ob_sat          out 8    saturated LLRs of the head window, final when
                             every row is written
out_ob_pop          in  1    row consumed, read pointer advances
out_ob_release      in  1    head window finished, its slot freed
=================== === ==== ================================================

Output buffer rows: row ``r`` holds bauds ``s + 8r`` to ``s + 8r + 7``.
The engine's ports take the input unit's signal names without the
``in_`` prefix (``cap_we``, ``cap_ofs``, ``win_open``, ``win_first``,
``win_set``, ``win_zero``, ``win_close``, ``win_len``, ``win_span``,
``win_pad``, ``win_last``, ``win_tail``, ``win_cancel``), with the widths of
one engine's share. ``eng_ob_len``, ``eng_ob_tail``, ``eng_ob_last`` and
``eng_ob_sat`` are read only while ``eng_ob_valid`` is high.

``eng_take`` falls in the cycle the engine sees ``in_win_open``, so opens in
two successive cycles never land on one engine. The output buffer holds two
windows. A window enters it when its forward pass starts, which raises
``eng_ob_valid`` if the buffer was empty, and the forward pass starts only
while the buffer holds at most one window. ``eng_ob_*`` always show the head
window. ``out_ob_release`` frees the head's slot and clears the read pointer,
and a pop in the same cycle has no effect. A forward pass that waits for
the slot can start in the next cycle. The window behind the head, if
any, becomes the head in the next cycle with the rows it has written so
far, so ``eng_ob_rows`` can then step by more than one.

Output unit
-----------

Follows the order FIFO. For a window entry it pops the engine's rows as
they are written: all 16 for a window that is not its sector's last, and
``(L - tail) / 8`` for a last window. For an end entry it writes the TLAST
beat: the tail row of the last window (``tail`` lanes, read from the engine
of the sector's last window) or an empty beat, with the bad flag, and then
releases that window. Every beat goes into the output FIFO
(``OUS_DET_OUT_DEPTH`` beats), which drives ``m_axis_*``. The output unit
releases a window that is not its sector's last after popping its 16th
row, and the last window after writing the TLAST beat. It keeps the
sector's saturated count from ``eng_ob_sat`` of each window, the last
window's included (all its rows are written by the time the TLAST beat
is), and reports the sector on ``out_sec_*`` in the cycle its TLAST beat
is written.

=================== === ==== ================================================
signal              dir bits meaning
=================== === ==== ================================================
ord_valid, ord_data in       order FIFO head
out_ord_pop         out 1    take the head entry
eng_ob_*            in  6x   engine output buffers
out_ob_pop          out 6    row consumed
out_ob_release      out 6    window finished
m_axis_*            i/o      output stream
out_sec_*           out      to the control unit
=================== === ==== ================================================

``out_ob_pop`` and ``out_ob_release`` are registered. A pop in cycle ``t``
consumes the row that ``eng_ob_data`` shows in cycle ``t``, and the last
row's pop and the window's release can come in the same cycle. After a
release in cycle ``t`` the engine shows its next window on ``eng_ob_*``
from cycle ``t + 1``, and the output unit does not read that engine's
outputs in cycle ``t``. ``out_ord_pop`` is combinational: the output unit
raises it in the cycle it takes the head entry, which must be valid, and the
order FIFO shows its next head from the next cycle, so it can be popped in
every cycle. The output unit keeps two entries of its own.
