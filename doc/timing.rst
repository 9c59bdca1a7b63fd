Timing
======

``ous_1r`` meets its 3.0 ns clock at the ASAP7 slow corner after synthesis.
The figures on this page come from one run of ``make synth`` on the
full-size design with the constraints of ``syn/ous.sdc``, which leave a fifth
of the cycle to the logic outside the ports and take 60 ps of clock
uncertainty. The run leaves its reports in ``build/synth/ous_1r``. No
endpoint has negative slack, and the worst one has 175 ps.

===================== ===============================
result                value
===================== ===============================
worst slack           +175 ps (NCO recurrence)
total negative slack  0
cells                 72,848 (11,914 registers)
cell area             12,512 um^2
===================== ===============================

These are synthesis figures. The design has not been through place and
route yet, so wire loads and buffering are estimates.

Worst path of each unit
-----------------------

A path is listed under the unit that holds its end register. Names are
relative to the unit's instance unless they start in another unit. The
figures come from the per-unit reports ``timing_<unit>.rpt`` that
``make synth`` writes beside ``timing.rpt``. The look-ahead delay and the
split of the interpolator into NCO, banks and index sequencer were read
from the same netlist with the report restricted to their registers.

================ ===================================== ========================================= ==========
unit             start                                 end                                       slack (ps)
================ ===================================== ========================================= ==========
``ous_ctl``      input ``apb_paddr[8]``                ``u_regs.ctl_rdata_q[28]``                1141
``ous_fe``       ``fe_gain_digits[15]``                ``fe_data[44]``                           225
``ous_fse``      ``fse_hist_s1[17]``                   ``g_lane[2].u_lane.fse_pair_s2[150]``     631
``ous_lad``      ``u_rst_sync.rst_hold`` (reset)       ``g_stage[19].ctrl[0]``                   2675
``ous_nco``      ``u_lad.g_stage[19].ctrl[4]`` (hold)  ``itp_phase[24]``                         175
``ous_itp_bank`` ``g_lane[0].u_farrow.itp_pow3_s2[2]`` ``g_lane[0].u_farrow.itp_term_s3[24]``    528
``ous_itp_seq``  ``u_nco.itp_sf_s1[2]``                ``itp_bidx_next[15]``                     1925
``ous_tl``       ``u_ted.tl_sum_s3[30]``               ``u_filter.tl_loop_adj[0]``               199
``ous_sm``       ``u_tl.tl_sf[3]``                     ``sm_close_s1``                           609
``ous_pck``      input ``axis_tready``                 ``u_fifo.pck_bypass_side_q[17]``          1348
================ ===================================== ========================================= ==========

The worst path of the timing detector is the final add of its tap
products in the loop filter. In the front end it is the gain multiply, which starts from the
Booth digits of the gain that are registered beside the gain accumulator.
The interpolator bank is limited by the sum of the three Farrow products,
because its last stage reduces ``683 T``, the rounding half and ``x`` in
carry-save form before a single carry-select add.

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
used 9 cycles after it (``make test-top`` measures both).

Margins from one build to the next
----------------------------------

A rebuild after an edit elsewhere in the design can move these slacks by
about 100 ps, because synthesis recovers area wherever its own estimate
shows spare time. The timing detector and the NCO recurrence have the least
margin, so check them first after a change.
