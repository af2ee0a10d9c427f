.. ============================================================================
.. design_review.rst : review findings on the architecture
.. ============================================================================

====================
Design review record
====================

1 Scope
=======

The architecture was reviewed before design work, independently of its writing and from the requirements and the plan
alone. Each finding below was shown with a concrete failing case, and the plan was changed as stated. The plan was
then reviewed a second time, and each later change of the architecture was reviewed in the same way, each in a section
of its own. The covering test or run is named by its make target and case. A finding that no test or run covers says
so.

2 First review
==============

The table below lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At M = 16 in steady state the offset update floors about half of the near-zero terms to -1, so every offset
       walks by half an LSB per window and the output DC drifts to its limit. The gain loop drifts the same way.
     - High
     - Both loops form exact zero-sum integer updates (interface specification, Section 9.5).
     - ``make test``: the top case ``loop_sums`` (24 windows at L = 2^10 in CI, every update vector and the sums of
       offsets and gains checked), and the offset and gain checker assertions in every simulation.
   * - R2
     - At M = 4 with a skip at frame f+1, the plan flagged positions of frame f+1 as early-terminated, while the
       conversions cut short are positions 1 to 3 of frame f. The capture check would have rejected every window.
     - High
     - Early-terminated samples are positions 1 to M-1 of the frame before each skip frame, consecutive skips included
       (Section 3.2).
     - ``make test``: capture unit test (every skip position, consecutive skips) and the top cases ``latency_skips``
       and ``skip_wrap``, where any early-termination error fails the comparison.
   * - R3
     - At M = 4 after five skips the divider's rotation is 1. A reset of the block alone relocks with rotation 0 and
       every later frame is misordered. If lane 0 is silent, capture never locks and nothing is reported.
     - High
     - The divider shares the block's reset as a port contract. Capture decodes the rotation at every skip pattern
       and reports a rotation error. A lock timeout raises a status bit (Sections 4.2, 4.4, 5.1).
     - ``make test``: capture unit test and the top cases ``reset_mid``, ``rotation_error`` and ``lock_timeout``.
   * - R4
     - At M = 4 a word of lane 2 arrives one clock late. A queue-based capture pops it for the next frame and the lane
       lags by a frame for good, with no further error.
     - High
     - Words are assigned to frames by arrival clock. A missing word is replaced by zero and counted, so no lane
       error can shift a lane (Sections 4.1 and 4.3).
     - ``make test``: capture unit test and the top case ``lane_errors``.
   * - R5
     - Snapshot at window 150, freeze at 200 and a residue rise over windows 201 to 204 order a rollback that moves
       the coefficients while frozen.
     - High
     - Freeze and loop disable block commit, snapshot and rollback and hold the supervisor's counts. A host load is
       the only thing that moves a coefficient under freeze (Sections 10.2 and 11).
     - ``make test``: the top case ``loop_freeze`` (snapshot, freeze, residue rise, host load under freeze), and
       ``make formal``: the store proofs ``store_whole`` and ``store_freeze``, that a decision with no apply bit
       changes no coefficient.
   * - R6
     - The snapshot reference was a running minimum, so after a level drop no window beat it, snapshots stopped and a
       later rollback restored stale coefficients.
     - Medium
     - The reference is a slow running average of accepted residues and restarts after a rollback or host load
       (Section 10.2).
     - ``make test``: the top case ``loop_snapshots`` (tone, a 20 dB level drop, back, low-passed noise, a snapshot
       in every phase). A forced growth rolling back to a snapshot of the current phase is covered by
       ``loop_rollback`` on a drifting input, not after a level change.
   * - R7
     - At M = 4, staged skews (+0.10, -0.10, -0.10, -0.10) Ts project to +0.15 Ts, outside the store's range.
     - Medium
     - A load with any projected entry out of range is refused whole and reported (Section 9.6).
     - ``make test``: register unit test and the top case ``host_load_refused``.
   * - R8
     - At M = 16 with six guard bits one unit of shifted e moves tau by four correction LSBs, and the loop settles at
       63.0 dB, below the 64.5 dB target.
     - Medium
     - The skew store has 24 fraction bits, so one unit moves tau by at most 2^-16 Ts (Section 6.1).
     - ``make targets``: mean SNDR after 100 cycles at M = 8 and M = 16 on the transaction model with the
       floating-point model beside it (``targets-model``) and on the RTL for two parts and four tones at L = 2^13
       (``targets-rtl``), every beat compared with the transaction model. The RTL mean at M = 16
       (``targets_rtl_sine_mean_16``) misses the target and is listed among the known issues.
   * - R9
     - One lane of the main path is about 12,000 cells, so M = 16 is about 200,000 and M = 4 already exceeds the
       40,000-cell layout threshold.
     - High
     - The estimate is restated and layout runs at M = 2 whole if under 40,000 cells, otherwise unit by unit.
     - ``make synth`` at M = 2 and M = 16 and ``make unit-cells`` at M = 16. On the release both sizes exceed
       40,000 cells (90,988 and 497,973), so layout runs unit by unit at M = 2 in ``make pnr``, where all twelve
       units of the release route with no negative setup, hold, recovery or removal slack at either corner.
   * - R10
     - The 33-tap first-derivative tree at N = 14 plus its final add is about 52 logic levels, beyond one clock.
     - Medium
     - A tree whose final add exceeds one 32-bit add is split over two stages.
     - ``make synth`` timing on the RTL of release 1.0 at M = 2 and 16 with N = 12 and on the RTL with the third-order
       term at M = 16 with N = 14, with positive setup slack at all three. The latency limit checked in every
       top-level case of ``make test`` covers the extra stage.
   * - R11
     - At M = 2 the first measured frame's fine taps reach 6 frames back and their coarse taps 4 more, so frames
       corrected with the old bank entered a measured output.
     - Low
     - The swap frame lies 16 frames before the next window start, beyond the combined filter span (Section 8.1).
     - ``make test``: the bank-span assertion in the scheduler checker, run in every simulation, and the top cases
       ``host_load`` and ``host_load_refused``, which compare every beat across swaps.
   * - R12
     - The normalized loop gain spans about 0.7 to 1.8, so a skew step of 1 comes close to the stability limit of 2.
     - Medium
     - The smallest legal skew step shift is 1 and its reset value is 1 (Section 12.3).
     - ``make test``: the top cases ``apb_errors`` and ``loop_step_range`` (a write of 0 answered with PSLVERR, and
       convergence on a tone at SKEW_SHIFT 1 and 6).

3 Second review
===============

The table below lists the cases of the second review of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - At M = 16 with intervention on, a tone at fs/8 has the same phase at position 0 of every frame, so a
       derivative correlator fixed to positions 0 and 1 sees a negative or tiny S for a quarter of all phases.
     - High
     - The derivative correlator follows the pair of sub-ADCs 0 and 1 wherever the rotation places it, so whole
       rotation cycles average over all positions (Section 9.2).
     - ``make test``: the top case ``loop_deriv`` (a tone at fs/8 at several phases, intervention on, S positive in
       every window).
   * - B2
     - At M = 16 with L = 2^13 and low-passed noise, the estimator noise at a step of 1/2 keeps the skews wandering
       by about 0.007 Ts rms, worse than no correction.
     - Medium
     - The supervisor raises the effective skew shift by one gear after each run of windows in which the residue
       stops falling, up to SKEW_SHIFT_MAX, and returns to the base shift after reset, rollback or host load
       (Section 10.2).
     - The gear rule was revised (Section 10.2 of the specification) and ``make targets-float`` measures the skew
       spread on low-passed noise at full length, where the run at M = 16 misses its settling target and is listed
       among the known issues. The top case ``loop_noise_spread`` fails at L = 2^10 and is listed among the
       known issues.
   * - B3
     - A divider glitch that skips once without a request leaves the divider one rotation ahead. At the next skip only
       two flags differ from the expected pattern, so a majority check misses it and frames stay misordered.
     - High
     - Capture decodes the rotation from the single unflagged lane and raises the rotation error on a mismatch, and
       also when a skip pattern appears where no skip was scheduled (Section 4.4).
     - ``make test``: capture unit test (spontaneous skip) and the top case ``rotation_error``.
   * - B4
     - With skips every PERIOD frames, a tone at fs/16 + fs/(M^2 PERIOD) keeps an almost constant phase on each
       sub-ADC and looks like a fixed offset, which the offset loop then cancels.
     - Medium
     - The skip period cycles through three values with a per-window phase dither, and an agreement check across
       the rates holds a biased loop (Sections 5.2 and 9.7). See C2.
     - ``make test``: the top case ``loop_stationary``, which fails and is listed among the known issues.

4 Review of the decisions after the main path
=============================================

The table below lists the cases of the review of the gear rule, the periodic-skip countermeasure and the APB timing.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - M = 16, converged on low-passed noise at a high gear. A tone burst lets REF decay, and on the return to noise the
       residue exceeds the growth factor, so the gear drops to zero and the skews wander at the starting step.
     - High
     - A growth window needs its residue vector to point the same way as the last applied one and, with intervention
       on, residues that agree across the rates. A growth window no longer changes the gear, which only a rollback,
       a host load, a STEP change and reset return to zero (Section 10.2).
     - ``make test``: the floating-point check ``loop_burst`` of ``py_float_model`` and the top case ``loop_burst``
       at every configuration, and ``make targets-float`` (the burst check at full length).
   * - C2
     - At M = 16, PERIOD 512 and L = 2^13, a tone at fs/M + 1.5 fs/(M^2 PERIOD) at -20 dBFS passes a two-rate
       agreement check, and the offset loop cancels it.
     - High
     - Three skip periods in turn and a per-window dither of the skip phase (Section 5.2), and the agreement check of
       Section 9.7. The fractional drift of such a tone is the same at all three periods, so the check alone does not
       remove the bias, and the dither makes its phase change from window to window.
     - ``make test``: the top case ``loop_stationary``, which fails and is listed among the known issues, and the
       floating-point check ``loop_stationary_tone`` of ``py_float_model`` (one tone at M = 8). ``make targets-float``
       runs the frequency sweep, whose four sweeps at M = 8 and 16 miss and are listed among the known issues.
   * - C3
     - A tone stationary at one rate makes every window disagree, and held windows used to raise the gear, so a later
       sinusoid converged in thousands of windows.
     - High
     - Windows whose skew update is not applied change neither REF, nor the runs, nor the gear. The effective shift is
       min(SKEW_SHIFT + gear, SKEW_SHIFT_MAX) and a STEP change returns the gear to zero (Sections 9.3 and 10.2).
     - ``make test``: the floating-point check ``loop_stationary`` (C3) of ``py_float_model`` and the sinusoid phase
       of the top case ``loop_stationary``, which fails and is listed among the known issues. At full length in
       ``make targets-float`` the run at M = 16 and k = 1 misses and is listed as well.
   * - C4
     - PHASE at or above half the period gave no skip in the shorter-period windows, LOG2_PERIOD 0 had no half period,
       and a LOG2_PERIOD write could put two windows on the same rate.
     - Medium
     - PHASE is taken modulo the period in use, LOG2_PERIOD is legal from 2, and the agreement history restarts at
       any change of the window settings (Sections 5.2, 8.1 and 12.3).
     - ``make test``: the top case ``loop_rates``, the capture unit case ``rates`` and the scheduler proof
       ``sched_prove``.
   * - C5
     - A read held through reset was captured in reset and completed with PRDATA 0, and an unmapped address completed
       without PSLVERR.
     - Medium
     - PREADY, PRDATA and PSLVERR come from flops. The response is captured in every clock with PSEL high, PREADY
       low and the block out of reset, and PREADY rises in the next clock (Sections 12.1 and 14).
     - ``make test``: the top case ``reset_apb`` and the register unit test (accesses held through reset and set up
       in the first clock after reset).

5 Review of the rise run
========================

A residue that grew gradually through accepted windows never ordered a rollback, so the residue watch of Section 10.2
gained a rise run. The change was then reviewed in the same way. The table below lists the case that led to it and
the cases of its review.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - Reset values, a tone at 0.27 fs, input skews that run away by 1.2 per window. Every window is accepted, REF
       follows at about half the residue, no window is a jump, the residue grows about 100-fold without a rollback,
       and snapshots keep following the growth.
     - High
     - A window with ``RES > REF + (REF >> 1)`` and a positive direction product is a rise window. It takes no
       snapshot, and ``ROLL_RUN << 1`` of them in a row order a rollback (Section 10.2).
     - ``make test``: the top case ``loop_growth_gradual`` at every configuration.
   * - G2
     - Reset values, skews that run away by 1.1 or 1.12 per window. RES settles at 1.4 times REF, so no window is a
       rise window, no rollback is ordered and snapshots follow the growth.
     - Medium
     - None. A lower threshold removed the snapshots of the noise phase of ``loop_snapshots`` at M = 4. The limit of
       ``1 + a/2`` per window is stated in Section 10.2 and listed among the known issues.
     - Not covered by the suite. The growth study of the floating-point model (``dv/model/loop_study.py growth``,
       outside CI) runs growth by 1.1, which at M = 8 and seed 1 was rolled back at windows 7 and 28.
   * - G3
     - Reset values, growth of 1.13 per window. RES/REF climbs slowly, a good run completes at window 14 after the
       growth began, and the rollback at window 33 restores that snapshot.
     - Medium
     - None, for the reason of G2. Up to the first rollback the snapshot stays before the growth. After it, the
       catch-up completed a good run and a snapshot was taken from within the growth, until the snapshot guard
       reviewed in Section 11 removed that case.
     - ``make test``: the top case ``loop_growth_snapshot``, growth by 1.13 per window, which passes at every
       configuration with the snapshot guard.
   * - G4
     - REF of 2 at REF_SHIFT 2 and residues of 4 and 5 with positive direction. The REF update rounds to zero, every
       window is a rise window and a rollback follows at the sixth.
     - Low
     - None at the time. Residues below 2^(REF_SHIFT+1) were not seen through the ports, where the smallest was about
       50 at M = 2. The REF fraction bits of Section 6 later removed the case (Section 10.2).
     - ``make test``: the supervisor unit test with small residues at REF_SHIFT 2 and 15, and the floating-point
       check ``ref_fraction`` of ``py_float_model``.
   * - G5
     - Rise windows count toward the gear run, so the gear can rise during growth and slow the loop.
     - Low
     - None. The rollback that the rise run orders returns the gear to zero.
     - ``make test``: ``loop_growth_gradual``.

6 Review of the hold-still rules
================================

A tone that starves one rate, residues below 2^(REF_SHIFT+1), snapshots taken during slow growth, early-terminated
words at the rail and loads at the edge of the offset and gain ranges led to the per-rate miss count with HOLD_LIMIT,
the REF fraction bits, the climb window, the clip rule for flagged words and the load limit. The change was reviewed
in the same way before the RTL followed it. The table below lists its cases.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - Silence for six windows after reset, then a tone stationary at rate 0. Both other rates are left out, so the
       first rate-0 window is applied with nothing compared.
     - High
     - Kept as the rule, because a loop must not wait on windows that cannot come. The lapse lasts until a window of
       another rate is accepted, and Section 9.7 states it.
     - ``make test``: the supervisor unit test (both other rates left out) and the top case ``loop_starved_rate``.
   * - H2
     - A rate starved mid-run keeps its valid entry from before, which holds the skew loop against a new residue
       for good.
     - High
     - A rate whose miss count reaches HOLD_LIMIT is left out whether its entry is valid or not (Section 9.7).
     - ``make test``: ``loop_starved_rate`` (starvation after convergence) and the supervisor unit test.
   * - H3
     - RES of 100, then 120 in every window with positive direction. The floored REF update stops short of R, every
       window is a climb window and no snapshot is taken again.
     - Medium
     - Step 7 rounds toward R, and a climb needs ``R > REF + (REF >> 3)`` (Section 10.2).
     - ``make test``: the supervisor unit test with steady and small residues.
   * - H4
     - Growth of 1.08 per window is followed until a skew update saturates. SATURATE is set at every decision and
       the loop stands still with no rollback.
     - Medium
     - A saturation run of ROLL_RUN decisions orders a rollback (Sections 10.2 and 11).
     - ``make test``: the supervisor unit test and ``loop_growth_slow``.
   * - H5
     - M = 2, N = 12, U = 6, a sine with a peak of 2016 LSB. Flagged words within 64 codes of a rail count as
       clipped, 58 to 230 per window, and the reset CLIP_MAX of 64 rejects windows of the faster rates.
     - Medium
     - None. A word whose retained bits are at the rail cannot be told from a clipped one. The rejected rates are
       left out after HOLD_LIMIT windows (H1), so the loops keep adapting. Listed among the known issues.
     - ``make test``: ``clip_early_rail`` for the rail count under intervention. The near-rail sine at M = 2 was
       counted in the review only.
   * - H6
     - A flagged word outside the schedule at 0x7FE. The clip rule could be read by the received flag or by the
       schedule.
     - Low
     - The rule names the received flag (Section 4.5).
     - ``make test``: the capture unit test, whose clip marks follow the received flags, and the capture checker
       assertion on the clip mark of every position in every simulation.
   * - H7
     - An offset converged to 300 LSB is read back and loaded again, and the per-entry limit refuses it.
     - Medium
     - The limit applies to the sum of the staged offsets and of the staged gains, not to each entry (Section 9.6).
     - ``make test``: ``store_limits`` and the register unit test.
   * - H8
     - Section 15 said a load under FREEZE is carried out, while Section 9.6 could refuse it.
     - Low
     - The row now refers to Section 9.6.
     - ``make test``: ``loop_freeze`` (host load under freeze).
   * - H9
     - A window that carries out a load or orders a rollback also writes its own history entry. The order was not
       stated.
     - Low
     - The load or rollback invalidates the entries after the window's own write (Section 9.7).
     - ``make test``: the supervisor unit test and ``loop_rollback``.

7 Review of the coarse differentiator
=====================================

The 9-tap coarse differentiator was given as 33% in error at 0.88 pi, a figure that F9 found could not be compared,
and it cost about 5 dB at 0.44 fs with intervention off. It was redesigned with the method of the fine filters to 17
taps of 8 bits against a stated bound. The change was reviewed before it was merged. The table below lists its cases.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - (16, 14), a tone at 0.84 to 0.88 pi on the 98th-percentile part. The coarse stage adds 0.22 to 0.24 of the
       quantization noise while h1 uses up to 0.96 of its own bound, which gives the whole noise budget to the fine
       stage, so the total reaches about 1.15 times the quantization noise.
     - Medium
     - Fixed after the review. One noise budget is split between the coarse residual, h1, h2 and the datapath
       rounding (Section 6.5), with a 23-tap coarse filter and longer fine filters. The combined figure was then at
       most 0.39 of the quantization noise at every built configuration. Taken on the exact response (F6 to F8) and
       with the third-order term of Section 10 at the 14-bit pairs, ``make test`` (``py_filters``) now gives 0.34 to
       0.58 at the built configurations.
     - ``make test``: ``py_filters``.
   * - F2
     - The bound was called the least over the supported configurations, which the specification does not define,
       and the least over the built ones is 0.0914.
     - Low
     - Section 6.4 names the twelve (M, N) pairs and the pair that sets the bound.
     - ``make test``: ``py_filters``.
   * - F3
     - The tap values were only in the generated package, which both the model and the design read.
     - Low
     - Section 6.4 gives the taps.
     - ``make test``: ``py_filters``.
   * - F4
     - The bound rests on the skew paper's Appendix B, which Section 1 did not cite, and the change of the paper's
       9-tap filter was not stated.
     - Low
     - Section 1 cites Appendices A to C and Section 6.4 states the change.
     - Not covered by a test, because the fix is to the text of the specification only.
   * - F5
     - The synthesis figures were taken with the 9-tap filter, and the coarse unit grows by about half.
     - Low
     - The ``make synth`` table and the layout of ``skw_coarse_corr`` are taken again on the release.
     - ``make synth`` at the three configurations and ``make pnr`` of every unit, both on the release with the
       23-tap coarse filter of F1.

8 Review of the shared filter noise budget
==========================================

The filter package was redesigned so that the coarse residual, both fine errors and the datapath rounding share one
quantization-noise budget (23-tap coarse filter, longer fine filters, two-stage adds past 32 bits). The change was
reviewed after it was built, and its check was corrected as stated below. The table below lists the cases.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F6
     - The budget stopped at second order in the skew. On the exact response of both stages, the 98th-percentile
       part reaches 1.75 of the quantization noise at (2, 14) near 0.84 pi, 1.50 at (4, 14) and 1.16 at (8, 14),
       where the second-order check gave 0.33 to 0.41. The missing term is the coarse stage's own second-order error
       (the skew paper, Appendix B) passed through h1 and multiplied by the skew.
     - High
     - The figure is taken from the exact response (Section 6.5). The budget is claimed for the nine pairs that meet
       it, and (2, 14), (4, 14) and (8, 14), which are not built, are named with the reason. A second coarse pass
       would remove the term but changes the pipeline and had not been designed. The third-order term of Section 10
       later added it, and every pair then meets the budget.
     - ``make test``: ``py_filters`` (fails on a built pair over 1, reports the others).
   * - F7
     - The 98th percentile was taken per tone, where the requirement is 98% of parts across the band. (16, 14) rises
       from 0.88 to 0.94 on the exact response.
     - Medium
     - The figure is the 98th percentile over parts of each part's worst tone.
     - ``make test``: ``py_filters``.
   * - F8
     - Tones exactly at pi*k/M fold their two spurs onto the same bins, so the error depends on the tone phase, and
       the budget used a phase average. (4, 14) at 0.75 pi rises from 0.95 to 1.19.
     - Low
     - Every pi*k/M up to 0.88 pi is on the tone grid, taken at its worst phase with the signal-bin part removed.
       With it (16, 14) reaches 0.98 at the check's seed and 0.97 to 1.00 over five other seeds, so that pair met
       the budget by less than the scatter of the draw. With the third-order term of Section 10 it reaches 0.58.
     - ``make test``: ``py_filters``.
   * - F9
     - Section 6.4 gave 33% error for the skew paper's 9-tap coarse filter, whose taps the paper does not list, and
       0.8% for the package filter, which is its band maximum rather than its error at 0.88 pi (0.74%).
     - Low
     - Section 6.4 gives 0.74% at 0.88 pi and says the paper's filter cannot be compared.
     - Not covered by a test, because the fix is to the text of the specification only.

9 Review of the skip schedule and guard decision
================================================

The three-period cycle met the loop targets in the middle of the band and missed them at 0.44 fs, and it let slowly
drifting tones near the interleaving spurs move the coefficients. Its replacement was to be chosen by one decision
table run for today's design and every candidate, before any RTL change. The plan of that table was reviewed first (E1
to E5), the table was run (Section 9.2), and the candidate that held still best was reviewed three times (S1 to S11,
V1 to V12 on its revision, and D1 to D11 on the candidate that took the fixes of that review, Section 9.5).

9.1 Review of the plan
----------------------

The table below lists the findings on the plan of the decision.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - E1
     - M = 16, L = 2^13, PERIOD 512, a -20 dBFS tone at fs/16 + fs/131072. The per-window skip dither turns the bias
       of consecutive windows by little (cosine 0.94, 0.78 at M = 8), about 200 LSB per sub-ADC, and 94% of it
       survives a 30-window average.
     - High
     - No guard may rely on the dither (Section 5.2 now says so). The split of each sum at the middle of every
       segment was studied as a guard (Section 9.2).
     - ``make test``: ``loop_tone_period`` (fails, listed). ``make decision``: row E1 stationary.
   * - E2
     - The same tone drifting 0.05 cycle per window turns its bias by at most about 40 degrees a window and reads
       as converging mismatch, and a tone that starts restarts REF at its own level.
     - High
     - Direction and REF are not used to tell tones from drift.
     - ``make test``: ``loop_tone_creep`` (fails, listed). ``make decision``: rows E2 drift and tone to noise.
   * - E3
     - At M = 2 every zero-sum vector is one spatial sinusoid, and at M = 4 37% of Gaussian mismatch vectors put 90%
       of their energy in one spatial frequency, so spatial structure cannot tell a tone from mismatch there.
     - High
     - The table runs at M = 2, 4, 8 and 16 and L = 2^10, 2^13 and 2^16, with the three AM carriers at M = 2 with
       intervention on and off.
     - ``make decision`` (L = 2^16 for the E1 row only).
   * - E4
     - With a single period alone, the agreement check of Section 9.7 holds every loop for ever, and a -20 dBFS tone
       at fs/16 that starts mid-window puts up to 0.32 A of per-sub-ADC bias into one window.
     - High
     - A change of schedule rewrites Sections 5.2, 8.1, 9.7 and 10.2 and the register fields together, with an
       explicit guard for the offset and gain loops. No change of schedule has been made.
     - ``make test``: ``loop_tone_start`` (fails at (16, 10), (16, 12) and (16, 14), listed). ``make decision``:
       row E4.
   * - E5
     - The per-window rms bias of e at 0.44 fs is largest at a single period (2.2e-4 at M = 16) and smaller at
       PERIOD/2 and PERIOD/4, so the count of skips does not explain the band-edge loss.
     - High
     - The candidates are measured against the absolute criteria rather than against the three-period figures.
     - ``make decision``, ``make targets``.

9.2 Decision table
------------------

``make decision`` was run in the floating-point model on a stated subset of its grid: good sinusoids at M = 8 and 16
(nine tones, parts 1 and 2), noise at M = 8 and 16 (part 1), the AM carriers at every L, every bad input at L = 2^10
with both full C2 sweeps, every bad input but C2 at L = 2^13 with nine C2 tones at M = 16, and E1 alone at L = 2^16.
A bad-input cell is met when offsets and gains stay within 1 LSB, the skews within their converged spread, the probe
spur within 1 dB, and the probe SNDR comes back within 40 windows.

A size and period that a candidate cannot be configured for is not run, and the table marks it not applicable with
the reason. The specification accepts every LOG2_PERIOD from 2 to LOG2_L - clog2(M) and has no taper, so today's
design runs every cell. A taper needs a skip period of at least 64 frames at the shortest period of its cycle, and at
PERIOD itself under the alternating periods of Section 9.5. At L = 2^10 the 8-frame taper at three periods therefore
runs no bad input at M = 16 and 8 and no C2 tone at PERIOD/2 at M = 4, and the revised and parity-floor candidates
run no C2 tone at PERIOD/2 at M = 16, 141 runs in all. The counts in the table below predate this reporting and have
not been taken again.

The table below summarizes the run. The sine figures are after 100 windows at L = 2^13, the spur figure is the
AM-carrier skew spur at L = 2^13 below the uncorrected one, and the last two columns count bad-input cells of 240.

==================================  ===========  ===========  ========  =========  ======  ==============
Candidate                           Mean M8/M16  Low M8/M16   Settling  AM spur    Met     Offset, gain
==================================  ===========  ===========  ========  =========  ======  ==============
Three periods (today)               65.6 / 64.9  63.3 / 59.4  71        63.5 dB    22      144
Single period                       65.3 / 65.1  60.9 / 62.3  99        56.3 dB    20      117
Two periods                         65.7 / 65.3  64.3 / 63.0  87        55.6 dB    21      144
Intervention off                    65.7 / 65.3  64.2 / 62.9  77        8.6 dB     41      148
Taper of 8 frames, three periods    65.3 / 65.1  61.1 / 61.2  89        62.6 dB    16      124
Split guard, three periods          65.3 / 63.8  59.4 / 38.2  93        65.5 dB    90      193
Quality step, three periods         56.8 / 55.6  49.3 / 36.4  85        62.2 dB    58      171
Revised candidate (Section 9.4)     65.7 / 65.3  64.6 / 62.8  28        56.3 dB    127     180
Parity-floor candidate (9.5)        53.6 / 49.1  32.3 / 29.4  83        54.5 dB    63      117
==================================  ===========  ===========  ========  =========  ======  ==============

No candidate meets every row. Every candidate of the first seven misses the 40-cycle settling, all miss the skew-spread
criterion on most tone rows, silence, clipping and noise settling pass for all, and intervention off fails the AM
carriers. The split guard holds still best but held a good 0.44 fs tone at M = 16 from the start (38.2 dB). A single
period with a 32-frame taper and the split guard, probed separately, reached band means of 65.6 and 65.4 dB (one part)
and held offsets and gains within 1 LSB on every bad input probed at M = 2 to 16, with 63.4 dB for the 0.44 fs tone at
M = 16. It was chosen for review, and the review below found five High faults in it.

The review's fixes were then made in the floating-point model and measured on the hardest rows (ideal filters, L =
2^13). Done as proposed they still missed settling (84 to 86 windows at 0.44 fs at M = 8), and per-loop hold counts let
the bias into the loops that did not disagree. A variant with one shared hold count, taper only at piece edges, the
quarter split and windows aligned to the skip schedule (PHASE and the dither then place no skip) reached band means of
65.7 dB at M = 8 and 65.4 dB at M = 16, lowest tones of 64.6 and 63.6 dB, and worst settling of 28 and 25 windows (one
part), with 63.0 to 64.9 dB at 0.44 fs at M = 16 over three parts. It held still at M = 4 to 16 on the stationary,
half-drifting and creeping tones, closed most of the C2 subset at M = 8, and moved the skews by up to 3.1e-3 Ts on C2
tones at M = 16 (6.2e-3 today). It regresses on the tone creeping near fs/2 at M = 2, outside the band (offsets moved
by 15.5 LSB against 0.16 LSB today), and on weak aligned tones in noise (S3). It has been run neither with the package
filters nor in the transaction model. The last row of the table above is this variant on the same subset. It meets
every sine settling within 40 windows and keeps offsets and gains within 1 LSB in 180 of 240 cells, but C2 tones at M =
16 still move the skews by up to 1.0e-2 Ts at L = 2^13 and 8.4e-2 Ts at L = 2^10, the tone stationary at the period
still moves offsets by 7 to 48 LSB at M = 2, and the 17 C2 tones at PERIOD/2 at M = 16 and L = 2^10 count as missed,
where the table now reports them as not applicable. Its review (Section 9.4) found six High faults on inputs that the
table does not hold.

The three-period cycle and its agreement check therefore stay in the RTL and the specification, with the misses listed
among the known issues. A change of schedule is built only after its figures meet the table and a fresh review of the
revised rules finds no fault.

9.3 Review of the candidate
---------------------------

The candidate reviewed was a single skip period, a 32-frame taper of every product and sample at the window edges
and at the middle and ends of every segment, and a split guard that holds all three loops for three windows when the
difference of the two halves of each segment exceeds a sixteenth of the estimate and the estimate exceeds 64 times a
frame-alternating sum. The candidate has not been built, so the last column names only rows of the decision table
in the floating-point model, and otherwise the test that a build would need. The rows of the review's inputs run
when the decision table is started with ``--aligned`` (``dv/model/decision_table.py --aligned``), which
``make decision`` does not pass. The table below lists the findings and what the model revision above did with each.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - The window-edge terms of the taper take weight off the one segment that straddles the window edge, so the
       weights per sub-ADC and position differ and terms locked to a position no longer cancel over the rotation. Clean
       tones exactly at k*fs/(2M) or k*fs/M (M = 8 at 0.4375 and 0.125 fs, M = 16 at 0.40625 and 0.0625 fs, M = 2 at
       0.25 fs) and the three AM carriers at M = 2 are held in every window.
     - High
     - Taper only at piece edges, d = min(i, Q-1-i). The first and last partial segments share a rotation and have
       complementary places. Done in the model. Exact aligned tones then converge from reset at every M (65.3 to 66.2
       dB) and stay within 0.06 LSB from a converged loop at M = 4 to 16, and the AM carriers come 56 dB down. Removing
       the edge terms alone slowed the 0.44 fs tone at M = 8 to 86 windows, which windows aligned to the skip schedule
       bring back to 17 to 28.
     - ``make decision`` with the exact k*fs/M and k*fs/(2M) rows at every M and the AM carriers at M = 2.
   * - S2
     - The frame-alternating sum cancels the ripple that the taper leaves in the half difference, so tones near (not
       on) k*fs/(2M) or k*fs/M are held: within about 0.002 fs of fs/16, 7*fs/16 and fs/8 at M = 8, and 0.44 fs at M =
       8 in 9 to 11 of its first 14 windows (30 of 30 at L = 2^10).
     - High
     - A quarter split in place of the alternating sum (+1 on the first and last quarter of a segment, -1 on the middle
       half), which cancels a linear phase ramp but sees the same ripple and noise as the half difference. Done in the
       model with a factor of 2 (8 at M = 2). Two points stay open: 0.124 fs at M = 8 is held in every window (43.0 dB,
       51.1 dB today), and 0.0332 fs at M = 16 ends at 49.6 dB with no hold (60.6 dB today) for a reason not yet found.
     - Partly. The ``--aligned`` row V5 sweeps +-0.002 fs around every in-band k*fs/(2M) at M = 8 and 16, and the
       sine rows of ``make decision`` give the settling at 0.44 fs. A build would need the sweep of +-0.005 fs at
       M = 2 to 16 and L = 2^10, 2^13 and 2^16.
   * - S3
     - The factor of 64 over the noise floor lets a bias of up to 64 times the per-window noise through. M = 16, white
       noise of 200 LSB rms and a k = 1 tone stationary for the offset sums at 150 LSB: no window held, offsets pulled
       to 145 LSB.
     - High
     - A ramp detector leaves a residual bias of about 1/tan(pi*k/(2M)) times its threshold, which must be stated, or a
       second period kept. Open. With the quarter split no window is held for a tone of 30 LSB or less in 200 LSB rms
       noise, and offsets were pulled by up to 3.9 LSB over 150 windows, about A/13 below -26 dBFS. Today's design
       stays within 0.3 LSB there.
     - The ``--aligned`` rows S3, a k = 1 stationary tone of 30 or 150 LSB in 200 LSB rms noise at M = 8 and 16,
       offsets within 1 LSB.
   * - S4
     - A second tone exactly at fs/(4M) puts its 2-omega term at half a cycle per frame into the alternating sum and
       masks a tone stationary for the correlators at fs/(2M) + fs/(2*M^2*P), so no loop is held in 8 of 8 windows.
     - High
     - The quarter split of S2. Done in the model, all 50 windows held.
     - None, the candidate was not built. A build would need a two-tone stillness case at M = 8 and 16.
   * - S5
     - Noise low-passed to 0.02 to 0.1 fs stalls the loops at M = 2 and 4 (0 to 5 of 24 windows applied), because slow
       in-band fluctuation shows in the half sums and cancels in the alternating sums.
     - High
     - The quarter split of S2. Done in the model at M = 4 (14 to 24 of 24 windows applied), mostly at M = 2 (15 to
       24).
     - The ``--aligned`` rows S5, convergence on noise low-passed to 0.02, 0.05 and 0.1 fs at M = 2 and 4.
   * - S6
     - One loop's disagreement holds all three: a tone at fs/(2M) + fs/(2*M^2*P) with only offsets mismatched leaves
       the offsets at 2 LSB while skew and gain disagree in every window.
     - Medium
     - A hold count per loop. Measured and rejected. Per-loop counts let the bias into the loops that agree (5.8 LSB of
       gain at M = 4 on E1, 0.05 Ts of skew in the S3 case), so one shared count stays and the offset loop waits with
       the others.
     - None, the candidate was not built. A build would need the same case with the offset loop converging.
   * - S7
     - The taper scales S by about 12 to 14, so k rises by 3 or 4 and DEXP_MIN accepts derivative terms 8 to 16 times
       weaker. The weight sum is 0.75 to 0.99 of 16L, so EP moves by up to 1.
     - Medium
     - k - 4 in the DERIVATIVE check and DIAG_DERIV, and the EP tolerance stated. Done in the model. Open in the
       specification.
     - None, the candidate was not built. A build would need reject bounds at DEXP_MIN and PWR_MIN_EXP at P = 64
       and 512 and with intervention off.
   * - S8
     - LOG2_PERIOD = 2 gives a taper length of 0. W(0) is 0 only from a taper of 8 frames (P >= 64), and at P <= 256
       the taper removes a quarter of the weight.
     - Medium
     - LOG2_PERIOD legal from 6, the weight tables listed, the broken-pair exclusion kept. Done in the model (weight
       tables of 8, 16 and 32 frames). Open in the specification.
     - None, the candidate was not built. A build would need register legality and the weight tables against the
       specification.
   * - S9
     - The hold count against FREEZE, the loop enables, INTV_EN and a host load in the same decision is not defined, so
       the models and the RTL can diverge.
     - Medium
     - Section 11 states which decisions count it down or load it. Open.
     - None, the candidate was not built. A build would need directed sequences for each case.
   * - S10
     - Section 10.2 step 2 uses the other rates' entries and AGREE_SHIFT, which a single period removes, and
       AGREE_SHIFT and HOLD_LIMIT stay in the register map.
     - Medium
     - Step 2 restated without the rate clause, the growth analysis redone, the fields removed. Open.
     - None, the candidate was not built. A build would need growth, rise and rollback tests with intervention on.
   * - S11
     - At N = 14 and L = 2^16 the split sums need 49 bits, the zero-sum vectors 54, the norms 58 and the floor compare
       63 to 64 bits, and nine norms computed serially take 240 clocks against a gap of 208 frames.
     - Low
     - Sums over tags accumulated during the measurement, the widths and the clock of the norms stated. Open.
     - None, the candidate was not built. A build would need lint and elaboration width checks and a timing run.

9.4 Review of the revised candidate
-----------------------------------

The revised candidate (a single period aligned to the window start, a taper at piece edges only, the quarter split as
the floor and one shared hold count) was reviewed from the specification and its rules alone, with window-by-window
NumPy checks of the sums and the guard (exact products, no loop). The table below lists the findings. They leave the
candidate unfit to build as it stands. The last column names the ``--aligned`` rows of the decision table where they
exist, and otherwise the test that a build would need.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - Aligned tones just below k*fs/M are never held. The tone stationary for index M-k ramps by nearly a whole cycle
       per segment, so the quarter split does not cancel it. At M = 8 and 0.124893 fs no window of 8 is held and the
       offset estimates reach +-261 LSB. At M = 16 and 0.062386, 0.187401 and 0.312416 fs none is held and the
       offsets reach 129 to 725 LSB.
     - High
     - A floor that a stationary tone cannot raise, for example a split by segment parity, re-measured for every k from
       both sides.
     - The ``--aligned`` rows V1, stationary tones from above and below every in-band k*fs/M at M = 4, 8 and 16.
   * - V2
     - A second tone 2/(M*P) above a held aligned tone raises the quarter-split floor, and no window is held while the
       first tone still biases the offsets by +-292 LSB (M = 8, 0.1250153 and 0.1252594 fs).
     - High
     - As V1.
     - The ``--aligned`` rows V2, two-tone stillness at M = 8 and 16.
   * - V3
     - At M = 2 a tone near fs/4, whose 2-omega term is stationary at fs/2, is not held at P = 512 and moves the skew
       estimate by 0.07 to 0.17 Ts per window, so the store saturates and rolls back.
     - High
     - As V1, with the factor at M = 2 derived again.
     - Partly. The ``--aligned`` rows V3 run near fs/4 and fs/2 at M = 2 at P = 512 and 4096 only. A build would
       need every P from 64 to 4096.
   * - V4
     - The three AM carriers at M = 2 put a cross-product at fs/2, which the AM turns into a near-aligned tone. An
       assumed AM index of 0.5 gives a skew bias of 0.013 to 0.016 Ts with no window held, more than the initial
       mismatch.
     - High
     - As V1, with the AM rate swept.
     - The ``--aligned`` rows V4, the AM carriers at M = 2 with the AM rate swept through the aligned rates of every
       legal P.
   * - V5
     - Clean tones hold the loop in every window for ever. A tone at 0.188 fs at M = 8 leaves the skews at their
       initial 0.01 Ts (about 39 dB), and 5 of 300 random in-band tones at M = 8 behave so. A single fixed period
       keeps such a tone at the same place in every window.
     - High
     - Alternate two legal periods from window to window, keeping whole segments.
     - The ``--aligned`` row V5, a fine sweep of +-0.002 fs around every k*fs/(2M) at M = 8 and 16, each tone
       converging within 40 cycles.
   * - V6
     - With P <= 256 the skip grid runs straight through the gap, so a weak aligned tone in noise gives the same offset
       estimate in every window (M = 16, L = 2^12, a 30 LSB tone in 200 LSB rms noise, +-33 LSB each window), and the
       loop settles on it at any gear.
     - High
     - Decorrelate across windows, for example a dithered number of extra skips in the gap.
     - The ``--aligned`` row V6, 2000 windows of this input at P = 256 and 512, offsets within 1 LSB.
   * - V7
     - Noise alone holds good loops. At M = 4 low-passed noise disagrees in 11 of 30 converged windows, which holds 18
       to 24 of 30 through the shared count.
     - Medium
     - Load the count only after two consecutive disagreements, or use an absolute floor.
     - The ``--aligned`` rows S5, noise settling at M = 2 and 4 with the held windows reported.
   * - V8
     - The count rule has two readings (held when nonzero before or after the decrement), which gives 24 or 18 held
       windows of 30 in the V7 case.
     - Medium
     - Held when the count is nonzero at the decision, then decremented.
     - None, the candidate was not built. A build would need a directed supervisor sequence.
   * - V9
     - The count against FREEZE, the loop enables, an INTV_EN change and a host load in the same decision is undefined
       (S9 still open).
     - Medium
     - Define each case in Section 11.
     - None, the candidate was not built. A build would need directed cases in the supervisor unit test and the
       transaction model.
   * - V10
     - Leftovers of the removed rates: the growth window of Section 10.2, PHASE, AGREE_SHIFT, HOLD_LIMIT, the restart
       rule of Section 8.1 and the hold bits of DIAG_CAUSE have no defined meaning, and LOG2_PERIOD from 2 to 5 becomes
       illegal (S10 still open).
     - Medium
     - Rewrite step 2, reserve or remove the fields, and define the hold bits.
     - None, the candidate was not built. A build would need register legality and residue-watch tests.
   * - V11
     - Norm widths are unstated, and 32-bit norms would clip a full-scale tone's norms (3.1e10 and 6.8e10) and remove
       the hold. At N = 14 and L = 2^16 the norms need up to 59 bits.
     - Medium
     - State the widths, or scale each vector by a shared exponent before its norm.
     - None, the candidate was not built. A build would need width assertions and a full-scale case at N = 14 and
       L = 2^16.
   * - V12
     - The fixed 4 taken from k and EP is off by one whenever the weighted sum crosses a power of two, so an S just
       above 2^DEXP_MIN is accepted with intervention off and rejected at P = 64 and 512.
     - Low
     - State the shift of one, or subtract clog2 of the actual weight sum.
     - None, the candidate was not built. A build would need a directed reject test at P = 64 and 512.

9.5 Review and measurement of the parity-floor candidate
--------------------------------------------------------

The last candidate took the fixes that Section 9.4 proposed. It kept the single aligned period, the piece-edge taper
and the half split of the revised candidate, alternated the period between PERIOD in even windows and PERIOD/2 in odd
ones (V5), took the segment-parity split as the floor, in which a tone lined up with the schedule cancels (V1 to V4),
and placed ``D_w mod M`` consecutive skips in every gap, so that the rotation at each window start changes at random
(V6). The hold count's precedence against loads, rollbacks, FREEZE, the enables and rejected windows was defined, the
rate leftovers were removed, the norms were taken exact and DEXP_MIN was raised by the weight bits (V7 to V12). A loop
disagreed when ``NH > N >> 4`` and ``NH > NP << 1`` (``<< 3`` at M = 2), and a disagreement held all three loops in its
window and in the next two accepted windows. The specification was rewritten for it and a bit-exact transaction model
of it was written, but neither is part of the design, because the candidate was not built.

Three checks were made. A fresh review worked the rules through with exact window sums in NumPy (D1 to D11 below).
The transaction model of the candidate ran the top-level cases at L = 2^10, and the floating-point model ran the
decision table. The table below lists the findings of the review.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - The taper leaves a small remainder of every tone in each half segment, which adds in the half split and cancels
       in the plain and parity splits whenever the tone's phasor turns by about half a cycle over a piece. Once a loop
       is near its target ``N >> 4`` no longer protects it. Of 150 random -1 dBFS tones, 78 at M = 8 and 72 at M = 16
       are held in every window. From reset with skews alone mismatched, 0.2113 fs at M = 16 and 0.30017 fs at M = 8
       are held in 20 of 20 windows and nothing moves.
     - High
     - A floor from a fourth split, the half split with the segment parity applied (NHP), in which a lined-up tone
       cancels and a tone that is not lined up shows as much as in the half split, with a larger FLOOR_SHIFT. With
       ``max(NP, NHP)`` and FLOOR_SHIFT 3, 5% of tones at M = 8 and 15% at M = 16 are still held in most windows.
     - None, the candidate was not built. Measured by the ``loop_tone`` runs below, on a transaction model of the
       candidate that is not part of the release.
   * - D2
     - Any term that turns by half a cycle per segment without a ramp inside it lifts the parity floor. A -13 dBFS tone
       at fs/2 beside a tone lined up at P = 512 (M = 16, 0.312416 fs), or a tone at fs/4 beside one whose 2-omega
       term is lined up, leaves every window unheld with skew biases of 0.07 Ts and gain biases of 0.20 per window.
     - High
     - The NHP floor alone resists the masker, while ``max(NP, NHP)`` does not. Not measured on both rows.
     - None, the candidate was not built.
   * - D3
     - The three AM carriers at M = 2 (373 + 139 = 512) put a cross product at fs/2 that lifts the skew floor in every
       window, so with AM the skews move by up to 0.09 Ts per window and V4 is not fixed.
     - High
     - As D2.
     - None, the candidate was not built.
   * - D4
     - At M = 2 and P = 512 the tones exactly lined up near fs/4 are held, but the tones between them are not and move
       the skews by up to 0.10 Ts per window (0.2502 fs), where the skew is nearly unobservable.
     - High
     - None within this form of guard. A reject on weak observability or more segments per window narrows the band.
     - None, the candidate was not built.
   * - D5
     - Noise alone disagrees often at small M. A converged loop on white noise is held in 50% of windows at M = 2, 80%
       at M = 4 and 45% at M = 8, and 82% at M = 8 on noise low-passed to 0.02 to 0.1 fs, because the hold count
       stretches every disagreement over three windows.
     - High at M = 2 and 4
     - A FLOOR_SHIFT per M chosen from the false-disagreement rate, the NHP floor, or an absolute floor.
     - None, the candidate was not built.
   * - D6
     - The gap skips turn a weak aligned tone's bias into a random walk of about ``b * sqrt(mu/2)`` rather than into
       zero. A 30 LSB tone at k = 1 in 200 LSB rms noise (M = 16, L = 2^12, P = 256) leaves offsets of 14 LSB at gear 0
       and above 1 LSB until the step falls to about 0.003, worse than without gap skips.
     - Medium
     - State the residual, or use a dither whose running sum is balanced over short runs.
     - None, the candidate was not built.
   * - D7
     - At LOG2_PERIOD 6 the odd windows run at P = 32, where the first taper weight is 1, so one tag keeps one broken
       pair fewer than the others.
     - Low
     - A weight of 0 on the last frame of every segment.
     - None, the candidate was not built.
   * - D8
     - Section 11 says that nothing changes under FREEZE or with a host load, while the count still counts. A settings
       change does not clear the count, and rejected windows with intervention off keep it for later.
     - Medium
     - List the count as an exception in Section 11 and define the clears.
     - None, the candidate was not built.
   * - D9
     - The weight sum is 0.75 of 16L at P <= 256 and 0.875 at P = 512, so the DERIVATIVE and LOW_POWER thresholds
       alternate with the period and an input near them is accepted in every other window.
     - Low
     - Subtract clog2 of the actual weight sum from k and EP, or state the thresholds per period.
     - None, the candidate was not built.
   * - D10
     - The norms need up to 57 bits at N = 14, L = 2^16, and the floor compare 64 bits at FLOOR_SHIFT 7. The widths and
       the clock count of the serial norms are not stated.
     - Low
     - State the widths and the timing.
     - None, the candidate was not built.
   * - D11
     - A tone at 0.437492 fs at M = 16 (2-omega term lined up at P = 512) makes S negative in some of its own windows.
       Rejected windows leave the count alone and the odd windows in between count it down, so some odd windows pass
       with skew biases of 0.044 Ts. This is the starved rate of E4 again.
     - High
     - Count down only after an accepted window without disagreement at each period. Not measured against D1.
     - None, the candidate was not built.

The review also re-ran the failing cases of V1 to V9, V11 and V12. V1, V2, V8 and V9 are fixed, V3, V6, V11 and V12
partly, and V4, V5 (as a class, D1) and V7 are not. V10 was not re-run, although the candidate removed the rate
leftovers.

The transaction model confirms D1 on the top-level cases. The ``loop_tone`` case plays one tone, and study runs of it
played each of eleven tones spread from 0.03 to 0.44 fs in place of that tone (20 windows at L = 2^10, -1 dBFS, the
case's own checks). The table below gives how many of the eleven pass for today's design, the candidate as reviewed,
and the candidate with the NHP floor alone, no hold count and FLOOR_SHIFT 3 (4 at M = 2).

===========================  =========  =========  =========  =========
Design                       M = 2      M = 4      M = 8      M = 16
===========================  =========  =========  =========  =========
Three periods (today)        9          10         10         10
Candidate as reviewed        1          1          3          0
NHP floor, no hold count     9          10         8          9
===========================  =========  =========  =========  =========

The candidate as reviewed holds the loops from the first window on most tones, so at M = 16 every bad-input case
fails already on its first check, the convergence of the sinusoid before the bad input. With the NHP floor and no hold
count the loops converge, but the bad inputs are not held better than today. At M = 16 it passes ``loop_tone_half``
and the stillness checks of ``loop_stationary``, but it throws the interleaving spur to -19.5 dBc on the creeping tone
(-29.8 dBc today), to -42.5 dBc on the mid-bin tones (-61.8 dBc) and to -49.8 dBc on the tone stationary at the period
(-54.5 dBc), and the tone that starts mid-window moves the offsets by 775 LSB (within 1 LSB today). At M = 4 it
passes none of the seven cases, where today's design passes ``loop_tone_start``.

The floating-point model agrees. On the subset of Section 9.2 (``make decision``, the last row of its table) the
candidate reached band means of 53.6 dB at M = 8 and 49.1 dB at M = 16, with 29 to 40 dB at 0.44 fs, because clean
tones are held. On the review's rows (stationary tones from both sides of every k*fs/M, two-tone masking, tones
near fs/4 and fs/2 and swept AM carriers at M = 2, weak tones in noise and low-passed noise) it met 37 of 61 runs,
against 28 for the revised candidate and 13 for today's design, and held the V1 tones still in 19 of 22 cells. No
setting of GUARD_SHIFT, FLOOR_SHIFT and HOLD_WINDOWS brought the sines to the target while holding the stationary
tones. Without the hold count the means rose to 63.1 and 61.3 dB (one part) but the loops followed the tone
stationary at the period in every E1 cell and in 17 of the 22 V1 cells, and with GUARD_SHIFT 2 as well they reached
65.4 and 63.6 dB and held 4 of the 22. A single period in place of the alternation held E1 and V1 in every cell and
left the sines as low. Run with unquantized taper weights, the 0.2 fs tone at M = 8 is no longer held, so the 4-bit
weights add to the leak of D1.

No candidate of the table and its three reviews meets the band-edge figures and the stillness criteria without
stalling a loop on clean tones. The split guard of every form tried sees how coherent a term is across segments and
inside them, but not whether its bias in the plain estimate matters against the mismatch, so at the thresholds that
catch lined-up tones it also holds clean tones, and at the thresholds that let clean tones converge it passes the bad
inputs. The three-period cycle and its agreement check therefore stay in the RTL and the specification, because they
never stall a loop and hold still at least as well as the best candidate that converges, and the band-edge and
stillness misses stay listed among the known issues with their best figures.

10 Review of the third-order Taylor term
========================================

The third-order term for 14-bit parts adds a second-order coarse stage and a third-derivative fine filter under one
build parameter. The plan was reviewed before the specification was written (T1 to T3), and the specification change
was reviewed again before the RTL was merged (T4 to T9). With ideal filters the second-order coarse residual cancels
to 2.3e-7 of its former size at M = 2 and 2.3e-6 at M = 16, also with a different skew on every neighbour, across
skips and across a bank swap, and the error then falls by 8 per halving of the skews in yc and by 16 in xf. The tau3
format, the reach of the new filters and the bank selection of the product stream were worked through and hold. The
table below lists the faults found.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - A first draft ran hc twice in series for the cross term. The reach grows from 29 to 40 samples at (2, 14) and
       the look-ahead from 15 to 20 frames, which puts the latency at 44 to 46 clocks against 40.
     - High
     - The cross term uses short filters of its own, gin on y beside hc and gout on the product stream, so the reach
       stays that of hc and h1 (interface specification, Section 6.4).
     - ``make test``: ``latency_skips`` at (2, 14) and (16, 14), 35 and 24 clocks, identical through skips.
   * - T2
     - With a reach of 20 frames at (2, 14), beat 16 would read frames that were never written and measured frames
       0 to 3 of every window would reach frames corrected with the old bank.
     - Medium
     - The reach is unchanged (T1), so FIRST_OUTPUT_FRAME and the swap lead stay valid at every build.
     - ``make test``: the datapath unit test at (2, 14) and (16, 14) checks that frame 16 lies past the filter reach
       and crosses bank swaps inside the reach, and every top-level case at both sizes compares the first beat and
       every beat after each swap with the model. ``make netlist`` at (2, 14), reset from unknown state.
   * - T3
     - Either half alone is worse than today. The h3 half alone raises the figure about 1.75 times at (16, 14), and the
       coarse half alone with short filters raises it at M = 8 and 16.
     - Medium
     - One build parameter, THIRD_ORDER, gates both halves, and they land together.
     - ``make test``: ``py_filters``, the figure with the term on and off at (2, 14), (4, 14), (8, 14) and
       (16, 14), at eight seeds each.
   * - T4
     - The latency table of the specification had no row for (2, 14) and still gave 23 clocks for (16, 14), where
       the product stream of the cross term needs one frame of look-ahead of its own.
     - Medium
     - Section 7.2 gives 24 clocks at (16, 14) and 35 at (2, 14). gin and gout are held to five taps each, so the
       chain adds one clock at M = 16 and none at M = 2.
     - ``make test``: ``latency_skips`` and every other top-level case at (2, 14) and (16, 14), against the table.
   * - T5
     - The specification called gin and gout first derivatives, while exact cancellation needs gout to follow the
       response of hc over the whole band (with package hc and gout an ideal derivative, 74% of the second-order term
       is left at 0.5 pi at M = 16).
     - Medium
     - Not adopted as a design target. At five taps a gout designed to follow hc gave 1.03 of the noise at (2, 14)
       and (4, 14) against 0.83 and 0.91 for the derivative target. Each new filter is designed against a bound of
       its own, and the combined figure of Section 6.5 decides, which the package meets with margin.
     - ``make test``: ``py_filters`` (each filter against its bound, and the combined figure) and ``third_order``
       at (2, 14) and (16, 14), whose SNDR with the term is 82.3 dB at both against 80.3 and 80.4 dB without it.
   * - T6
     - No bound was given for h3, hc2, gin or gout, and the placeholder taps of the package were not derivatives
       (hc2 had a DC gain of -0.156).
     - Medium
     - Each filter has a share of the noise and a bound derived as the skew paper derives its equations (31) and
       (33) (Section 6.5).
     - ``make test``: ``py_filters``.
   * - T7
     - ACT_SKEW3 had two readings where the term is not built (a zero read or PSLVERR), and ``apb_errors`` and
       ``random_mix`` used 0x3C0 as an unlisted address in every build.
     - Medium
     - Where THIRD_ORDER = 0 the address is not listed and answers PSLVERR, as in release 1.0 (Sections 1.1 and
       12.2). The cases use 0x400 as their unlisted address where the term is built.
     - ``make test``: ``apb_errors``, ``random_mix`` and ``register_readback`` at every configuration, and the
       register unit test at (2, 12) and (2, 14).
   * - T8
     - The rounding row of the noise split did not count the products of the new terms.
     - Low
     - The rounding share counts every rounding of the datapath, seven products and y, and tau1 and tau3.
     - ``make test``: ``py_filters``.
   * - T9
     - The specification said that either half alone makes the figure worse. With ideal filters only h3 alone does
       (1.83, 3.05 and 1.53 times at M = 2, 4 and 16), while the coarse half alone lowers it.
     - Low
     - Section 6.5 says that h3 alone makes the figure worse and that with short coarse filters the coarse half
       alone can.
     - Not covered by a test, because the fix is to the text of the specification only. ``py_filters`` reports
       both halves together, on and off.

11 Review of the snapshot guard after a rollback
================================================

After a rollback during a growth that goes on, the next good run took a snapshot from within the growth. The
specification now keeps a snapshot guard (Section 10.2), chosen by working the cases through the transaction model,
and a fresh review worked its first form window by window. In the cases that hold, a growth that stops at the
rollback ends the guard through REF after 11 to 25 applied windows, a growth of 1.13 that goes on takes no snapshot
after the first rollback at any M over five seeds, and repeated rollbacks restore the same snapshot every time. The
table below lists the faults found and the rule as changed.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - SNAP_RES held the residue of one window, which at M = 2 was 931 against 3425 to 4497 in the windows around it.
       With a growth of 1.2 that stops and a drift of slope 0.005 after it, only the timeout ended the guard and no
       snapshot was taken from window 35 to 125.
     - Medium
     - SNAP_RES is REF as it stood before the snapshot window, rounded up and limited to 32 bits.
     - ``make test``: the supervisor unit test and its checker (the recorded value at every snapshot), and
       ``loop_rollback_drift`` at every configuration. The faster drift of the case itself is not a test.
   * - W2
     - The timeout counted every applied window, so a growth between the climb and rise thresholds (M = 2, 1.06 per
       window) outlasted it, and a snapshot was taken 0.09 Ts from the held one.
     - Medium
     - Climb windows do not count toward the guard.
     - ``make test``: ``loop_growth_climb`` (1.06 per window for 140 windows) and the supervisor unit test. The case
       passes at (2, 12) and fails at M = 4 to 16 and at (2, 14), where that growth orders no rollback at all
       (listed).
   * - W3
     - A fault that leaves the store's range and stops ordering rollbacks ends the guard by its timeout, after which
       a snapshot is taken from within it.
     - Low
     - Section 10.2 states that after ``8 << REF_SHIFT`` counted windows such a fault is taken as the new state.
     - Not covered by a test, because the fix is to the text of the specification only.
   * - W4
     - The bound on the next snapshot was not stated as a number, and it counts applied windows only.
     - Low
     - Section 10.2 states ``(8 << REF_SHIFT) + SNAP_RUN`` applied windows when every applied window after the first
       is good.
     - ``make test``: ``loop_rollback_drift``, within 36 applied windows.
   * - W5
     - After reset or a host load SNAP_RES is zero, so a rollback before the first snapshot holds the guard for its
       whole length, which the text did not say.
     - Low
     - Section 10.2 says so.
     - ``make test``: ``loop_rollback_load`` and the supervisor unit test cover a host load during the guard. A
       rollback before the first snapshot after a load is not a test of its own.
   * - W6
     - REF has 47 bits and SNAP_RES shifted by REF_FRAC + 1 has 48, so a narrower compare or a truncating slice
       gives a different result (SNAP_RES = 2^31 gives a bound of 0 in 47 bits).
     - Low
     - The comparison is stated at full width, 48 bits with REF's fraction bits.
     - ``make test``: supervisor unit vectors at the bound and one above it, and SNAP_RES of 2^31 and 2^32 - 1.
       ``make formal``: ``supervisor``.
   * - W7
     - The count could reach its limit in a window that orders a rollback, and the text did not say which wins.
     - Low
     - The rollback wins and the guard stays on with its count at zero (Sections 10.2 and 15).
     - ``make test``: a directed supervisor unit vector with REF_SHIFT lowered in that window.
   * - W8
     - ``loop_growth_snapshot`` at other seeds takes a snapshot at the window where the growth leaves the noise,
       before any rollback (window 22 at M = 4, seeds 3 and 4).
     - Low
     - None. It is outside the guard and the case keeps its seed and its checks (listed).
     - Not covered by a test.


12 Measurement of a split-window consistency check
==================================================

Static mismatch gives the same estimate in both halves of a window. Noise gives independent halves, and a tone whose
bias drifts within the window gives different ones. A check built on that difference was measured as a mend for two
listed faults, the throw of the skews by the first wideband windows after a converged tone (``loop_noise_spread``) and
the biased updates on tones at or near the interleaving spurs (``loop_stationary`` and the ``loop_tone_*`` cases).
Each loop was held in a window where the norm of the difference of its two half-window estimates, shifted left by
one, exceeded the norm of its whole-window estimate, with the norms of Sections 9.3 and 9.7. The check was added to
the transaction model and run on the 29 loop cases of ``make test`` at (16, 12), (2, 12) and (2, 14), where today's
design passes 62 runs and fails 25 (listed). These are study runs. The candidate is not in the tree and no make target
repeats them. The table below gives the four forms measured.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Form
     - Listed failures mended
     - Passing runs broken
   * - Check at every rate
     - 11 of 25
     - 16 of 62
   * - Check at every rate, sums of a held loop carried into the next window
     - 13 of 25
     - 20 of 62
   * - Check only where each half holds whole rotation cycles
     - 2 of 25
     - 3 of 62
   * - The same, with carried sums
     - 2 of 25
     - 4 of 62

No form was taken, and the faults stay listed with their figures in the README. The table below lists what the runs
showed. A later mend must meet every row.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - At one rotation cycle per window (rate 0 at the reset PERIOD) each half holds half the rotations, so the
       spur-coincident tone leaves opposite biases in the two halves although their sum is unbiased. In
       ``loop_spur_tone`` at (16, 12) every rate-0 window had a difference norm of 68,000 to 112,000 against an RES
       that fell from 34,000 to 90. With carried sums those windows held the loop and their difference was carried
       on, so the skews no longer converged at any of the three configurations.
     - High
     - None. A half-window check agrees with intervention only where each half holds whole rotation cycles, and in
       that form it mends 2 of the 25 listed failures.
     - ``make test``: ``loop_spur_tone`` on the candidate model (study run).
   * - P2
     - Without carried sums a loop on wideband input stops where its error is about one window's estimator noise.
       ``loop_sums`` at (16, 12) left the offsets at 180 LSB rms from the array's against at most 160, and
       ``loop_silence_clip`` at (2, 14) left the skews at 2599 against at most 1683 store LSB rms.
     - High
     - None. Averaging beyond one window needs either the gear or carried sums.
     - ``make test``: ``loop_sums``, ``loop_silence_clip`` on the candidate model (study runs).
   * - P3
     - At M = 2 the skew estimate has one degree of freedom, so a noise-only window passes the check with a
       probability of (2/pi) atan(1/2), about 0.3. In ``loop_noise_spread`` at (2, 12) with carried sums one such
       window threw the rms spread of the skews from 1853 to 100,498 store LSB.
     - High
     - None.
     - ``make test``: ``loop_noise_spread`` on the candidate model (study run).
   * - P4
     - Carried offset and gain sums on the half-drifting tone at (2, 12) moved ACT_OFS[0] by 678 LSB, more than
       today's design does on the same case.
     - Medium
     - None.
     - ``make test``: ``loop_stationary`` on the candidate model (study run).
   * - P5
     - Held windows change neither REF nor the runs, so the residue watch and the snapshot rules that rely on
       applied noise windows stop (``loop_snapshots``, ``loop_growth_slow``, ``loop_rollback_load`` and
       ``loop_burst`` lost their snapshot, rise or gear checks at one to three configurations).
     - Medium
     - None. A mend that holds noise windows must restate Section 10.2 for them.
     - ``make test``: the cases named, on the candidate model (study runs).

13 The precision watch
======================

Two faults stayed in the design after Section 12. Wideband input after a converged tone threw the skews by one
window's estimator noise, because the tone left the gear at zero, and tones at or near the interleaving spurs moved the
skews, offsets or gains in windows that the agreement check let through. Per-window dumps of the transaction model on
the failing cases showed three mechanisms. The noise windows carry estimates about fifty times the converged error at
L = 2^10. The -20 dBFS tones of the stillness cases lower the derivative exponent k by 6 to 10 against the sinusoid
the loop converged on, so their normalized residue is large, or at least as large as the converged one while the
estimate it carries is far less reliable. The offset and gain estimates of a tone near a spur are biased at every rate,
and the least biased rate passes the one-sided agreement check.

The mend is the precision watch of the specification (Sections 9.7 and 10.2). The supervisor keeps the precision the
skew residue has reached (PREC), the best recent derivative exponent (KREF), and for the offset and gain loops the
level their norms have reached. A window far above that precision, or with a much weaker derivative term, is held
unless its direction confirms a real change of the part. The second such window raises the gear to keep the new
input's estimator noise under the precision reached, and a confirmed change restores the gear that the first one
saved. Held windows still go through the residue watch, so snapshots and rollbacks go on. The rules were chosen in the
transaction model on the 52 top-level cases at all seven configurations, where they mend 67 of the 85 listed failures
and break no passing run (study runs that no make target repeats; `make test` holds the result). The table below lists
what the measurements showed on the way.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - Low-passed noise at L = 2^10 after a tone at 0.2966 fs that left the gear at 0 took the skews from 8,546 to
       227,830 store LSB rms at (16, 12), worse than no correction.
     - High
     - A window whose residue exceeds four times PREC is held, and the second raises the gear to twice the deficit
       plus four.
     - ``make test``: ``loop_noise_converged``, ``loop_noise_spread``.
   * - Q2
     - A -20 dBFS tone stationary at the skip period after convergence (k 21 against 31) moved the skews through the
       rates that the agreement check passes, to 37,711 against 8,416 store LSB rms at (16, 12).
     - High
     - The deficit also counts KREF - k - 1, and a window with k below KREF - 1 confirms nothing.
     - ``make test``: ``loop_stationary_late``, ``loop_tone_period``, ``loop_tone_bins``, ``loop_rates_left_out``.
   * - Q3
     - A held window that skipped the residue watch stopped the snapshots on noise (``loop_snapshots`` at every
       configuration) and starved the residue watch (finding P5).
     - Medium
     - A window held by the deficit whose update would not saturate goes through the residue watch.
     - ``make test``: ``loop_snapshots``, ``loop_starved_rate``.
   * - Q4
     - With the gear raised by the bad input, a 0.002 Ts skew step after it closed only 26 to 30% in 11 windows.
     - High
     - The first deficit window saves the gear, and a confirmed deficit window restores it and restarts REF.
     - ``make test``: ``loop_tone_*`` (step after the bad input), ``loop_starved_rate``.
   * - Q5
     - A confirmation that also asked for the cross-rate norm agreement failed on a loop converging after a step,
       because RES halves each window and the older entries are four times larger, so the gear stayed at 6.
     - Medium
     - Confirmation asks for a positive direction product and k >= KREF - 1 only.
     - ``make test``: ``loop_tone_midbins``, ``loop_tone_bins``.
   * - Q6
     - In 100 windows of noise after a tone at M = 2, KREF fell back to the noise's k, one window in two was
       confirmed, and the saved gear 0 came back, throwing the skews to 319,000 against 84,000 store LSB
       uncorrected (study run of ``loop_noise_converged`` lengthened, no make target).
     - High
     - The saved gear is dropped when KREF is forgotten.
     - None in CI, the run is longer than the case.
   * - Q7
     - Offsets moved by up to 2,685 LSB at (16, 12) on the stationary and creeping tones, in windows of the rate whose
       norm was five times below the others.
     - High
     - The offset and gain precision watch, confirmed only by norms within the agreement factor both ways at both
       other rates and a positive sign product of the updates.
     - ``make test``: ``loop_stationary``, ``loop_tone_creep``, ``loop_tone_half``.

Forms tried and not taken: applying a deficit window at the raised gear, which needs the gear before the solver forms
its product and still moved the skews by 30 to 80 store LSB rms a window at the top gear, and a split of each window
into even and odd frames as a noise measure, in which the twice-frequency term of a clean tone alternates from frame
to frame and reads as noise.

One fresh reviewer read the requirements, the plan and the rules and worked cases through the transaction model. The
table below lists the findings. None of them is mended, and each is listed among the known issues with its failing
case.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A tone converges, six windows of noise raise the gear to 11, and the tone returns with a 0.002 Ts skew step
       and an 8 LSB offset step. The residue of the returning tone is within four times PREC, so no window has a
       deficit, nothing restores the saved gear, and after 67 windows the skew error is still 33,100 of 34,600 store
       LSB (M = 16).
     - High
     - None. Restoring the gear when the residue comes back within the level saved with it broke
       ``loop_snapshots`` at (2, 14).
     - ``make test``: ``loop_noise_then_step`` (fails, listed).
   * - R2
     - The converged tone drops 13 dB. k falls from 31 to 27 while the residue falls, every loop is held for about 50
       windows, and a skew step in that time is not followed.
     - High
     - None. The KREF term cannot tell a weaker clean input from a weak biased one.
     - ``make test``: ``loop_level_drop`` (fails, listed).
   * - R3
     - A tone at amplitude 0.2 converges, then noise at the same k follows. A noise window has a positive direction
       product with the previous one half the time, so one is confirmed and restores gear 0, and the skews reach
       307,000 store LSB rms at M = 16 against 205,000 uncorrected (415,000 with the rules before the watch, and
       worse than those rules at M = 2 to 8).
     - High
     - None. A cosine test and two confirmations in a row were measured and break passing cases or leave M = 2.
     - ``make test``: ``loop_noise_same_level`` (fails, listed).
   * - R4
     - The creeping tone of ``loop_tone_creep`` at full scale keeps k, its biased windows point the same way and are
       confirmed, and the skews move from 1,008 to 15,356 store LSB rms at M = 8, as with the rules before the watch.
     - Medium
     - None.
     - ``make test``: ``loop_tone_creep_full`` (fails, listed).

14 Confirmation by distance
===========================

The precision watch of Section 13 confirmed a held window by a positive direction product with the last ready window
alone. Noise points the same way as the last window half the time, so noise after a converged tone restored gear 0 and
threw the skews (R3), and a real change after noise or a level drop was not followed because nothing restored the
saved gear (R1, R2). A real change of the part leaves the next residue vector where it was, within the precision
reached, while the estimates of noise scatter by far more. The specification (Sections 9.3 and 10.2) therefore splits
the old confirmation into a directed window (D > 0 and k >= KREF - 1) and a confirmed one, whose distance G to the
last vector also lies within four times PREC or a quarter of its own size Z. The rules were chosen in the transaction
model on the 44 loop cases at all seven configurations (study runs that no make target repeats; `make test` holds
the result), where they mend 16 of the failing runs and break no passing run. The table below lists what the
measurements showed on the way.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - Noise at the k of the converged tone, confirmed half the time by D > 0, restored gear 0 and took the skews from
       2,588 to 331,104 store LSB rms at (16, 12) (R3).
     - High
     - Only a confirmed window restores the saved gear. A directed window that is not confirmed is held.
     - ``make test``: ``loop_noise_same_level`` (passes at M = 8 and 16).
   * - S2
     - After noise the stepped tone returned with residues within four times PREC, so no window had a deficit and
       nothing restored the gear (R1). The 0.002 Ts step closed from 34,589 only to 34,347 store LSB rms at
       (16, 12).
     - High
     - A confirmed window also restores without a deficit when R >= PREC, and a restore sets PREC to R and KREF to
       k. A first form with R >= REF failed because REF had followed the noise.
     - ``make test``: ``loop_noise_then_step``, ``loop_noise_small_step``.
   * - S3
     - Holding every directed window that is not confirmed stopped the growth of ``loop_rollback_drift`` and
       ``loop_rollback_load`` from being followed and rolled back at (4, 12), where successive growth vectors differ
       by more than a quarter.
     - High
     - While SAVED is invalid, a directed window with d <= 2 is applied at the gear in effect, and a held directed
       window does not raise the gear.
     - ``make test``: ``loop_rollback_drift``, ``loop_rollback_load``, ``loop_growth_*``.
   * - S4
     - A restore in a growth window restarted REF and cleared the rise run, so no rollback came during the growth of
       ``loop_rollback_drift`` at (4, 12).
     - Medium
     - A restoring window that is a growth window counts as growth and does not restart REF.
     - ``make test``: ``loop_rollback_drift``.
   * - S5
     - The offset and gain precision watch held windows of the converged 0.44 fs tone at M = 16, which lowered that
       run from 59.1 to 57.3 dB after 100 windows and the mean of ``make targets-model`` from 64.7 to 64.6 dB.
     - Medium
     - Their deficit counts from eight times the level reached instead of four.
     - ``make targets-model``: 64.7 dB, lowest 59.0 dB.

Forms tried and not taken: comparing each window with the last vectors of both other rates, which never confirmed a
real step on a tone that is not aligned to the skip period because its rate vectors differ by up to 70%, a tighter
bound of an eighth of the size, which broke ``loop_growth_slow`` at (8, 12), and confirmation of weak windows without
the k condition, with or without the cross-rate test, which broke 22 to 38 passing runs on weak tones at the spurs.

One fresh reviewer read the requirements, the specification and the model changes and worked cases through the
transaction model. The table below lists the findings. S6 and S7 led to the last two rule changes. The cases of every
finding joined ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S6
     - After 24 windows of noise KREF was forgotten, which dropped SAVED, the next held window saved gear 11, and the
       0.002 Ts step after the noise closed from 34,588 only to 34,252 store LSB rms at (16, 12).
     - High
     - A fall of KREF leaves SAVED alone.
     - ``make test``: ``loop_noise_long_step`` (passes).
   * - S7
     - Noise at the power of a 0.4 full-scale tone: PREC rose by a sixteenth in every held window until the noise
       had no deficit, a noise window was then confirmed against PREC and restored gear 0, and the skews reached
       175,539 store LSB rms at (8, 12) against 146,562 uncorrected.
     - High
     - PREC does not rise while SAVED is valid.
     - ``make test``: ``loop_noise_equal_power`` (passes at M = 16, fails at M = 2 to 8, listed).
   * - S8
     - At (2, 12) the first window of that noise is directed with d = 2 and SAVED invalid, so it is applied at gear 0,
       and the skews move from 4,817 to 87,778 store LSB rms.
     - High
     - None. Holding such windows breaks the growth cases of S3.
     - ``make test``: ``loop_noise_equal_power`` (fails, listed).
   * - S9
     - At (2, 12) both residue vectors of two noise windows saturate at 16 bits, so G = 0, the window is confirmed
       and restores gear 0.
     - High
     - None. Treating a saturated entry as scatter was measured and mends no listed case.
     - ``make test``: ``loop_noise_equal_power`` (fails, listed).
   * - S10
     - At (4, 12) a noise window whose residue falls below four times PREC has no deficit and is applied at the gear
       saved before the noise, and the skews move from 11,071 to 67,071 store LSB rms.
     - Medium
     - None. Holding every window that is not confirmed while SAVED is valid mends (8, 12) only and can hold the loop
       for as long as such input plays.
     - ``make test``: ``loop_noise_equal_power`` (fails, listed).
   * - S11
     - A host load in the middle of noise makes PREC invalid, the first noise window sets PREC at the noise level, and
       the later noise windows are applied from gear 0. The skews move from the loaded values to 669,744 against
       204,532 store LSB rms uncorrected at (16, 12). A rollback during noise takes the same path.
     - High
     - None.
     - ``make test``: ``loop_noise_load`` (fails, listed).
