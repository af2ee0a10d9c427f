.. ============================================================================
.. design_review.rst : review findings on the architecture
.. ============================================================================

====================
Design review record
====================

1 Scope
=======

The architecture was reviewed before design work, independently of its writing and from the requirements and the plan
alone. Each finding below was shown with a concrete failing case, and the plan was changed as stated. A second review
of the plan added the cases of Section 3, the review of the decisions taken after the main path was built added those
of Section 4, the review of the rise run added those of Section 5, and the review of the starved-rate, REF, snapshot,
clip and load rules added those of Section 6, the review of the 17-tap coarse differentiator added those of
Section 7, the review of the shared filter noise budget added those of Section 8, and the review of the skip schedule
and guard decision added those of Section 9. The covering test or run is named by its make target and case. A
finding whose covering test does not exist yet says so.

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
       ``make formal``: the store proof that a decision with no apply bit changes no coefficient.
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
     - ``make targets``: mean SNDR after 100 cycles at M = 8 and M = 16 in the floating-point model of the same
       rules (``targets-model``) and on the RTL for two parts and four tones at L = 2^13 (``targets-rtl``), every
       beat compared with the transaction model.
   * - R9
     - One lane of the main path is about 12,000 cells, so M = 16 is about 200,000 and M = 4 already exceeds the
       40,000-cell layout threshold.
     - High
     - The estimate is restated and layout runs at M = 2 whole if under 40,000 cells, otherwise unit by unit.
     - ``make synth`` at M = 2 and M = 16 and ``make unit-cells`` at M = 16. Both sizes exceed 40,000 cells, so
       layout runs unit by unit at M = 2 in ``make pnr``, where all twelve units route with positive setup and
       hold slack at both corners.
   * - R10
     - The 33-tap first-derivative tree at N = 14 plus its final add is about 52 logic levels, beyond one clock.
     - Medium
     - A tree whose final add exceeds one 32-bit add is split over two stages.
     - ``make synth`` timing at M = 2 and 16 with N = 12 and at M = 16 with N = 14. The latency check of
       ``make test`` covers the extra stage.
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
   * - S1
     - At M = 16 with intervention on, a tone at fs/8 has the same phase at position 0 of every frame, so a
       derivative correlator fixed to positions 0 and 1 sees a negative or tiny S for a quarter of all phases.
     - High
     - The derivative correlator follows the pair of sub-ADCs 0 and 1 wherever the rotation places it, so whole
       rotation cycles average over all positions (Section 9.2).
     - ``make test``: the top case ``loop_deriv`` (a tone at fs/8 at several phases, intervention on, S positive in
       every window).
   * - S2
     - At M = 16 with L = 2^13 and low-passed noise, the estimator noise at a step of 1/2 keeps the skews wandering
       by about 0.007 Ts rms, worse than no correction.
     - Medium
     - The supervisor raises the effective skew shift by one gear after each run of windows in which the residue
       stops falling, up to SKEW_SHIFT_MAX, and returns to the base shift after reset, rollback or host load
       (Section 10.2).
     - The gear rule was revised (Section 10.2 of the specification) and ``make targets`` measures the skew spread on
       low-passed noise at full length. The top case ``loop_noise_spread`` fails at L = 2^10 and is listed among the
       known issues.
   * - S3
     - A divider glitch that skips once without a request leaves the divider one rotation ahead. At the next skip only
       two flags differ from the expected pattern, so a majority check misses it and frames stay misordered.
     - High
     - Capture decodes the rotation from the single unflagged lane and raises the rotation error on a mismatch, and
       also when a skip pattern appears where no skip was scheduled (Section 4.4).
     - ``make test``: capture unit test (spontaneous skip) and the top case ``rotation_error``.
   * - S4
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
     - ``make targets`` (burst check, floating-point model) and ``make test``: the top case ``loop_burst`` at every
       configuration.
   * - C2
     - M = 16, PERIOD 512, L = 2^13: a tone at fs/M + 1.5 fs/(M^2 PERIOD) at -20 dBFS passes a two-rate agreement check,
       and the offset loop cancels it.
     - High
     - Three skip periods in turn and a per-window dither of the skip phase (Section 5.2), and the agreement check of
       Section 9.7. The fractional drift of such a tone is the same at all three periods, so the check alone does not
       remove the bias, and the dither makes its phase change from window to window.
     - ``make test``: the top case ``loop_stationary`` and the floating-point check ``loop_stationary_tone``, both
       listed among the known issues. ``make targets`` runs the frequency sweep.
   * - C3
     - A tone stationary at one rate makes every window disagree, and held windows used to raise the gear, so a later
       sinusoid converged in thousands of windows.
     - High
     - Windows whose skew update is not applied change neither REF, nor the runs, nor the gear. The effective shift is
       min(SKEW_SHIFT + gear, SKEW_SHIFT_MAX) and a STEP change returns the gear to zero (Sections 9.3 and 10.2).
     - ``make test``: the floating-point check ``loop_stationary`` (C3) and the second phase of the top case
       ``loop_stationary``.
   * - C4
     - PHASE at or above half the period gave no skip in the shorter-period windows, LOG2_PERIOD 0 had no half period,
       and a LOG2_PERIOD write could put two windows on the same rate.
     - Medium
     - PHASE is taken modulo the period in use, LOG2_PERIOD is legal from 2, and the agreement history restarts at
       any change of the window settings (Sections 5.2, 8.1 and 12.3).
     - ``make test``: the top case ``loop_rates``, the capture unit case ``rates`` and the scheduler proof.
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
     - Floating-point study runs only.
   * - G3
     - Reset values, growth of 1.13 per window. RES/REF climbs slowly, a good run completes at window 14 after the
       growth began, and the rollback at window 33 restores that snapshot.
     - Medium
     - None, for the reason of G2. Stated in Section 10.2 and listed among the known issues.
     - Floating-point study runs only.
   * - G4
     - REF of 2 at REF_SHIFT 2 and residues of 4 and 5 with positive direction. The REF update rounds to zero, every
       window is a rise window and a rollback follows at the sixth.
     - Low
     - None. Residues below 2^(REF_SHIFT+1) were not seen through the ports, where the smallest was about 50 at M = 2.
       Listed among the known issues.
     - A direct call of the transaction model only.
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

The 9-tap coarse differentiator was 33% in error at 0.88 pi and cost about 5 dB at 0.44 fs with intervention off, so
it was redesigned with the method of the fine filters to 17 taps of 8 bits against a stated bound. The change was
reviewed before it was merged. The table below lists its cases.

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
       rounding (Section 6.5), with a 23-tap coarse filter and longer fine filters. The combined figure is at most
       0.39 of the quantization noise at every built configuration.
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
     - None needed.
   * - F5
     - The synthesis figures were taken with the 9-tap filter, and the coarse unit grows by about half.
     - Low
     - ``make pnr`` of ``skw_coarse_corr`` with the 17-tap filter passes with positive setup and hold. The
       ``make synth`` table is re-run at release.
     - ``make pnr`` and ``make synth``.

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
       would remove the term but changes the pipeline and has not been designed.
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
       With it (16, 14) reaches 0.98 at the check's seed and 0.97 to 1.00 over five other seeds, so that pair meets
       the budget by less than the scatter of the draw (listed).
     - ``make test``: ``py_filters``.
   * - F9
     - Section 6.4 gave 33% error for the skew paper's 9-tap coarse filter, whose taps the paper does not list, and
       0.8% for the package filter, which is its band maximum rather than its error at 0.88 pi (0.74%).
     - Low
     - Section 6.4 gives 0.74% at 0.88 pi and says the paper's filter cannot be compared.
     - None needed.
