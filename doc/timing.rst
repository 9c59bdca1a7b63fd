Timing
======

Both tops meet their 3.0 ns clock at the ASAP7 slow corner after synthesis.
The figures on this page come from one run of ``make synth`` on the
full-size designs of both tops, with the constraints of ``syn/ous.sdc``
that layout uses (minimum and maximum delays on every port, 60 ps of clock
uncertainty for setup and 20 ps for hold, data pins only before
placement). The run leaves its reports in ``synth/ous_1r`` and
``synth/ous_2r`` under the build folder. No endpoint of either top has
negative slack.

===================== ================================ ================================
result                ``ous_1r``                       ``ous_2r``
===================== ================================ ================================
worst slack           +87 ps (timing detector, S3      +32 ps (acquisition, rate of the
                      sum)                             estimate)
total negative slack  0                                0
cells                 120,380 (19,690 registers)       223,113 (31,021 registers)
cell area             19,595 um^2                      34,601 um^2
===================== ================================ ================================

The rate register ``est_rate`` of the acquisition estimates forms the
rates at both limits when the stage takes its zone fields, as
``2 L round(2^16 / L)`` and its negative, so the compare with the limits
only selects among them and the product of the unclamped angle, and does
not share a cycle with the 16 x 17-bit product. In the lag CORDIC the
angle of a stage pair is one of four constant sums of the previous angle,
formed at once, which the signs of the two iterations select. A synthesis
estimate of a path near zero moves by some tens of picoseconds between
builds, so the slack of ``ous_2r`` is thin there. The layout figures
below are the sign-off.

These are synthesis figures, so wire loads and buffering are estimates.
The layout figures follow under `Layout`_. ``ous_2r`` is a little
less than twice ``ous_1r``, because it repeats the front end, the
equalizer with its LMS, the look-ahead delay width and the interpolator
bank, adds the joint equalizer and the second reader's demodulator, and
keeps one register file, NCO, slicer, sync detector and packer.

The registers split as follows. The regressor history is the largest part
of the LMS, and in ``ous_2r`` it is four beats longer (35 instead of 31)
because the joint error comes three cycles later and an offset regressor
reaches one beat further back. The synthesis drops the lanes of the
oldest beat that no regressor reads. The zone queue of the packer holds
256 words of 4 bits in flops (one word is never used, because the count
saturates at 255) and its read register, and it is more than a third of
the packer.

======================================= ============ ============
registers                               ``ous_1r``   ``ous_2r``
======================================= ============ ============
acquisition (``ous_acq``)               5,374        7,156
one equalizer with its LMS              4,301        4,511
LMS of one equalizer (``ous_fse_lms``)  2,449        2,659
regressor history of one equalizer      1,976        2,184
joint equalizer (``ous_jeq``)                        1,220
slot 0 positions delayed to the LMS                  100
packer (``ous_pck``)                    2,810        2,810
zone queue of the pending closes        1,028        1,028
======================================= ============ ============

Worst path of each unit
-----------------------

A path is listed under the unit that holds its end register. Names are
relative to the unit's instance unless they start in another unit. The
figures come from the per-unit reports ``timing_<unit>.rpt`` that
``make synth`` writes beside ``timing.rpt``, which include the two LMS
modules on their own.

=============== ================================================= ========================================================= ====
unit            start                                             end                                                       ps
=============== ================================================= ========================================================= ====
``ous_ctl``     input ``apb_paddr[8]``                            ``u_regs.ctl_rdata_q[2]``                                 893
``ous_fe``      ``fe_gain_digits[16]``                            ``fe_data[43]``                                           634
``ous_fse``     ``fse_hist_s1[73]``                               ``g_lane[1].u_lane.fse_pair_s2[74]``                      522
``ous_fse_lms`` ``fse_lms_err_s2``                                ``fse_lms_acc[135]``                                      950
``ous_acq``     ``u_block.bk_pb_i_s5[1]``                         ``u_block.bk_prod_s6[4][30]``                             193
``ous_lad``     ``g_reader[0].u_fse.g_lane[1].u_lane.fse_y[9]``   ``g_stage[0].g_data.data[19]``                            2495
``ous_itp``     ``u_nco.itp_phase[3]``                            ``u_nco.itp_phase[24]``                                   524
``ous_tl``      ``u_ted.tl_tap_sum_s2[32]``                       ``u_ted.tl_sum_s3[24]``                                   87
``ous_tl_lms``  ``u_itp.u_seq.itp_sf[3]``                         ``tl_err_neg_s1[2]``                                      798
``ous_sm``      ``u_tl.tl_sf[3]``                                 ``sm_close_s1``                                           698
``ous_pck``     input ``axis_tready``                             ``u_fifo.u_side_ram.g_flop.rd_data_q[21]``                1344
=============== ================================================= ========================================================= ====

In ``ous_2r`` the per-unit reports give these worst endpoints. The
interpolator row covers the NCO and both banks. The front-end and
equalizer rows cover both readers, and the start names the reader of the
path.

=============== ================================================= ========================================================= ====
unit            start                                             end                                                       ps
=============== ================================================= ========================================================= ====
``ous_ctl``     input ``apb_paddr[11]``                           ``u_regs.ctl_rdata_q[9]``                                 608
``ous_fe``      ``g_reader[1]``: ``fe_gain_digits[15]``           ``fe_data[51]``                                           587
``ous_fse``     ``g_reader[1]``: ``fse_hist_s1[113]``             ``g_lane[4].u_lane.fse_pair_s2[55]``                      594
``ous_fse_lms`` ``g_reader[0]``: ``fse_lms_flip``                 ``fse_lms_acc[0]``                                        625
``ous_acq``     ``u_est.est_rate_mul[2][21]``                     ``u_est.est_rate_us[29]``                                 32
``ous_lad``     ``g_reader[1].u_fse.g_lane[0].u_lane.fse_y[9]``   ``g_stage[0].g_data.data[89]``                            2465
``ous_itp``     ``g_reader[1].g_offset.offset_q[6]``              ``g_reader[1].u_bank.g_lane[1].u_farrow.itp_c2_s2[13]``   338
``ous_jeq``     ``jeq_digits_q[17]``                              ``jeq_part_s2[311]``                                      670
``ous_tl``      ``u_ted.tl_tap_sum_s2[182]``                      ``u_ted.tl_sum_s3[22]``                                   139
``ous_tl_lms``  ``g_joint.u_jeq.jeq_sf[3]``                       ``tl_err_neg_s1[3]``                                      812
``ous_sm``      ``u_tl.tl_sf[3]``                                 ``sm_close_s1``                                           687
``ous_pck``     input ``axis_tready``                             ``u_fifo.u_side_ram.g_flop.rd_data_q[17]``                1373
=============== ================================================= ========================================================= ====

Acquisition
-----------

Acquisition holds the least margin of ``ous_2r``, and the timing
detector that of ``ous_1r``. Five paths of acquisition are built for the
clock without moving any result of the unit by a cycle:

- The combination of the readers through the joint taps' response (stage
  J) takes the response as registered Booth
  digits, loaded outside a sector and held from the start beat on, and
  adds every Booth row of its four products in one carry-save tree with a
  parallel-prefix add.
- The partial products of ``P_s R`` sit behind the NCO register of
  ``P_s`` and its fan-out. The multiples 0 to 7 of ``R`` are registered, and each partial product selects three of them with
  slices of ``P_s`` and adds them with one carry-save level and a
  parallel-prefix add.
- The offset term of the second reader's demodulator angle,
  ``(o R) >>> 6``, is registered like the lane multiples of
  ``R``, so both are taken from the fields of cycle ``s + 5``. The clamp
  of ``o_r`` to [-128, 128] in ``ous_core`` stands in front of the product
  in that cycle.
- S5 registers the eight products alone, and S6 adds them into ``D``
  in carry-save form with one parallel-prefix add. The block sum of S4,
  40 bits wide with two readers, uses a parallel-prefix add as well.

The worst acquisition endpoint is a product register of S6 in the block
unit in ``ous_1r`` (+193 ps) and the estimate's rate register in ``ous_2r`` (+32 ps), which
is described at the top of this page.

Equalizer and LMS
-----------------

The equalizer's worst path is the first product stage of the FIR. The LMS
paths have plenty of margin in both tops: the regressor stage, where one
9 x 7-bit product and an add share a cycle, and the tap update, which in
``ous_2r`` starts from the captured sign of the centre joint tap. The
error sign in ``ous_tl_lms`` has more than 790 ps in both tops. The
per-reader positions of slot 0 add 100 plain registers in ``ous_2r`` and
no logic worth a path.

The joint equalizer forms 70 products of ten bits by ten in its first two
cycles. It met 3.0 ns only once the taps were kept as registered Booth
digits and no select stood in front of the products (its design note
gives the steps), and it has 670 ps to spare.

NCO recurrence and the timing loop
----------------------------------

The NCO is the only place where a result must be ready for the next beat in
one cycle. We compute the instants for both the zone step and ``S``, and
the candidates ``V_j`` (and on a hand-off ``V_j + S_a`` and ``V_j - S_a``)
with one carry-save level and a carry-select add each, so the start,
active, hold and count decode only picks among finished sums at the end.
No select stands in front of the adders. The count and the signs that
steer the pick come from parallel-prefix carries rather than from the
sums, which synthesis maps as ripple adders and which would otherwise sit
on the select. The carries, signs and candidate sums come from the shared
prefix adder. The worst interpolator endpoint is the NCO's phase register
in ``ous_1r`` (524 ps) and a Farrow bank fed from the second reader's
offset register in ``ous_2r`` (338 ps), so every path of the recurrence
has at least that much.

The frequency limit and the hand-off copies of the jump are registered
when their inputs arrive, a cycle or more ahead, and add nothing to the
recurrence. The hand-off's ``m`` is registered before it goes to
ACQ_STEP, so the register file's read data does not start in the NCO,
and the worst ``ous_ctl`` path runs from the APB address (893 ps in
``ous_1r``).

The loop around it is counted in cycles:

=============================== ============ ============ =========
path                            ``ous_1r``   ``ous_2r``   allowed
=============================== ============ ============ =========
interpolator output to NCO      5            8            10
NCO to NCO                      9            12
=============================== ============ ============ =========

The joint equalizer's three cycles are the only difference. Acquisition,
with the extra combining stage of ``ous_2r``, and the LMS adaptation lie
outside the loop. ``make test-top`` measures the ``ous_1r`` figures
(``loop_latency``), and the ``ous_2r`` ones follow from the pipeline table
of the datapath specification.

Margins from one build to the next
----------------------------------

A rebuild after an edit elsewhere in the design can move these slacks by
about 100 ps, because synthesis recovers area wherever its own estimate
shows spare time, also on paths whose own logic did not change. The
demodulator positions, the lag products and the rate of acquisition, the
timing detector and loop filter (whose sum synthesis can map as a ripple
of majority cells), and the NCO recurrence have the least margin, so check
them first after a change.

Layout
------

``make pnr`` takes each top whole through layout and checks it. We
synthesize with the RAM wrappers mapped to the platform's macros
(``OUS_MACROS``), hand the netlist to the OpenROAD flow scripts for ASAP7
with ``pnr/config.mk`` and ``syn/ous.sdc``, and prove the routed netlist
equal to the RTL, with the macros compared at their pins. Timing is signed
off after extraction of the routed wires at the slow corner (WC, SS
libraries, 0.63 V, 100 C) and the fast corner (BC, FF libraries, 0.77 V,
25 C). ``scripts/pnr_report.py`` reads the flow's reports into the table
below and fails on a missing figure, an unrouted net, a router DRC
violation or negative slack at either corner. The total is the sum of
the negative slacks, so 0 means that no endpoint fails.

============================== ================== ==================
result                         ``ous_1r``         ``ous_2r``
============================== ================== ==================
nets routed                    153,409 of 153,409 295,111 of 295,111
router DRC violations          0                  0
setup slack, WC (worst, total) +505.0 ps, 0.0 ps  +284.5 ps, 0.0 ps
hold slack, WC (worst, total)  +40.6 ps, 0.0 ps   +34.4 ps, 0.0 ps
setup slack, BC (worst, total) +1501.0 ps, 0.0 ps +1382.8 ps, 0.0 ps
hold slack, BC (worst, total)  +7.9 ps, 0.0 ps    +8.3 ps, 0.0 ps
standard cells, taps included  139,136            261,750
macros                         5                  5
cell and macro area            20,981 um^2        37,436 um^2
core area                      43,515 um^2        76,815 um^2
utilization                    48 %               49 %
============================== ================== ==================

Both tops go through whole, so no unit is laid out on its own. The whole
of ``make pnr``, synthesis and equivalence included, took 13 minutes on
six threads of an 8-core machine that ran other checks beside it. The
standard cells count the tap, tie, clock tree, repair and hold cells the
flow adds to the netlist (120,380 and 223,113 cells after synthesis), and
the five macros are the four ``fakeram7_256x32`` of the zone table and the
``fakeregfile_64x64`` of the output FIFO. Both routed netlists are proved
equal to their RTL.

The synthesis run inside ``make pnr`` gives the same netlists and
estimates as ``make synth`` above (+87 ps and +32 ps). Its estimate takes
the clock as ideal and the wires by fan-out, and the routed design has
more margin at the slow corner, as the table shows.

Both tops use the same 3.0 ns clock and port delays as synthesis. The
constraints give every port a minimum and a maximum delay: a fifth of the
cycle (600 ps) on either side of the block for the neighbour's logic, and
50 ps as the earliest a neighbour's register can change its output. The
reset input ``rst_n`` reaches nothing but the data pin of the reset
synchronizer's first stage, an asynchronous input that the synchronizer is
there to take, so the path from it is false.

Until placement the synchronized reset reaches every register on one
unbuffered net, so ``syn/ous.sdc`` times data pins only there. Once the
placer has buffered the net, ``pnr/time_resets.tcl`` times the synchronized
reset from the start of clock tree synthesis, and every later step, the
sign-off included, times it the same way:

- its release, by the recovery and removal checks at every register's
  asynchronous pin;
- its assertion, from the synchronizer through the registers' clear and
  preset arcs (``sta_preset_clear_arcs_enabled``) to every output port,
  against the ports' output delays, because that is when a neighbour that
  is not reset with the block sees the reset.

An assertion that reaches a register's data pin is not timed, because that
register is in reset itself or holds no control state. The setting that
turns the clear and preset arcs on is not saved with the constraints, so
``pnr/reset_arcs.tcl`` sets it again before every later step, the
sign-off included, so the slacks in the table above cover these paths.

Hold is the tight side, at the fast corner. The clock tree takes about
250 ps to reach a register there (400 ps at the slow corner), against 50 ps
of minimum input delay. Short register-to-register paths therefore need
added delay. The constraints give hold an uncertainty of its own, 20 ps,
for clock skew and the error of the extracted wires, while setup keeps
60 ps, which also covers the clock's cycle-to-cycle jitter. A hold check
launches and captures on the same clock edge, so that jitter does not
enter it. The 20 ps is an allowance, not a measured figure.

With it the flow added 7,450 hold buffers to ``ous_1r`` (6,319 during
clock tree synthesis and 1,131 after global routing) and 16,345 to
``ous_2r`` (13,405 and 2,940), about a twentieth of their standard cells.
The repair aims at 10 ps of hold slack on the estimated wires
(``HOLD_SLACK_MARGIN``), because the extracted wires of the routed design
can take some of it back, and the fast-corner hold slack after extraction
is +7.9 ps (``ous_1r``) and +8.3 ps (``ous_2r``).
