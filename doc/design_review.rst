Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. A second review of the plan followed. Each row gives a failing case that
was shown against the plan, its severity, the change made or the reason for none, and the test or run
that covers it in this repository. "Not yet covered" means that no test exists for the row, and
such rows also appear in the known-issues list of the README.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The carrier-phase unit checked pilots against the plain pilot sequence while only frame sync
       knew swap, conjugation and quadrant. A quadrant error of pi/2 was corrected twice, and on a
       swapped or conjugated link the pilot check was random.
     - serious
     - Frame sync publishes swap, conjugation and quadrant with the grid. The carrier-phase unit
       owns the quadrant and compares pilots mapped through swap and conjugation. Frame sync applies
       swap and conjugation only.
     - ``top_fs_quad_*`` (X and Y quadrants apart), ``cpr_p8`` (quadrant load, swapped and conjugated link), ``top_ambiguity_*`` (all 16 link transforms through the whole receiver)
   * - A2
     - A modulation switch could not be tied to a frame because frames carried no number and the
       receiver's count restarted at relock.
     - serious
     - Pilots carry the 16-bit transmitter frame number with a CRC-8. Commits name transmitter frame
       numbers and survive relock.
     - ``ctl_p8`` (commits held across grid loss and re-sent), ``top_fs_pilot_flip`` (frame-number read and check), ``top_mod_switch`` (21 switches at scheduled frames), ``top_commit_corners`` (commit overdue across an outage, applied late on relock)
   * - A3
     - Frame numbers taken from the 32-bit symbol index wrap after 2^20 frames while the status count
       does not, so a commit could hang or apply early.
     - serious
     - Frame numbers are 16-bit serial numbers compared modulo 2^16. A commit may name a frame at most
       2^15 - 1 frames ahead.
     - ``ctl_p8`` (commits 2^15 or more ahead), ``ctl_p64`` (40,000-frame outage across the 16-bit wrap)
   * - A4
     - A soft-reset bit that closed the register port could never be cleared, and the pending commit
       was lost.
     - serious
     - The soft reset clears itself and spares the register file. Pending commits are held in the
       control unit and sent again.
     - ``ctl_p8`` (soft reset in traffic, access in the first cycle after it), ``top_soft_reset`` and ``top_reset_traffic`` (both resets in traffic at the top level)
   * - A5
     - A slip declared on one pilot gives about 2.5 false slips per frame per polarization at the QPSK
       operating point (Es/N0 7.3 dB).
     - serious
     - A slip needs at least three consecutive agreeing pilots. The correction is applied
       retroactively after the point where decisions leave for adaptation.
     - ``cpr_p8``, ``cpr_p64`` (slips confirmed after 3 and 5 pilots and corrected retroactively), ``top_slip`` (quarter turns on and just before a pilot corrected once each, one and two turned pilots in DP-QPSK not corrected, every LLR equal to the model). ``make slips`` (DP-QPSK at 7.3 dB, BER 1.15e-2, P = 8, four runs of 1,200 frames) counted 6 slips in 4,800 frames on both polarizations, 1.25e-3 per frame (6.3e-4 per frame and polarization), below 2.5e-3 per frame at 95% confidence, with every frame in sequence.
   * - A6
     - A dispersion change made in one bank swap leaves strong ISI, can exceed the equalizer span and
       can slip the timing loop. Rollback then restores taps matched to the old bank.
     - serious
     - Setting changes are stepped with a bounded step and a minimum spacing, one swap per step. A
       swap invalidates older snapshots.
     - ``top_cdg_steps`` (bounded steps and spacing, against the model), ``eqa_p8`` (a snapshot taken before a swap is not used for a rollback after it), ``top_cd_change``, ``top_cd_sweep`` and ``top_cd_sweep_down`` (stepped changes under traffic over the full range), ``top_long_cycle_swap`` (a 65-symbol block at the swap)
   * - A7
     - Two commits sharing one pending set switch the demapper early and corrupt about 20,000 symbols
       per polarization.
     - serious
     - One commit may be outstanding. A second gets SLVERR and changes nothing.
     - ``ctl_p8`` and ``top_commit_corners`` (second commit gets SLVERR and changes nothing)
   * - A8
     - Loops tested only at P = 8 span eight times fewer symbols per cycle of delay than at P = 64,
       where the timing loop needs far longer to pull in.
     - serious
     - Loop delays are given in cycles and symbols for each P. Targets 2 and 4 and loop stability
       also run on a P = 64 build.
     - Loop delays are stated per P in the unit documents. ``cpr_p64``, ``ctl_p64`` and ``tr_p64`` run in CI. ``tr_p64`` fails its pull-in limit at P = 64 and is listed. ``make test-p64`` runs the metro and campus builds at P = 64 against the model: the timing, adaptation and carrier-phase loops lock and hold 2^19 symbols at +-200 ppm (``top_p64_loops_*``). The convergence test of the adaptation allows a quarter of the previous period and a limit per modulation. On RTL with a test tighter than the spread of the error power, acquisition at P = 64 took 225,536 to 236,096 symbols in most metro runs and missed the 2^18 of target 4 with two of four DP-QPSK seeds at 7.33 dB (284,288 at most). ``make target4`` has P = 64 groups with eight seeds per point on the metro and campus builds, which pass on the documented RTL (``doc/verification.rst``, Results at P = 64 and for the campus targets). Target 2 at P = 64 has been run on the campus build only, where it misses its limit (listed).
   * - A9
     - A layout piece of one lane does not fit under 40,000 cells, and an FFT has no lane slice.
     - serious
     - Layout pieces are one butterfly filter of one lane, one FFT stage or one group of bin
       multipliers, and the remainder, from one config and SDC.
     - ``make pnr`` routes eleven pieces at P = 8 with no violation, one compensator lane of the
       first radix-2^3 group among them, and both checks of ``make gate`` pass on each routed
       netlist (``doc/implementation.rst``, Layout). The Gram-Schmidt stage, the deskew history
       of the front-end lane and the fourth-power lanes of the frequency estimator are in no
       piece.
   * - A10
     - Bottom-up synthesis with black-box children leaves paths through unregistered child ports
       untimed, and a multiply followed by a wide add fits no 2.083 ns stage.
     - serious
     - A multiply stage holds no wide add. Each parent is timed against timing models of its
       children.
     - Multiply stages hold no wide add by design rule. ``make synth`` times each parent against the timing models of its children (``doc/implementation.rst``), at P = 64 so far for ``sbr_fe``, ``sbr_cdg``, ``sbr_tr`` (before its determinant detector and campus tone), ``sbr_foe``, ``sbr_fs`` (metro), ``sbr_eq`` (metro), ``sbr_dmap`` and ``sbr_ctl``.
   * - A11
     - A fourth-power estimate over 2^13 16QAM symbols has about 64 MHz rms error, and 6% of
       acquisitions start outside the carrier-phase capture range.
     - moderate
     - The coarse step gets 2^16 symbols, within both acquisition limits.
     - ``top_foe_offset_16qam`` and ``top_foe_offset_16qam_m2p5g`` (16QAM coarse estimate over 2^16 symbols, error under 50 MHz)
   * - A12
     - The 4,096-bit RAM rule would have put the elastic buffer and the dispersion banks, which are
       accessed many words a cycle, behind one-word RAMs.
     - moderate
     - The wrapper rule covers arrays accessed one word per port per cycle. The others are register
       arrays.
     - ``tr_p8`` (elastic buffer), ``cdc_p8`` (coefficient banks), both register arrays
   * - A13
     - The output rate ignored the partly filled last beat of each frame.
     - moderate
     - The port rate is 0.969 beats per cycle at P = 64.
     - the LLR sink of every top-level run and ``top_dmap_*`` (last beat of each frame partly filled, slot count and TLAST)
   * - A14
     - An LLR sign invariant over every port field fires on the zero fields of QPSK slots and on
       empty slots.
     - moderate
     - The invariant covers used LLRs in filled slots. Unused fields and empty slots are zero.
     - ``top_dmap_llr_*`` with the bound checker ``sbr_dmap_chk`` (used LLRs only)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A setting needed to regain lock (a longer equalizer after a dispersion increase, a better step
       size, or anything after power-on) could only be committed for a frame, and frames only exist
       after lock, so acquisition looped for ever.
     - serious
     - While there is no frame grid, an immediate commit replaces any pending one, loads every unit
       at once and restarts acquisition.
     - ``ctl_p8`` (immediate commit without a grid accepted, loaded through ``cmt_now``, acquisition restarted, refused with a grid)
   * - B2
     - In 16QAM the QPSK-amplitude training and pilots fit the (3, 1) points after a rotation of
       +-26.6 degrees, so neighbouring phase-search windows pick different branches and unwrap into
       a slip in about half the frames.
     - serious
     - In 16QAM frames training and pilots are sent on the outer corners of the grid, where the
       16QAM search has its minimum at the true phase.
     - Frame format change. ``cpr_p8`` runs 16QAM frames with corner pilots. ``top_mod_switch`` counts no slip over 21 switches between QPSK and 16QAM frames.
   * - B3
     - With differential group delay the two equalizer outputs can converge to different symbol
       delays, and one frame start cannot describe both polarizations.
     - serious
     - Frame sync finds the training on each polarization separately and, for a skew of up to
       7 symbols, asks the adaptation unit to shift the taps of the lagging output, and above
       (NTAPS - 1) / 4 symbols also those of the leading output, before the grid is published.
       Larger skews are reported only.
     - ``top_fs_skew_large`` (large skew reported only), ``eqa_shift_p8`` (shifted tap set and
       snapshot invalidation), ``top_dgd`` (1.23 symbols of DGD locks after one shift), ``top_dgd_3``
       (3 symbols, the largest shift of the 15-tap equalizer). ``top_dgd_0p5`` and ``top_dgd_2p5``,
       where the summed clock tone vanishes, lock through the determinant detector of timing
       recovery.
   * - B4
     - Campus feeds uncompensated dispersion to the clock-tone detector. With a roll-off of 0.2 the
       tone vanishes near 992 ps/nm, inside the required range.
     - serious
     - Campus forms the tone from sample pairs separated by a lag matched to the configured
       dispersion, joined with a second lag half a symbol further to restore the tone size.
       CD_TARGET is live in campus and sets the lag while the timing loop is off.
     - ``tr_campus_p8`` (lock at 0, +-500 and +-1,000 ps/nm, detector sums against the
       specification). ``top_campus_cd_p1000`` and ``top_campus_cd_m1000`` pass with every LLR equal
       to the closed-loop model.
   * - B5
     - A commit whose frame passes during a long outage looks up to 2^15 frames ahead after relock,
       so it waits milliseconds more and no late interrupt is raised.
     - serious
     - While the grid is lost the control unit counts elapsed frames from the core clock, marks an
       overdue commit and applies it late on relock.
     - ``ctl_p8``, ``ctl_p64`` (overdue commit after an outage applied late on relock)

Shared carrier phase
--------------------

Rows C1 to C6 and R1 to R6 cover the carrier-phase unit with one phase search over the summed
metrics of both polarizations and a tracked offset of Y in coarse steps, which replaces one phase
search per polarization. Rows C1 to C6 were worked through by the designers of that unit. Rows R1
to R6 come from a review by a reviewer outside its design, who read only the requirements and the
carrier-phase document.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Frame sync finds a different quadrant on each output. A shared quadrant would turn both
       outputs by the same amount and leave one of them wrong.
     - serious
     - Only the estimate and the unwrap counter are shared. Each polarization keeps its own
       correction counter, which the grid loads with its own quadrant, and its own history entry.
     - ``cpr_p8`` (grid quadrants (0, 2) and (1, 1), swapped and conjugated link), ``top_ambiguity_*``
       (all 16 link transforms through the whole receiver)
   * - C2
     - A quarter turn on one output alone (the equalizer output turns, or a slip on one
       polarization) is invisible to the shared search, because each metric repeats every quarter
       turn, and must not move the other output.
     - serious
     - Pilot runs, slip declaration, the correction counter and the retroactive correction in the
       hold buffer stay per polarization.
     - ``cpr_p8`` (quarter turns on X and then on Y, a half turn on Y), ``top_slip`` (X turned on a
       pilot, Y turned just before one, every LLR equal to the model)
   * - C3
     - A step of the shared unwrap counter turns both outputs at once.
     - minor
     - Each polarization finds the turn from its own pilots and corrects it, so one event counts
       two slips.
     - ``cpr_p8`` (the 4 MHz residual steps the shared counter, no symbol error). A false step of
       the counter at the operating points has not been provoked by a directed test.
   * - C4
     - The two equalizer outputs leave the blind modulus stage with an arbitrary phase difference.
       Summed without correction, the metrics of X and Y disagree and the decision-directed stage
       starts with one output turned by up to pi/4.
     - serious
     - Y is searched K coarse steps (pi/16) further on than X. K moves every 64 windows by the
       rounded mean difference of the coarse winners of the two polarizations, and the
       decision-directed equalizer then turns Y onto the phase in use, so K settles.
     - ``cpr_p8`` (2.3 rad between the polarizations, no symbol error on either after the
       quadrant load), ``top_model_chain_qpsk``, ``top_model_chain_16qam``
   * - C5
     - After a polarization singularity the Y filters are rebuilt from the X taps and the Y output
       takes a new phase difference to X.
     - serious
     - K follows the new difference within 64 windows (2,048 symbols). A resulting quarter turn on Y
       alone is corrected by the pilots of Y as in C2.
     - ``top_sing_shared`` (one source on both inputs during CMA, every LLR equal to the model)
   * - C6
     - A move of K turns the Y phase by pi/16 between two windows. Reported to fine frequency
       tracking, it would read as carrier motion.
     - minor
     - Both phase reports carry the shared estimate, which K does not change.
     - ``cpr_p8`` (every report against the model), ``cpr_loop_p8``
   * - R1
     - K is held modulo 8, so a move of K across the 7/0 boundary moves the Y phase by a quarter
       turn less or more than the pi/16 step. With the Y and X outputs about 7.5 coarse steps apart
       after the grid has loaded the quadrants, drift of the difference under CMA or RDE flips K
       between 7 and 0, and each flip turns Y by a quarter turn until a pilot run declares a slip.
       The symbols before the run's first window stay wrong and each flip counts a slip.
     - serious
     - K is held as 5 bits, 32 coarse steps per turn. The search uses its low 3 bits, and the Y
       history entry takes the top two bits of the 5-bit sum c + K as its extra quadrant, so the Y
       phase is the shared estimate plus 2048 K in every case.
     - ``cpr_p8`` (difference drifting from 6.9 to 8.9 coarse steps after the grid, K moving from
       7 to 8, no symbol error, no slip, every output equal to the model). The case counts one
       false slip with K held modulo 8.
   * - R2
     - The shared estimate lies between the X and Y minima, so a mismatch of the difference and K
       leaves each output off by up to half a coarse step, and a move of K moves the shared
       estimate and both reports by about half its change with no carrier motion (pi/32 per step,
       pi/8 when K is learnt again after a singularity).
     - moderate
     - Not fixed. The proposed fix needs K in fine steps (256 per turn), a Y fine stage that also
       evaluates the coarse window after cy so that Y can be searched at n plus a fine remainder
       (eight more fine test phases per engine), a residual from the fine winners of each
       polarization alone, and a flag that drops the report of the first window searched with a
       new K, in the document, the reference model, the float receiver and the RTL. The area and
       timing of the extra fine phases have not been estimated.
     - ``top_phase_move_16qam`` and ``top_phase_ramp_16qam`` (DP-16QAM at 13.9 dB with the Y phase
       moving against X) give 0.772 dB and 0.176 dB of penalty against 0.05 dB and are listed as
       known failures. No slip occurs, and the reports step by about 0.09 rad at each move of K.
   * - R3
     - Under the shared estimate a wrong step of the unwrap counter turns both outputs in the same
       window, so both pilot runs declare in the same cycle. The document does not say whether
       the slip count then rises by one or by two.
     - moderate
     - The unit document states a count of two, saturating at 65,535, and one event cycle. The
       RTL and the reference model already counted two.
     - ``cpr_p8`` (both outputs turned in the same window, two slips and one event cycle). The
       saturation of the count is not tested.
   * - R4
     - The reset list of the unit does not name K, its accumulator and the count of windows, so
       the state after a reset of the unit in mid-traffic is not specified.
     - moderate
     - The unit document lists the state after reset in a table: K, A and the window count are 0,
       as the RTL and the reference model already did.
     - ``cpr_p8`` (reset in mid-traffic with K and the window count non-zero, offset state read as
       zero after it, every output equal to the model, no symbol error after the grid is loaded
       again)
   * - R5
     - The statement that a slip run of N = 7 is corrected within the hold buffer assumes no
       valid gaps. With one invalid cycle in four at P = 8 a run spans about 37 cycles against
       35, and the first beat of the slip window leaves the buffer uncorrected.
     - moderate
     - The unit document states the coverage as H - 1 cycles from the first beat of window s to the
       beat of the deciding pilot and gives the largest number of invalid cycles for each N and P
       (10 for N = 7 at P = 8, 3 at P = 64).
     - ``cpr_p8`` (N = 7 with the deciding beat H - 1 cycles after the first beat of the window, no
       symbol error, and H cycles after it, exactly the turned symbols of that beat left)
   * - R6
     - A swap or conjugation of the link in mid-traffic changes the X and Y difference at once,
       so K is learnt again and the faults of R1 and R2 follow.
     - serious
     - The fix of R1 keeps a move of K after the grid free of quarter turns. The error of R2 while
       K is learnt again is not fixed.
     - ``cpr_p8`` (a swap and then a conjugation of the link in mid-traffic, K learnt again,
       the grid loaded again and the difference then drifting across the 7/0 boundary, no symbol
       error, no slip). Each case counts one false slip with K held modulo 8.

Campus dispersion start and rebuild
-----------------------------------

Rows E1 to E9 cover the start set of the campus adaptation, which holds the inverse dispersion of
CD_TARGET, and the rebuild of the Y filters after a singularity, which keeps the dispersion. A
reviewer outside their design, who read only the requirements, the specification and the proposal,
worked the cases below through the proposal, and the fixes were made to it before its RTL was
written. The figures of rows E1 and E9 come from the reviewer's own float64 calculation over the
signal band.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A singularity at CD_TARGET = +-1,000 ps/nm. The proposed kernel kept only 16 distances, so
       the kernel for twice the setting lost 14% of its energy and the rebuilt Y output carried
       -14.6 dB of ISI, about the noise power at the DP-16QAM operating point.
     - serious
     - The kernel holds 31 distances and the rebuild sums over every source tap. The rebuilt Y
       output then carries -29.9 dB of ISI at 1,000 ps/nm.
     - ``eqa_campus_p8`` (every tap load against the model), ``top_campus_cd_dgd_*``,
       ``top_campus_cd_dgd_m1000_s27_long``
   * - E2
     - A code -8 request acknowledged in its shift cycle while the rebuilt set loads 128 cycles
       later. Frame sync then searches beats filtered with the old Y taps and can raise a second
       -8, and the acknowledge index does not name the first beat filtered with the new set.
     - moderate
     - In campus the acknowledge of a -8 request comes in the write cycle of the rebuild, and the
       index names the first beat filtered with the rebuilt set.
     - ``eqa_campus_p8`` (code -8 requests), ``top_campus_cd_dgd_*``
   * - E3
     - A rollback in the cycle before a singularity event loads its set in the event cycle, which
       the proposed rule of no load in the window forbade.
     - moderate
     - Loads are forbidden in cycles ``e + 1`` to ``e + LR`` only, and the rebuild starts from the
       restored X taps.
     - ``eqa_campus_p8`` (a rebuild from restored taps)
   * - E4
     - A divergent period that ends in the event cycle could roll back after the rebuild started,
       so the write at the end of the window would pair a restored X with a Y built from the
       divergent X.
     - moderate
     - A period that ends in any window cycle, the event cycle included, is not judged.
     - ``eqa_campus_p8``
   * - E5
     - ``seq_eqa_init`` during a window (a restart from FS to CMA) left open whether the window and
       its flush continue.
     - moderate
     - ``seq_eqa_init`` ends the window. The start set is loaded as after any initialization, and
       the event and count stand.
     - ``eqa_campus_p8`` (18 windows ended by ``seq_eqa_init``)
   * - E6
     - A reset or a change to HOLD in a window was not specified.
     - minor
     - Reset ends the window with no write and no load. The window runs to its end in every mode.
     - ``eqa_campus_p8``
   * - E7
     - A tap shift request raised on the old Y output is held through the window and then shifts
       or rebuilds the new Y filters.
     - minor
     - A request high in the write cycle of a window that a detected singularity started is
       taken as one with ``d = 0``.
     - ``eqa_campus_p8`` (12 held requests taken as ``d = 0``)
   * - E8
     - The model self-check of the start set compared it with the ideal inverse dispersion, which
       the truncation to 31 taps misses by up to -33.8 dB.
     - minor
     - The check compares the start set with the unrounded 31-tap values.
     - ``dv/model/run_model_tests.sh``
   * - E9
     - In metro the conjugate rebuild is exact for polarization rotation and differential group
       delay but doubles any dispersion the X taps hold, for example between the steps of a
       stepped load (Y ISI -20.9 dB at 25 ps/nm of residual, -14.4 dB at 50 and -8.4 dB at 100).
     - moderate
     - Not changed. After a completed load the residual is the error of the compensator
       coefficients, and STEP_MAX (50 ps/nm) bounds it between steps. In TRACK the low-SNR health
       condition of the control unit restarts acquisition when it is enabled.
     - Not covered. No test makes a singularity during a stepped load.

Output separation, input level and sign correlation
---------------------------------------------------

The adaptation later gained a separation verdict that gates the convergence flag, a kick of the
taps off an even mixture of the outputs, a step shift from the input level and a metro rebuild
mirrored about the X peak, and the front-end correlation became a product of two signs. A
reviewer outside the change, who read only the requirements and the specification, worked the
cases below through it. Rows S1 and S5 to S8 are fixed, S2 to S4 are not. The verdict
figures of rows S1 and S5 come from the reviewer's own calculation in Python (2,000 windows of 256
symbols per point, outputs at 512 per unit with the shifts of the verdict), and the other figures
follow from the formulas of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At ``P`` = 64 CMA has put both outputs on one source at zero lag (the polarization
       singularity of the corner cases, for example Y = jX). The pair reads deep in every window
       (``K / T`` about -1.0 for DP-QPSK at 25 dB, -0.71 at 7.3 dB and -0.63 for DP-16QAM at
       13.9 dB) and never separated. The first plateau, 540 to 640 cycles after CMA starts, kicks
       before the 1,024-beat singularity window ends (about 1,030 cycles), and the kick restarts
       that window. A kick only mixes two outputs that carry one source, so the pair stays
       singular, and the next plateau, four or more 128-cycle periods later, again comes first
       whenever CMA restores the halved power within about four periods. The even kick also leaves
       the two outputs in quadrature (Y = +-jX), so the odd kick that follows cancels the source on
       one output up to the rounding of its taps. The rebuild that the specification gives for
       this case is pre-empted, and the outcome is left to CMA on a near-empty output. At ``P`` = 8
       the window ends long before the first plateau.
     - serious
     - Fixed. Both deep flags need ``2 (c_re^2 + c_im^2) <= T`` as well. In the reviewer's
       calculation that bound failed in every window of a singular pair and in none of an even
       mixture (DP-QPSK at 7.3 dB, DP-16QAM at 13.9 and 27 dB).
     - ``top_p64_sing_shared_s1`` and ``_s2`` of group p64, on the metro and campus builds at
       ``P`` = 64, put one source on both inputs from the entry to CMA and require the first
       ``eqa_evt_sing`` within 2,000 cycles of it. All four runs pass with the singularity 1,048
       cycles after the entry (``doc/verification.rst``, Adaptation at P = 64).
   * - S2
     - Metro. The peak ``c`` of cycle ``k`` comes from the X taps of cycle ``k - 3``, and the X
       accumulators can be rewritten in between. A singular verdict formed in the shift cycle
       ``a`` of a request with ``d`` = -3 survives (only a flush in ``E`` to ``E + 6`` discards
       it), and the event in cycle ``a + 1`` mirrors the shifted X taps, whose peak moved from tap
       7 to tap 1, about ``c`` = 7 of cycle ``a - 2``. The rebuilt Y peak lands on tap 13,
       12 half-symbol positions or 6 symbols behind X, and frame sync can request 3 at most. A
       rollback or kick in cycle ``E + 7``, and a rollback, kick or ``seq_eqa_init`` in cycle
       ``a - 2`` or ``a - 1`` before a code -8, pair the X taps with a peak from before their write
       in the same way.
     - moderate
     - Not fixed. A write of the X accumulators by a shift, rollback, kick or initialization in
       cycle ``E + 7`` could discard the verdict (the window restarts there anyway), and a code -8
       request could wait until the third cycle after such a write.
     - Not covered. A unit test that forms a singular verdict in the shift cycle of a ``d`` = -3
       request and checks that the rebuilt Y peak lies on the X peak would cover it.
   * - S3
     - Campus still reverses the X taps about tap 15 (the sources take ``h[30 - u]``), which puts
       the rebuilt Y output ``c - 15`` symbols from X for an X centre ``c``, the fault that made
       metro mirror about its peak. After frame sync moved the X filters by ``d`` = -4 (8 taps,
       centre now on tap 7), a later singularity centres the rebuilt Y filters on tap 23, 8 symbols
       behind X, beyond the 7 symbols that frame sync can request. The outputs stay apart until a
       restart from CMA loads the start set.
     - moderate
     - Not fixed. The campus sources could be reversed about the X peak as in metro.
     - Not covered. A campus case that shifts X by 4 or more symbols and then forces a singularity
       would cover it.
   * - S4
     - A tap shift request that frame sync formed on the outputs before a kick waits through the
       kick cycle and is taken in cycle ``q + 2``. Each kicked output is half the sum or difference
       of the two old ones, so in FS with the blind flag set (CMA) a held request with ``d`` = 2
       moves the kicked Y filters by 4 taps and aligns nothing. A request held through a rebuild
       window is taken as ``d = 0`` (row E7), and a kick has no such rule.
     - minor
     - Not fixed. A request that is high in the kick cycle could be taken as ``d = 0``.
     - Not covered. A unit test that holds ``fs_align_req`` across a kick would cover it.
   * - S5
     - The deep and separated limits were worked out for noise-free outputs. Noise raises ``T``
       and leaves ``K``, so at the DP-QPSK operating point (7.3 dB) an even mixture gives
       ``K / T`` of about -0.36 against the deep (QPSK) limit of -0.375. Deep (QPSK) was set in 33%
       of the windows of an even mixture and in 4% at 10 degrees from it, not within about 15
       degrees as stated. The kick then waits for a favourable window, about three windows on
       average (768 cycles at ``P`` = 64). DP-16QAM at 13.9 dB gives 97% and 83%.
     - minor
     - Fixed. One deep flag serves both modulations, ``K + (T >> 2) < 0`` with the bound of row
       S1. In the reviewer's calculation it is met in every window of an even DP-QPSK mixture at
       7.3 dB and in no window of separated outputs.
     - The closed loop of the models on metro at ``P`` = 64 (``bash dv/model/run_closed_loop.sh
       rotation 1 8``). DP-QPSK at 7.3 dB with a static rotation of pi/4 or 2.333 rad kicks once
       and gives its first frame within 2^18 symbols in all 16 runs (latest 226,112 symbols), and
       no run without rotation kicks. ``eqa_p8`` kicks a noise-free even mixture. On the metro
       harness at ``P`` = 64 the eight runs of ``top_p64_acq_qpsk7p3_t<t>_s<n>`` (group
       ``target4_p64``) give their first frame after 199,040 to 226,496 symbols and MON_FOE within
       22.6 MHz at the entry to CPR.
   * - S6
     - The level thresholds are said to be ``2^14`` times ``sqrt(2)`` and ``2 sqrt(2)`` rounded
       up, which gives 23,171 and 46,341, while the table starts ``n`` = 1 at 23,170. ``M`` =
       23,170 gives ``n`` = 0 by the rule and 1 by the table (the reference model and the RTL use
       23,170).
     - minor
     - Fixed. The thresholds are rounded to the nearest integer, as the table gives them.
     - ``eqa_p8`` and ``eqa_p16`` hold ``M`` at 23,170 and 23,169 (and at 11,585 and 11,584, the
       threshold of ``n`` = 0) for one window each and compare ``n`` of the RTL with the reference
       model and with the table (``bash dv/scripts/run_unit.sh eqa_p8``). The model self-check
       ``eqa_input_level`` holds ``M`` at the same values and at 46,339 and 46,341.
   * - S7
     - The Gram-Schmidt correlation is said to settle at the sine of the I/Q phase error whatever
       the gain error. The sign product has zero mean where ``q1`` is uncorrelated with ``I``,
       which for ``Q = a (sin(phi) I0 + cos(phi) Q0)`` is ``c = a sin(phi)``. A Q gain of 1.2 and a
       phase error of 5 degrees give 0.105, not 0.087. That value is the right one for the
       orthogonalization, so only the statement is wrong, but a check written from it fails.
     - minor
     - Fixed. The front-end specification gives ``c = a sin(phi)`` with ``a`` the ratio of the Q
       to the I amplitude.
     - Not covered. ``top_fe_iq_dc`` checks the orthogonality of the output with Q gains of 0.75
       and 1.25, which the statement does not change, and no test reads ``c``.
   * - S8
     - The level shift is said to keep the loop gain within a factor of about 1.41 of the nominal
       value, but ``n`` is never negative, so at 24 codes, the low end of the stated input range,
       the gain is 0.56 of nominal. The taps then lag a 50 krad/s rotation 1.78 times as far, and
       the lag costs 3.2 times the stated share of the minimum error power: 5.1% for DP-QPSK at
       the tracking step of 10 (about 0.2 dB instead of 0.07 dB), 6.3% for campus DP-16QAM at 9
       and 1.6% for metro DP-16QAM at 8. Just above 38.1 codes, where ``n`` = 1 starts, the lag
       costs twice the nominal share.
     - minor
     - Fixed. ``n`` is -1 below ``M`` = 11,585 (26.9 codes), so the factor holds from about 19 to
       76 codes, and the update shift ``s + n`` stays within 0 .. 15. A window with a beat of
       eight zero samples leaves ``n`` unchanged, because the window that is only partly filled
       when the signal arrives could otherwise give ``n`` = -1 at any level. At 24 codes target 2
       gives 0.302 dB against the float receiver's AWGN result at the same level, and 0.401 dB
       before the change (limit 0.5 dB).
     - ``make target2`` runs target 2 at 24 codes as well (``python3 dv/float/targets.py
       target2 --level 24 --offsets 0,0.25,0.5``). ``eqa_p8`` and ``eqa_p16`` check ``n`` = -1,
       the shift floor of 0 and a window with a zero beat against the model, and
       ``top_eqa_level24`` compares the adaptation unit with its model at 24 codes. The 37
       ``top_acq_level*`` runs of ``make target4`` pass. ``bash dv/model/run_closed_loop.sh level
       1 16`` acquires in 287 of 288 runs, and the other run (DP-QPSK at 48 codes, seed 1) fails
       in the same way with the model before the change.
