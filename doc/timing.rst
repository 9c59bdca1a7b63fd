Timing
======

Both tops meet their 3.0 ns clock at the ASAP7 slow corner after synthesis.
The figures on this page come from one run of ``make synth`` on the
full-size design with the constraints of ``syn/ous.sdc``, which leave a fifth
of the cycle to the logic outside the ports and take 60 ps of clock
uncertainty. The run leaves its reports in ``build/synth/ous_1r``. No
endpoint has negative slack, and the worst one has 124 ps.

===================== ===============================
result                value
===================== ===============================
worst slack           +124 ps (acquisition, ``D``)
total negative slack  0
cells                 99,218 (14,563 registers)
cell area             16,350 um^2
===================== ===============================

The acquisition unit accounts for nearly all of the growth over the
build before it, which ``make synth`` puts at 64,245 cells and 9,447
registers. Of the registers 4,807 are in ``ous_acq``, and with its changes
to the NCO and the control unit it adds about 35,000 cells. These are synthesis figures. The design has not been through place
and route yet, so wire loads and buffering are estimates.

full-size designs with the constraints of ``syn/ous.sdc``, which leave a
fifth of the cycle to the logic outside the ports and take 60 ps of clock
uncertainty. The run leaves its reports in ``build/synth/ous_1r`` and
``build/synth/ous_2r``. No endpoint of either top has negative slack.

===================== ================================ ================================
result                ``ous_1r``                       ``ous_2r``
===================== ================================ ================================
worst slack           +159 ps (timing error detector)  +145 ps (timing error detector)
total negative slack  0                                0
cells                 64,245 (9,447 registers)         131,720 (15,894 registers)
cell area             11,169 um^2                      21,017 um^2
===================== ================================ ================================

These are synthesis figures. The design has not been through place and
route yet, so wire loads and buffering are estimates. ``ous_2r`` is a little
more than twice ``ous_1r``, because it repeats the front end, the equalizer,
the look-ahead delay width and the interpolator bank, and adds the joint
equalizer, while the register file, the NCO, the slicer, the sync detector
and the packer exist once.

Worst path of each unit
-----------------------

A path is listed under the unit that holds its end register. Names are
relative to the unit's instance unless they start in another unit. The
figures come from the per-unit reports ``timing_<unit>.rpt`` that
``make synth`` writes beside ``timing.rpt``. The synthesis script has no
per-unit report for ``ous_acq``, so its row is the design's worst endpoint
in ``timing.rpt``, which lies in that unit.

``make synth`` writes beside ``timing.rpt``. The look-ahead delay and the
split of the interpolator into NCO, banks and index sequencer were read
from the same netlist with the report restricted to their registers. The
first table is ``ous_1r``.

================ ===================================== ========================================= ==========
unit             start                                 end                                       slack (ps)
================ ===================================== ========================================= ==========
``ous_ctl``      input ``apb_paddr[0]``                ``u_regs.ctl_rdata_q[1]``                 1134
``ous_fe``       ``fe_gain_digits[14]``                ``fe_data[0]``                            556
``ous_fse``      ``fse_cur_s1[2]``                     ``g_lane[1].u_lane.fse_pair_s2[17]``      849
``ous_acq``      ``u_block.bk_start_s6``               ``u_block.bk_d_im[39]``                   124
``ous_lad``      ``u_fse.g_lane[5].u_lane.fse_y[9]``   ``g_stage[0].g_data.data[59]``            2496
``ous_itp``      ``u_lad.g_stage[19].ctrl[4]`` (hold)  ``u_nco.itp_phase[1]``                    189
``ous_tl``       ``u_ted.tl_tap_sum_s2[16]``           ``u_ted.tl_sum_s3[22]``                   198
``ous_sm``       ``u_tl.tl_sf[3]``                     ``sm_close_s1``                           561
``ous_pck``      input ``axis_tready``                 ``u_fifo.pck_bypass_side_q[10]``          1327
================ ===================================== ========================================= ==========

The worst path of the acquisition unit is the accumulation of ``D``, a
three-input add of 40 bits. Its CORDIC stages, each with two dependent
add-subtracts, use parallel-prefix adders, because the synthesis tool
builds a plain ``+`` as a ripple chain and two of those do not fit in a
cycle. The detector sum of ``ous_tl`` takes the same kind of adder for the
same reason. The worst path of the interpolator is still the NCO
recurrence, which the hand-off left as it was: the jump goes through the
adjustment register, and the step estimate through registered multiples.

Equalizer and LMS
-----------------

The equalizer's worst path is the first product stage of the FIR. The LMS
paths, read from the same netlist with the report restricted to their
registers, have plenty of margin. The worst is the tap update in
``u_lms`` (``fse_lms_err_s2`` to ``fse_lms_acc``, 970 ps), and the
regressor stage, where one 9 x 7-bit product and an add share a cycle, has
more. The error sign in ``ous_tl_lms`` has 920 ps and the snapshot
registers in ``ous_ctl_snap`` 1417 ps.

Synthesized alone (``make synth-unit UNIT=ous_fse``) the equalizer has
29,981 cells, 4,283 of them registers, of which the regressor history holds
1,984 and the accumulators 256. That run meets the clock by its layout
estimate (62 ps), but its timing report shows -19 ps on the FIR product
stage (``fse_hist_s1`` to ``fse_pair_s2``), a path between registers that
has 631 ps in the run of the whole block. The figures of ``make synth``
above are the ones that count for ``ous_1r``.

In ``ous_2r`` the per-unit reports give these worst endpoints. The
interpolator row covers the NCO and both banks.

================ ============================================================= ==========
unit             end                                                           slack (ps)
================ ============================================================= ==========
``ous_ctl``      ``u_regs.ctl_rdata_q[24]``                                    1176
``ous_fe``       ``g_reader[1].u_fe.fe_data[3]``                               686
``ous_fse``      ``g_reader[0].u_fse.g_lane[1].u_lane.fse_pair_s2[150]``       797
``ous_lad``      ``g_stage[19].ctrl[0]``                                       2652
``ous_itp``      ``g_reader[0].u_bank.g_lane[4].u_farrow.itp_c3_s2[11]``       250
``ous_jeq``      ``u_jeq.jeq_part_s1[310]``                                    573
``ous_tl``       ``u_ted.tl_sum_s3[23]``                                       145
``ous_sm``       ``sm_close_s1``                                               707
``ous_pck``      ``u_fifo.pck_bypass_side_q[16]``                              1067
================ ============================================================= ==========

The worst path of the timing detector is its final add of the tap
products. In the front end it is the gain multiply, which starts from the
Booth digits of the gain that are registered beside the gain accumulator.
The interpolator bank is limited by the sum of the three Farrow products,
because its last stage reduces ``683 T``, the rounding half and ``x`` in
carry-save form before a single carry-select add. In ``ous_2r`` the bank's
first stage is longer, because the reader offset selects the window and
adds its fraction to ``mu`` ahead of the Farrow coefficients, and that path
from ``offset_q`` is the worst of the interpolator with 250 ps to spare.

The joint equalizer of ``ous_2r`` forms 70 products of ten bits by ten in
its first two cycles. It met 3.0 ns only once the taps were kept as
registered Booth digits and no select stood in front of the products (the
unit's design note gives the steps), and it now has 573 ps to spare.

NCO recurrence
--------------

The NCO is the only place where a result must be ready for the next beat in
one cycle. We compute the instants for both the zone step and ``S``, and the
candidates ``V_j`` and ``W_j`` with carry-select adds, so the start, active
and count decode only picks among finished sums at the end. The hold flag is
the one select ahead of the adders, because an adjustment that fails the
epoch test is already zeroed when it arrives.

The timing loop around it has a budget of several cycles. An interpolator
output reaches the NCO 5 cycles later, and the result for an NCO beat is
used 9 cycles after it (``make test-top`` measures both). In ``ous_2r`` the
joint equalizer adds 3 cycles, so the figures are 8 and 12
(``make test-top-2r``).

Margins from one build to the next
----------------------------------

A rebuild after an edit elsewhere in the design can move these slacks by
about 100 ps, because synthesis recovers area wherever its own estimate
shows spare time. The accumulation of ``D``, the CORDIC stages of
acquisition, the timing detector and the NCO recurrence have the least
margin, so check them first after a change.
