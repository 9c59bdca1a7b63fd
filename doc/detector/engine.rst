Detector engine
===============

``ous_det_eng`` runs the windows that the input unit deals to it, one
window pipeline with a backward unit and a forward unit that work at the
same time on two windows. The engine holds at most two windows, one in each
half of its sample buffer. Every engine is the same, and the detector has
six. The datapath specification gives the arithmetic and the schedule, and
the unit contracts give the ports. This page explains how the parts fit.

Units
-----

=================== ==========================================================
unit                what it does
=================== ==========================================================
``ous_det_eng_seq`` window queue, pass starts and interlocks, step positions
                    and flags
``ous_det_sbuf``    two halves of 25 beats in flops, one capture port and one
                    read port for each direction
``ous_det_bmu``     branch metrics of two bauds a cycle and their 64 two-baud
                    sums, one instance for each direction
``ous_det_acs``     radix-4 add-compare-select, one instance for each
                    direction (``FORWARD`` 0 or 1)
``ous_det_lifo``    64 entries of 16 state metrics on three 64 x 64
                    ``ous_ram_1r1w`` wrappers
``ous_det_llr``     two LLRs a cycle with hard decisions and saturation flags
``ous_det_obuf``    two windows of LLRs, each in 16 rows of 8 lanes, read
                    by the output unit oldest first
=================== ==========================================================

Window queue
------------

The sequencer keeps, for each half, whether it holds a window and whether
that window is closed, has started its backward pass and has started its
forward pass. Halves are taken in turn at each open, and a cancel gives the
open half back, so windows alternate halves and leave in the order they
came. The half also sets the window's LIFO direction: half 0 writes up from
address 0 and half 1 down from 63. A window's fields come in two parts. The
open strobe brings first, set and zero, and the close strobe brings the
length, span, pad, last and tail fields.

``eng_take`` is high when the next half is free and no window is open. It
falls in the cycle the engine sees an open, because the input unit decides
the next beat in that same cycle.

Passes
------

Each pass is a counter of steps left, a sample position that moves two
bauds a step, and a few flags of the window it runs. The sample buffer
reads the beat of the step and the top two lanes of the beat before it, and
registers the four samples ``z(k-2)`` to ``z(k+1)``. The branch-metric unit
then whitens, forms the errors and the metrics in three more stages, and
adds the metrics of the two bauds along every two-baud path. Its zero flags
clear the metrics of bauds 0 and 1 of a sector, of the pad baud and of
every baud of an invalid-profile window, and each stage reads its profile
fields from the set its own step carries.

The ACS keeps one register of 16 metrics and adds the path sums to it. It
clears the register in the cycle before a window's first step, so the
recursion starts from zeros without a gate in the metric loop. A backward
step writes the metrics it starts from into the LIFO, so the start value
itself is written when the window has no warm-up. The backward pass ends
with an extra step that covers bauds ``s`` and ``s + 1`` and only writes
``beta_(s+2)``.

The forward pass feeds the LLR unit from its last warm-up step on. In the
ACS cycle of a step, the LLR unit takes alpha from the forward ACS register,
the single-baud metrics of both bauds from the forward branch-metric unit
and the beta popped from the LIFO in the cycle before. Its first stage forms
``alpha(k+1)`` and ``beta(k+1)`` with one radix-2 step each and takes all
four metric sets relative to state 0. The second and third stages add the
branch sums ``T'`` and find the two minimums of each baud, and the fourth
shifts, saturates and takes the hard decision as the pair is written into
the output buffer.

Interlocks
----------

Three rules keep the two windows apart. The forward pass of a window waits
until its backward pass is far enough on that the first beta it pops is
written a cycle before, and until the output buffer has a free slot. The backward
pass of the next window waits until the forward pass of the window before
it has popped its first entry. From then on the new writes move from the
far end toward the near end one entry a cycle behind the reads, so they
never reach an entry that is still to be read. A half is freed in the cycle
of the forward pass's last step, after which no step reads it.

For example, a window in the middle of a sector at full rate starts its
backward pass in cycle 22 (its own first beat accepted in cycle 0) and its
forward pass in cycle 87. The forward pass pops its first beta in cycle
106, one cycle after the backward pass writes it, and the LLRs go into the
output buffer from cycle 110 to 173.

The output buffer has two slots, used in turn, so a forward pass can
start while the window before it still waits for the in-order output. The
slot being written and the slot shown to the output unit (the head) are
tracked apart. The write slot moves on when the row that completes its
window (``ceil(L / 8)`` rows) is written, not when the next forward pass
starts, because the LLR unit still writes the last rows of one window for a
few cycles after the next forward pass has begun. The LLR shift comes from
the write slot for the same reason.

Checks
------

The bound checker ``ous_det_eng_chk`` models the LIFO as one stack for
each direction, and asserts that every entry is read once after it is
written and returns the value the stack expects. It also asserts the pass
interlocks, that captures land only in the half of the open window, the
states and order of the window queue, and that the output unit pops only
written rows.

The unit testbench (dv/det/unit/eng, ``make test-det-eng``) drives the
engine's ports as the input, control and output units do, and compares
every row and saturated count with its reference recursions. It also holds
a schedule model written from the start rules of the datapath
specification. The model sees the open, close and cancel strobes,
``ctl_set_ready``, ``out_ob_release`` and reset of each cycle, starts each
window's passes in the first cycle the rules allow, and from the two start
cycles gives the cycle in which each row is first counted on
``eng_ob_rows`` and the value of ``eng_take`` in every cycle. Every test
compares both exactly, so a pass that starts a cycle late fails whatever
traffic came before it. A run fails if the model timed no row or saw no
rise of ``eng_take`` at a freed half. Before each run the model replays the
worked figures of the datapath specification (the full-rate table, the
backward start in ``x + 3``, the last LLRs in ``x + 138`` and ``x + 154``)
and must give them. The ``schedule`` test adds 0 to 100 idle cycles before
each of its full-rate sectors, odd and even in turn, so the full-rate table
is checked after gaps of both parities.

Timing
------

The metric loop is the only one-cycle loop: one add, six compares that
order the four candidates by the sign of their differences, and an AND-OR
select on 12-bit metrics. Everything else is pipelined, and the longest
stages are the whitening multiplies and the error's shift and rounding in
the branch-metric unit.
