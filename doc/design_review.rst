Design review record
====================

The plan was reviewed twice before the RTL was written, each time by
readers who had only the requirements and the plan and worked concrete cases
through it. The tables keep each failing case, its severity, what the design
does about it and the test or run that covers it. Top-level tests are named
as ``make test-top`` and ``make test-top-2r`` run them (dv/tb), unit tests
as ``make test-itp``, ``make test-pck`` and ``make test-acq`` run them.

First review
------------

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
DR-1  A zone switch from OSR 3.33 to 1.25  high     The NCO is the only writer of the     top-level ``osr_switch``
      ran the first beats of the new                step and loads the zone step on its   (sync index and baud count
      sector on the old step, so the                own start beat. Loop results carry    from baud 0); ous_2r
      baud count and sync index were                an epoch and older ones are dropped.  ``zone_switch_2r`` (steps
      wrong.                                                                              and reader offsets back to
                                                                                          back); itp unit ``epoch``
DR-2  Acquisition at OSR 1.25 reached the  high     Feed-forward acquisition ahead of     top-level ``acq_latency``
      stream near baud 170, and the                 the 20-beat look-ahead delay, with    on both tops (hand-off by baud 120 at OSR
      projection baud was unknown.                  the hand-off at a fixed NCO baud.     1.25, 2.0 and 3.33) and
                                                                                          ``acq_fields``; ous_2r
                                                                                          ``acq_2r`` (the same with
                                                                                          reader offsets); acq unit
                                                                                          ``random`` and ``sweep``
DR-3  Detector sums of beats made before   high     Epoch tag on every beat; the slicer   top-level ``acq_jump`` (jumps
      a zero-phase jump kicked the loop             discards pairs that straddle an       of -0.45 T and +0.45 T with a
      after the jump.                               epoch and the NCO drops older         hot loop) and ``acq_half``
                                                    results.                              (a jump of exactly T/2); itp
                                                                                          unit ``epoch``; model
                                                                                          self-test
DR-4  Hold between window end and          high     Hold wins, the hand-off is deferred   top-level ``acq_hold`` on both tops (hold
      hand-off either broke the coast               and the jump re-projected; past the   on the beat that would hand
      invariant or lost the estimate.               deadline acquisition fails.           off, hold after an early
                                                                                          window, hold past the
                                                                                          deadline), step checker;
                                                                                          ous_2r ``acq_asperity_2r``
                                                                                          (hold from the beat after
                                                                                          the window) and
                                                                                          ``acq_fail_2r`` (hold past
                                                                                          the deadline, fails, see the
                                                                                          known issues); acq unit
                                                                                          ``hold``; itp unit
                                                                                          ``hold_track``
DR-5  A sector ending with the sync        medium   The sector end reaches the packer     top-level ``sync_end``,
      window open was closed as good                after the fixed sync latency; the     ``acq_short`` (sector end
      before the miss was known.                    verdict rides on the end beat.        before hand-off) and
                                                                                          ``acq_none`` (no preamble);
                                                                                          acq unit ``short``
DR-6  A 300-cycle stall across sectors     high     Pending-close counter of 255 with     top-level ``long_stall`` and
      and one-cycle read gates let later            CLOSE_LOST; every beat due while a    ``close_lost``; pck unit tests
      sectors overtake an earlier close.            close is pending is dropped and its   (stall across one-cycle
                                                    sector marked bad.                    sectors, saturation)
DR-7  A zone select change at the gate     high     Two banks per zone with a commit,     top-level ``conflicts``
      rise, or a rewrite in progress,               a stale flag, and a zone-error
      ran a sector on wrong or torn                 sector for a rise while stale or
      parameters.                                   copying.
DR-8  The frequency estimate at 16 dB      high     Longest window, 16-baud blocks, a     acq unit ``sweep`` (noisy
      over 48 bauds was worse than no               programmable lag, and gear 0 keeps    preambles at every OSR and
      estimate.                                     integrating. The target stands and    PW50, spread printed); the
                                                    the measured figure is reported.      target itself by ``targets``
DR-9  A loop delay of 12 cycles limited    high     Select-and-add detector, the          top-level ``loop_latency``
      gear-0 gain and left 3 to 4% T of             adjustment added inside the NCO       measures NCO to NCO 9 cycles
      timing error.                                 recurrence, two-stage Farrow: 9       and interpolator output to
                                                    cycles NCO to NCO.                    NCO 5 cycles
DR-10 A jump of +1.6 samples at S = 3.33   medium   Loop adjustments saturate at 1/8      top-level ``phase_clamp``
      left a beat with one instant, so              sample, and a hand-off that would     and ``nco_handoff``; itp
      the joint equalizer of ous_2r, with           leave the next beat one instant       unit ``adj_rule`` and
      one beat of look-ahead, lacked                starts it a step earlier (the NCO     ``handoff``; ous_2r
      z[k+2] for the last baud of the               placement rule below). Every active   ``lookahead`` (joint taps at
      previous beat.                                beat has two instants, so one beat    m = -2 and +2) and
                                                    of look-ahead is enough.              ``phase_clamp`` on ous_2r
===== ==================================== ======== ===================================== ==============================

Second review
-------------

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
R2-1  A weak but healthy sector raised     high     The dropout detector measures the     top-level ``weak_sector`` (a
      the dropout flag on the same mean             magnitude before the gain, so a weak  strong then a third-amplitude
      magnitude that the gain loop used,            signal is never held against the      sector, no hold, gain
      so hold froze the gain that would             loop that would level it.             levelled); model self-test
      have levelled it.
R2-2  Hold on the start beat kept the old  high     The start-beat load of the zone step  itp unit ``start_hold``
      step, so acquisition would predict            has priority over hold, and that
      the wrong instants.                           beat is exempt from the coast rule.
R2-3  One asperity in mid-preamble left    high     Blocks are numbered through a gap,    top-level ``acq_gap`` (B = 16,
      no block pair L apart, and the                valid blocks L apart pair up, the     W = 96, L = 3, hold over block
      phase was projected from the wrong            window extends until enough pairs     3) and ``acq_asperity`` on both tops;
      centre.                                       exist, and the phase is projected     ous_2r ``acq_asperity_2r``
                                                    from the mean accepted position.      (asperity on one reader); acq
                                                                                          unit ``hold``
R2-4  A sector ending before the sync      medium   Any sector with sync enabled that     top-level ``sync_end``
      window opened was delivered as                ends without an accepted mark is a    (sector ends before the
      good.                                         sync miss and bad.                    window opens)
===== ==================================== ======== ===================================== ==============================

NCO placement rule
------------------

These cases led to the NCO rule that places every adjustment within its
beat, which replaced the clamp and carry of DR-10.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
N-1   A negative jump or adjustment that   high     Adjustments saturate to 1/8 sample    top-level ``nco_steps``,
      would put an instant before its               and are placed whole. One that        ``phase_clamp``,
      beat's start waited in the carry,             reaches before the next beat gives    ``nco_handoff``; model
      for hundreds of bauds at a step               its own beat one more instant.        self-test; ``make
      close to 8/n. A clean sector at                                                     targets-selftest`` (0.031 T at
      OSR 2.00 was 0.46 T off at baud                                                     baud 120 on that sector)
      120.
N-2   At a step of exactly 8/7 a beat      high     ``OUS_STEP_MIN`` is 65/56 sample, so  top-level ``nco_steps`` (8/7
      can already hold seven instants,              an extra instant never shares a lane  clamped with STEP_SAT, and
      so an instant moved earlier would             and a beat never holds eight. A zone  the minimum); model self-test
      be an eighth.                                 step of 8/7 is clamped and raises
                                                    STEP_SAT.
N-3   A hand-off jump can move the next    high     The moved instant is one more instant top-level ``nco_handoff``
      instant before the next beat where            of the hand-off beat where a lane is  (every row of the hand-off
      no lane is free for it, or so late            free, otherwise that preamble baud is rule, jumps from -T/2 to
      that the next beat would hold one             skipped (m = +1). A late one starts   +T/2) and ``acq_half``; model
      instant, so the baud index would              the next beat a step earlier (m =     self-test
      lose count of the written grid.               -1). The baud index adds n + m, and
                                                    ACQ_STEP reports m.
N-4   Nothing but the legal range bounds   medium   A per-zone limit around the step at   top-level ``nco_freq_limit``
      the loop's step, so a run of wrong            the start of tracking, held through   (both ways, gear shift, hold,
      decisions can pull it far from the            gear shifts, coast and a change of    zone switch, FREQ_LIM at its
      acquired frequency.                           ``zone_sel``, with the FREQ_LIM       exact cycle); model self-test
                                                    status bit.
===== ==================================== ======== ===================================== ==============================

Review of the NCO placement rule
--------------------------------

The rule above was reviewed before its RTL was written by a reader who had
only the requirements and the changed specification. The first version of
the hand-off took the jump modulo ``S_a`` in every case.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
NR-1  At S_z = S_a = 2.0 with P = 0.3 and  high     Four hand-off rows. The moved         top-level ``nco_handoff``
      a jump of -0.5 sample, V = -0.2 and           instant becomes one more instant of   (each row, jumps from -T/2 to
      the modulo skipped a baud that a              the hand-off beat where a lane is     +T/2, the index and sample of
      free lane could have taken. With              free, a repeat (m = -1) happens only  every baud against the model,
      S_a 0.25 % below S_z, Q close to              when the next beat would otherwise    m in ACQ_STEP); itp unit
      S_z and no jump, V >= S_a and the             hold one instant, and ACQ_STEP        ``handoff``
      modulo repeated a baud 0.005                  [30:29] reports ``m``.
      sample apart. One sector in four
      would have skipped or repeated a
      baud, and software could not tell.
NR-2  After a skipped or repeated baud,    medium   Baud ``k`` of the slicer, detector,   top-level ``nco_handoff`` on
      "baud k" of the slicer, detector              joint equalizer and LMS is the k-th   both tops (the joint stream
      and joint equalizer could mean the            delivered sample. The baud index      and stream beats against the
      written grid or the delivered                 counts the written grid. The sync     model); ``acq_2r``
      samples, and the sync window's                window closes after the beat whose
      close could fall a beat apart.                first index plus its count reaches
                                                    its end.
NR-3  The acquisition text still named     low      The jump is aimed at ``k'`` and the   top-level ``acq_latency``
      ``k' = k(t + 1)`` as the first baud           first baud served is ``k' + m``. At   (hand-off by baud 120 at OSR
      served, and at OSR 1.25 a skip puts           OSR 1.25 that is baud 120 at most,    1.25, 2.0 and 3.33)
      the first baud served at 120 with             which the text now states.
      no margin.
===== ==================================== ======== ===================================== ==============================

Findings during the build
-------------------------

========================================= ======================================== =====================
case                                      fix                                      covered by
========================================= ======================================== =====================
Loop results of the last tracking beats   A, dS and the carry act only on active   model self-test (start
were applied to the idle beats after a    beats, so every active beat, the start   beats of 2 to 7
sector and pushed the next start beat to  beat included, has two to seven          instants)
a single instant.                         instants.
The step register left reset at 0 and     The step resets to 2.0 and the zone      model self-test, itp
was clamped on the first idle beat.       step is clamped on its load.             unit ``step_sat``
A beat dropped behind a pending close     Any drop sets the sector dropping, so    pck proof ``order``
left the rest of its sector to be         the rest of it is dropped and it closes  (no hole), checker
written, so the sector had a hole in the  bad. Only a full FIFO sets OVERFLOW.     ``a_drop_rest``, pck
middle.                                                                            unit ``hole``,
                                                                                   top-level
                                                                                   ``close_hole``
Registers set by internal events had no   The interface specification gives the    top-level
fixed timing at the ports, so the         cycle from which each one reads new,     ``status_timing``;
scoreboard compared them within 4         counted from the rise, the end beat or   every register read
cycles.                                   the write of the TLAST beat.             of every top-level
                                                                                   test is compared
                                                                                   with the value of
                                                                                   its own cycle;
                                                                                   ``acq_timing`` for
                                                                                   the acquisition
                                                                                   registers
With the hand-made readback zones of the  The top-level tests design the taps,     top-level ``osr125``,
top-level tests the Lorentzian sectors    target and loop shifts of each readback  ``osr200``,
rarely found the sync mark.               zone as the target harness does, and     ``osr333`` (at least
                                          place bit 0 on an NCO instant. Each run  two of three marks
                                          prints how many marks it found.          found), ``random``
A run from a random register state began  Every run starts with the reset          top-level
with the reset already low, so the        released, and the falling edge comes     ``random_init``
synchronized reset could start low and    after two clock edges. The control
see no edge, and outputs kept their       outputs are checked every 0.1 ns from
random values until the first clock.      that edge.
Sign-sign LMS was not built.              Built as specified (datapath             top-level ``lms_pw50``
                                          specification, sign-sign LMS), with a    (SNR recovery),
                                          tap snapshot for software.               ``lms_hold`` (checker
                                                                                   ``a_lms_hold_freeze``),
                                                                                   ``lms_off``,
                                                                                   ``lms_zone``,
                                                                                   ``lms_regs``;
                                                                                   ous_2r
                                                                                   ``lms_snap_2r``
                                                                                   and ``lms_hold_2r``;
                                                                                   ``make targets-lms``
On ous_2r an acquisition failure set       The failure's bad flag waits the joint   ous_2r
ACQ_FAIL but left its sector good,        equalizer's 3 cycles more on ous_2r,     ``acq_fail_2r``
because the bad flag reached the packer   so it meets the end beat.
3 cycles before the end beat.
The LMS hold checker froze the taps for   The checker takes the update delay of    ous_2r
the one-reader delay on ous_2r, where an  its variant.                             ``lms_hold_2r``
earlier update may still land.
In the two-reader target set 19 sectors   The harness takes the hand-off at the    ous_2r
were measured as handing off at baud      first baud of the written grid that the  ``acq_deadline_2r``
121. The measurement took the first baud  new timing serves, and picks each        (the zone of sector
of the new epoch, which the moved instant two-reader window so that the nominal    775, m = +1, with its
of a hand-off beat precedes, so those     count of its hand-off beat is below the  old and its new
served baud 120. One sector whose jump    deadline, because a skip serves one      window), ``acq_2r``,
skipped baud 120 (m = +1) served 121 and  baud more.                               ``acq_latency``;
was counted as 120. Its hand-off beat                                              ``make targets-2r-full TGT2_BYPASS=0``
had a nominal count of 120, which met
the deadline.
CI stopped when a tool it uses was        ``.ci/run`` installs each missing tool   every CI run
missing instead of installing it.         from Debian's packages or PyPI, and
                                          fails only when an install fails.
========================================= ======================================== =====================

Soft detector plan
------------------

The detector's plan was read by one reviewer who had only the requirements
and the plan, before its specification was written. The plan holds every
fix below. Top-level tests are named as ``make test-det`` runs them
(dv/det/tb), and unit tests as ``make test-det-eng``, ``make test-det-in``
and ``make test-det-ctl`` run them.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
DD-1  A sector of 4,095 bauds: the radix-4 high     An odd sector is padded with one      top-level ``dd1_odd_sector``;
      backward pass started on an odd               baud whose metrics are 0, and its     engine unit, last windows of
      baud and stored beta where the                LLR is not delivered.                 every length
      forward pass did not look, or the
      engine hung.
DD-2  At full rate with the forward pass   medium   The forward pass starts its warm-up   top-level ``dd2_full_rate``
      started after the backward pass,              during the backward pass's last 16
      the sample buffer half came free              steps, so the half is free 21
      after it was needed, and the input            cycles before it is needed.
      ran at about 84%.
DD-3  Back-to-back sectors of 136 bauds    medium   Sectors share a set when the profile  top-level ``dd3_short_switch``
      each loaded a profile set, and                and its entry are unchanged, windows
      windows dealt by index left the               go to the next engine in turn that
      long windows on engines 0, 2 and 4            can take them, with an order FIFO
      (75%).                                        for the output.
DD-4  A sector started between two of the  medium   Profile entries are double-buffered   top-level
      twenty-odd writes that retrain a              with a commit, as the front end's     ``dd4_commit_midstream``
      profile and was detected with new             zone sets are.
      taps and old means, flagged good.
DD-5  A reset of the detector alone cut    medium   The first output sector after every   top-level ``dd5_reset_cut``
      an output sector, and a consumer              reset closes with the bad flag.
      took the rest and the next sector
      as one good packet.
DD-6  Bauds 0 and 1 of a sector: the       low      Their branch metrics are 0.           top-level ``dd6_first_bauds``
      means hold the target's response
      to bits before the sector, which
      biased the first two decisions.
DD-7  An empty sector had no window, so a  medium   The order FIFO records sector ends    top-level
      window-ordered output unit could              as well as windows.                   ``dd7_empty_sector``
      lose it or let it overtake.
DD-8  A last beat with a hole in TKEEP     low      The output TKEEP comes from the       top-level ``dd8_tkeep_hole``
      gave output lanes with no LLR                 count of bauds decoded.
      behind them.
===== ==================================== ======== ===================================== ==============================

Soft detector specification
---------------------------

The specification was then read by one reviewer who had only the
requirements and the specification pages, working cases cycle by cycle.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
DS-1  One 384-baud sector after an idle    high     Windows are dealt to the engines in   top-level ``latency``
      input. Window 2 went to engine 0,             turn from the engine after the last
      the lowest-numbered engine that               one used, skipping engines that
      could take it, whose forward unit             cannot take a window.
      was busy until about cycle 166, so
      the sector came out about 210 cycles
      after its TLAST beat.
DS-2  The forward start rule gave one      medium   One rule with the LIFO's real         engine unit bench; engine
      cycle, the schedule table another,            timing, from which the schedule       checker's LIFO assertions
      and the first LIFO read could come            table is derived.
      before the last write.
DS-3  The latency, the no-stall bound and  medium   The figures are stated with the       top-level ``latency`` and
      the cost of a profile switch were             pipeline depths they come from.       ``throughput``
      left to be stated later.
DS-4  A first beat accepted before a       medium   The profile is chosen when the first  top-level
      PROF_INVAL of its profile but issued          beat leaves the input unit, and the   ``dd4_commit_midstream``
      after it: the interface page and              table of meeting requests has that
      the control page disagreed on                 case.
      whether the sector was valid.
DS-5  The saturated-LLR count of a sector  low      The last window's count is taken      top-level ``random``
      left out its last window, which is            when the TLAST beat is written.       (SAT_COUNT checked)
      released after the TLAST beat.
===== ==================================== ======== ===================================== ==============================

Changes after release 1.0
-------------------------

The changed specification texts (the stream's TDEST, ACQ_STEP's m, the
two-reader window rule, the target guidance, and the detector's dispatch,
two-window output buffer and order FIFO) were read by one reviewer who had
only the requirements and those texts.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
CR-1  A reset of the front end alone in    medium   The interface specification says      none; a sink reset with the
      mid-sector: a sink that was not               the sink must be reset with the       block is an integration rule
      reset joins the dropped sector's              block, or treat a TDEST change
      beats (TDEST 5) to the next good              inside a packet as a framing
      sector (TDEST 2) as one packet                error.
      without the bad flag.
CR-2  The target guidance said the soft    medium   The guidance says the detector        doc review
      detector uses the TARGET word and             trains its own means, and the g0
      made a margin rule on g0 a must.              rule is a slicer-margin should.
CR-3  ACQ_STEP [30:29] reads 0 without a   low      The register timing table gives 0     doc review
      hand-off, but no timing row says              from t + 27 and the hand-off's m
      when it is cleared.                           from t + 29.
CR-4  Two readers, OSR 1.535, 96-baud      low      The rule says a deferred hand-off     doc review
      window, hold on beats s+19 to s+21:           can serve baud D + 1, and DL = D - 1
      the hand-off on s+22 with b0 = 120            keeps the bound under hold.
      and m = +1 serves baud 121.
CR-5  Runs of one-beat sectors of 5 to 8   low      The page gives the engine limit of    ``rate_sweep`` figures
      bauds cannot go out at one beat a             6 such sectors in 7 or 8 cycles.
      cycle: each engine takes one per 7
      or 8 cycles.
CR-6  The detector page named a no-stall   low      The page states that no bound holds   ``make test-det-known``
      bound "below" that it never gave.             and that the requirement is missed.   (``rate_sweep``)
CR-7  The dispatch example gave 204        low      Corrected to about 210.               doc review
      cycles; the schedule gives 210.
CR-8  The register timing offsets (``w =   low      Not mended; listed in the known       open
      e + 36`` and its neighbours) are              issues.
      those of ``ous_1r``; ``ous_2r`` adds
      the joint equalizer's 3 cycles.
===== ==================================== ======== ===================================== ==============================


Reset sampled on both edges
---------------------------

Reset used to clear every register the moment ``rst_n`` fell, so a port
output such as the detector's ``s_axis_tready`` could fall in mid-cycle and
reach a neighbour's registers at an untimed moment. The changed Reset
sections of both interface specifications, which sample ``rst_n`` on both
edges and change every port output only at a clock edge, were read by one
reviewer who had only the requirements and those sections. In the cases,
edge k is the first to sample ``rst_n`` low and edge j the first to sample
it high again.

===== ==================================== ======== ===================================== ==============================
case  failing case                         severity fix                                   covered by
===== ==================================== ======== ===================================== ==============================
RR-1  An APB access waits in its access    high     Both pages say that the slave needs   top-level ``reset_mid`` (a
      phase when reset is entered, or               no setup phase, so such an access     read waiting on a staging
      reaches it during reset. Neither              waits through the reset and then      copy), detector
      page said whether it completes,               completes on the registers as reset   ``reset_pulse``
      with what data, or hangs the bus.             left them.
RR-2  "An access started in the first      medium   The access with its setup phase in    top-level and detector
      cycle after reset waits" is wrong             that cycle follows the APB rules,     ``reset_mid`` and
      for a detector register read and              with no promise of a wait.            ``reset_pulse``
      for the front end with the gate
      high, where no copy starts.
RR-3  A profile-table or zone-table        low      Both pages say that the RAM takes     none; stated in the
      write that completes at the                   the write, and that a register        specification
      entering edge: the text did not               write there is lost with the reset.
      say whether the RAM keeps it.
RR-4  Output stalled with TVALID high      medium   Both pages name reset as the one      detector ``reset_pulse``
      when the detector enters reset:               exception to the holding rule, and    (cut beats compared),
      TVALID falls without a transfer,              the detector page says a consumer     chained ``det_reset_alone``
      against "a beat holds until it                that is not reset must accept it.
      transfers".
RR-5  Power-up from unknown state, and     medium   The pages say reset takes effect      ``make gate`` and
      ``rst_n`` released before the                 only while ``clk`` runs, that the     ``make gate-reset-rtl``
      clock starts: the text did not say            outputs are unknown until edge        (reset from X)
      that reset then has no effect.                k + 1, and that the synchronizer
                                                    drives every register's
                                                    asynchronous reset.
RR-6  Front end reset alone with the       medium   The detector page says it must be     none; an integration rule
      detector not: the cut sector and              reset whenever the front end is.
      the next join into one good packet.
RR-7  The rule was given twice, as "the    low      Only the edge k and edge j wording    doc review
      second rising edge after the fall"            is kept.
      and with edge k, which differ when
      the fall meets an edge's setup.
RR-8  A read gate high in the first        low      The gate is first sampled at edge     top-level ``reset_pulse``
      cycle after reset: rise in cycle j            j + 2, so a gate high in cycle        (zone-error sector after
      or j + 1.                                     j + 1 counts as a rise there.         every pulse)
RR-9  "Exactly one TLAST beat for every    low      Both rules now except a sector that   doc review
      rise" and "exactly one output                 a reset drops.
      sector for every input sector"
      fail across a reset.
===== ==================================== ======== ===================================== ==============================
