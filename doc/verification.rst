.. ============================================================================
.. verification.rst : test plan and verification environment
.. ============================================================================

=================================
Sekondi-TIADC verification plan
=================================

1 Approach
==========

Expected values come from a bit-accurate transaction model written from the interface specification alone, without
reference to the RTL. The model takes the same scenario file that the testbench replays, predicts every stream beat,
every skip request, every APB response and the interrupt, and a checker compares them with the simulation log. The
log also holds PRDATA in the completing clock of every write, which must be zero, and a write logged without it fails
the case. Where the model and the RTL disagree, the specification decides which one is fixed. A NumPy floating-point
model of the correction and estimation equations is the yardstick for SNDR, SFDR and skew spur levels.

Every simulation is built with random initial state and run on fixed seeds, with the protocol and design checkers bound
in and a cycle watchdog in the testbench. A failed assertion or watchdog ends the run as a failure.

Every test, target figure and coverage figure ends in one result line, which begins with PASS or FAIL and the result's
name. A checker that finds failures ends with a summary that counts them by category (``FAIL top_16_12_loop_stationary
failures: expect_2 1, expect_3 1 (...)``), and that summary is the case's result line unless an earlier step of the
run, such as the simulator, failed first. A result line is cut at 160 characters, but never inside the category list
of a summary. The checkers of the top-level cases and of the long runs use the categories in the table below.

==============  ===================================================================================================
Category        Failure
==============  ===================================================================================================
``stream``      A beat missing or presented where none is expected, or a logged TREADY other than the scenario's
``latency``     A latency above the specification's limit or different from its table
``data``        A beat whose lanes or TUSER differ from the model
``apb``         An APB access whose timing, PRDATA or PSLVERR differs from the model
``skip``        A skip request that differs from the model
``irq``         An interrupt level different from the model
``log``         A log line that cannot be parsed, or a run that did not reach its last clock
``testbench``   An error that the testbench logged
``stimulus``    A scenario or meta file that disagrees with the model
``metrics``     A figure that cannot be taken from the logged stream
``expect_<n>``  Property n of the case's own list (counted from 0), judged on its reads and figures
``unjudged``    A case property with nothing to judge (too few reads or sets, no figure, no rule for its kind)
``target``      A figure of ``make targets`` that misses its target
``run``         A figure of ``make targets`` whose runs did not all pass
==============  ===================================================================================================

Tests that fail today are listed in ``dv/tests/known_issues.txt``. Each line holds a glob of result names, the
categories in which the matching results may fail (separated by commas) and the reason. A top-level case lists each
property that fails at some configuration its glob matches, and its reason names each of them. ``unjudged`` is never
listed. ``scripts/summarize.py`` reports a failing result as known only when a line's glob matches its name, its result
file holds one line, that line is the checker's summary, and every category in that summary is listed on the line. Any
other failure fails the run. This covers a category not listed (a property of a listed case that passed before, a
property with nothing to judge, a beat, read or skip request of a listed loop case that differs from the model, or a
testbench error), a result line without categories (a simulator exit status, which also covers an assertion or the
watchdog, a check that could not run, or a unit or Python check), a result file of more than one line and, where the
target names the results it must leave, a missing result. ``make test`` and ``make coverage`` also stop when the case
list of ``gen.py --list`` fails or is empty. ``make test``, ``make coverage``, ``make targets`` and
``make targets-float`` apply the list alike. The long runs of ``make targets`` report their failed properties
(``expect_<n>``) beside the run without failing it, so their run lines fail only in the other categories, ``unjudged``
among them.
``make targets-float`` reports each failed floating-point check by its name written as one word
(``long_c2_M8_PERIOD1024``).

2 Environment
=============

The table below lists the parts of the environment.

=============================  =========================================================================================
Part                           Contents
=============================  =========================================================================================
``dv/tests/cases/``            One file per top-level case, and the cases of the loop target runs in ``targets/``
``dv/model/gen.py``            Scenario and meta files of a top-level case, and the case list that ``make test`` runs
``dv/model/stimulus.py``       Analog input per sampling instant (skews, offsets, gains, 11-bit ENOB noise), expected
                               skip schedule, lane and divider faults, APB sequences, TREADY patterns
``dv/model/skw_model*.py``     Bit-accurate transaction model of the whole block, calibration loop included
``dv/model/test_model.py``     Self-test of the transaction model's arithmetic, decision order and register rules
``dv/model/check.py``          Comparison of a simulation log with the model, case properties, SNDR and SFDR reports
``dv/model/gen_long.py``       Scenario writer of the loop target runs, one block of clocks at a time
``dv/model/check_long.py``     Comparison of a loop target run with the model, its window SNDR and coefficient moves
``dv/model/float_model.py``    Floating-point correction, estimation and loop, FFT-based SNDR, SFDR and spur levels,
                               with its self-test in ``dv/tests/test_float_model.py``
``dv/model/loop_study.py``     Loop target runs of the floating-point model (sinusoid sweep, noise, burst, C2 sweep)
``dv/tests/test_filters.py``   Filter package against each filter's bound and the shared noise budget of the
                               specification, Section 6.5, at every (M, N) pair of the package
``dv/tb/``                     Top-level testbench with the sub-ADC array and ring divider models, APB4 driver, stream
                               sink and protocol checkers
``dv/checkers/``               Design checkers bound into every simulation, and the cover points of the test plan
``dv/coverage/``               Coverage scope of the top-level build and the list of coverage exclusions
``dv/unit/``                   Unit testbenches of capture with the scheduler, the datapath, the registers, the
                               correlator bank, the solver, the offset and gain loops and the supervisor
``formal/``                    SymbiYosys proofs of the re-sequencer, the scheduler, the coefficient store and the
                               supervisor
``dv/netlist/``                Icarus testbench of the synthesized netlist, reset from unknown state and case replay
``dv/mutants/mutants.tsv``     Planted one-line faults and the test that must catch each
=============================  =========================================================================================

The sub-ADC array model quantizes the analog value of each sampling instant, follows the divider model's rotation,
which the divider takes from the block's own skip requests, drops the unresolved bits and raises the flags of the
early-terminated samples, and places each word on its lane in its specified clock. Python computes the same lane words
with the same rule, and the testbench compares a checksum of every clock's lane words with the one in the scenario.

3 Top-level cases
=================

Each case below runs at every built configuration under ``make test`` and is compared beat by beat, read by read and
skip request by skip request with the model. Loop cases use windows of 2^10 frames and decide from 8 to 140 windows,
so the window lengths and most window counts of the requirements and the review are scaled down.

===========================  ===========================================================================================
Case                         Purpose
===========================  ===========================================================================================
``host_load``                True skews, offsets and gains loaded by the host, SNDR before and after the swap
``third_order``              A noise-free part beyond the 98th percentile with a -1 dBFS tone at 0.44 fs, host-loaded,
                             its SNDR within the noise budget of the mismatch-free part, and where the third-order term
                             is built the transaction model without the term outside it, with ACT_SKEW3 read back
``latency_skips``            Constant latency through skip frames and consecutive skips
``skip_wrap``                Skips through a whole rotation cycle, the last lane and the wrap, a tone at k*fs/(2M)
``reset_mid``                Reset in mid-traffic, an APB access and lane data in the first clock after reset
``reset_apb``                Reset alone in mid-traffic with an access in flight, an access held through reset and one in
                             the first clock after reset, PRDATA and PSLVERR checked
``rotation_error``           Divider one rotation off after a reset, and a spontaneous divider skip
``lock_timeout``             Lane 0 silent beyond the lock time, then a late lock
``backpressure``             TREADY low for one clock, for many and at random, clipping and silence on the input
``lane_errors``              A late, a lost and a spurious word and a wrong flag on different lanes
``window_reject``            Each reject cause alone, with the window's coefficients unchanged
``host_load_refused``        A load refused by the projection range, then a legal load during traffic
``host_load_edges``          Loads at the range limits and the rounding points of tau2 and tau3, every entry read back
``apb_errors``               Unmapped, misaligned and out-of-range accesses, read-only writes, illegal values, PSTRB
``random_mix``               Random input, PERIOD and PHASE, lane faults, TREADY stretches, register traffic, host loads
                             and a reset in mid-traffic, on a fixed seed
``loop_tone``                Convergence on a tone with intervention on, every window's coefficients read back
``loop_silence_clip``        Silence, clipping, silence mid-convergence, then a tone that converges again
``loop_still_long``          A tone for 10 windows, then 50 windows of silence and 50 of full-scale clipping, every
                             active and snapshot entry read after every swap
``loop_sums``                Offset and gain mismatch on a steady tone, sums of offsets and gains never change
``loop_freeze``              Snapshot, freeze, residue rise and a host load under freeze
``loop_rollback``            A drifting input whose residue grows, rolled back to the snapshot
``loop_growth_gradual``      Input skews that run away by 1.2 per window with the supervisor fields at reset, a rollback
                             required
``loop_growth_slow``         Input skews that grow by 1.05 per window from nothing after convergence, followed with no
                             rollback while the snapshot keeps a bank from before the growth, then skews past the store's
                             range, where the saturation run rolls back to the loaded snapshot
``loop_growth_snapshot``     Input skews that run away by 1.13 per window with the supervisor fields at reset, no
                             snapshot from the window in which they have grown fourfold, and every rollback from
                             there on, also of the saturation run, back to the snapshot held at that window
``loop_growth_climb``        Input skews that run away by 1.06 per window for 140 windows with the supervisor fields at
                             reset, the checks of ``loop_growth_snapshot``, a growth whose windows climb but do not rise
``loop_rollback_drift``      Input skews that run away by 1.2 per window until a rollback, then stop and drift slowly,
                             no snapshot while they grow, a snapshot again within the snapshot guard and one good run,
                             and the skews following the drift
``loop_rollback_load``       The same growth and rollback, FREEZE during the snapshot guard and a host load under FREEZE
                             that ends it, and a snapshot in the first good run after the load, judged from DIAG_RESIDUE
                             with either sign of the unread direction product
``loop_starved_rate``        Silence in every window, then in every window of one rate, so that rate is left out after
                             HOLD_LIMIT misses and the loops converge on the other two, every loop held at HOLD_LIMIT 0,
                             then another rate starved with a valid entry and a skew step that the loops follow
``loop_snapshots``           Tone, a 20 dB level drop, back, then low-passed noise, snapshots in every phase
``loop_step_range``          Convergence at both ends of the legal SKEW_SHIFT range and a write of 0 refused
``loop_noise_spread``        Low-passed noise after a tone, skew spread and gear
``loop_burst``               Wideband input, a tone burst and wideband again with the steps of gear 8, gear and
                             rollbacks
``loop_stationary``          A tone near k*fs/M that drifts by half a cycle per window, then a sinusoid
``loop_tone_period``         A -20 dBFS tone stationary at PERIOD, whose bias the skip dither barely turns
``loop_tone_half``           A -20 dBFS tone that drifts by half a cycle per window at PERIOD and at PERIOD/2, the tone
                             that two periods cannot separate
``loop_tone_creep``          A -20 dBFS tone near fs/M that creeps by 0.05 cycle per window, which the update direction
                             and the residue read as drift
``loop_tone_start``          A -20 dBFS tone at fs/16 (fs/M at smaller M) that joins the sinusoid in the middle of a
                             measured window, so that window holds half its rotation cycles
``loop_tone_bins``           -20 dBFS tones exactly at fs/M and at the largest k*fs/M inside 0.88 Nyquist
``loop_tone_midbins``        -20 dBFS tones exactly at fs/(2M) and at the largest odd k*fs/(2M) inside 0.88 Nyquist, after
                             convergence rather than from reset as in ``loop_spur_tone``
``loop_noise_converged``     Low-passed noise after a tone at 0.2966 fs with M*PERIOD = L/4, GEAR_RUN 2 and
                             AGREE_SHIFT 3, the skew spread at the end of the noise no larger than when it starts, and
                             no larger than with no correction in any window (design review, row B2)
``loop_stationary_late``     A -20 dBFS tone stationary at PERIOD after 15 windows on a tone at 0.2966 fs, with every
                             register but LOG2_L and LOG2_PERIOD at reset (design review, rows B4 and E1)
``loop_rates_left_out``      The run of ``loop_stationary_late`` with the tone at fs/M - fs/(M^2*PERIOD), which at
                             M = 2 lies near fs/2 and rejects windows with S <= 0 at one rate at (2, 12) and at two at
                             (2, 14) (design review, rows B4 and H1)
``loop_bin_skew_only``       A -20 dBFS tone at 3*fs/M after a tone at 0.37 fs, with only the skew loop and
                             intervention enabled and M*PERIOD = L/4
``loop_noise_then_step``     Six windows of low-passed noise after a converged tone, then the tone again with a 0.002 Ts
                             skew step that the skews must follow (design review, R1)
``loop_level_drop``          A converged tone that drops 13 dB, then a skew step that must be followed while offsets and
                             gains keep converging (design review, R2)
``loop_noise_same_level``    Low-passed noise after a tone at amplitude 0.2, at the same derivative exponent, the skew
                             spread held as in ``loop_noise_converged`` (design review, R3)
``loop_tone_creep_full``     The creeping tone of ``loop_tone_creep`` at -1 dBFS near the bin of the sinusoid, with its
                             checks (design review, R4)
``loop_noise_small_step``    ``loop_noise_then_step`` with a 0.001 Ts step and 40 windows of the tone to follow it
``loop_noise_long_step``     ``loop_noise_then_step`` with 24 windows of noise, so KREF falls while the noise plays
                             (design review, S6)
``loop_noise_equal_power``   Noise at 0.3 of full scale rms after a tone at 0.4 of full scale, the same power, with the
                             checks of ``loop_noise_converged`` (design review, S7 to S10)
``loop_noise_load``          A host load of the array's skews in the middle of the noise of ``loop_noise_converged``,
                             no set after it further than with no correction (design review, S11)
``loop_level_small_step``    ``loop_level_drop`` with a 0.001 Ts step and 40 windows to follow it
``loop_tone_creep_quarter``  A -1 dBFS tone creeping by 0.05 cycle per window near fs/4, with the checks of the
                             ``loop_tone_*`` cases
``loop_spur_reset``          -20 dBFS tones stationary and half-drifting at PERIOD from reset, then 40 windows of a
                             -1 dBFS tone at 0.2966 fs, no set further than with no correction and the skews converging
                             on the clean tone
``loop_rates``               PHASE at or above the shorter periods and a LOG2_PERIOD write during the run
``loop_deriv``               A tone at fs/8 at several phases, the derivative sum positive in every window
``loop_host_write``          Host loads of skews while the loop adapts
``loop_spur_tone``           A tone exactly at k*fs/(2M)
``loop_am_carriers``         The three-AM-carrier input of Section 5, intervention on and off, interleaving spurs
``register_readback``        Every read-write register written and read back, every register and array read, a
                             window of 2^11 frames
``store_limits``             Loads at the top of the offset and gain fields and just outside their inner half refused,
                             a load at the limits of the inner half from which both loops move, then one sub-ADC's
                             offset and another's gain driven to the top of the store, where updates are held by
                             saturation and halving steps carry the bank value into its saturation
``clip_long_window``         Every sample clipped through a window of 2^14 frames with CLIP_MAX at its largest value
``clip_early_rail``          Every sample clipped with intervention on at L = 2^10 and CLIP_MAX at M*L - 1 and M*L, so
                             counting the early-terminated rail words decides the rejection
===========================  ===========================================================================================

The ``loop_tone_*`` cases play, after convergence, a tone that the loops must not follow, and share one run.
A skip-aligned sinusoid converges for 12 windows on an array with skews only, the bad input plays for 12 windows, and
the sinusoid returns with the input skews stepped by 0.002 Ts from its second window. Over the bad windows no offset
or gain entry may move by more than 1 LSB, and no set of skews may lie further from the array's skews than the
furthest of the last three converged sets. The worst interleaving spur of the sinusoid on the bank that the bad input
leaves may exceed the worst of the last three converged windows by at most 1 dB. The skews must then close three
quarters of their distance to the stepped skews within 11 windows, which no stalled loop does. Silence and full-scale
clipping after convergence are covered by ``loop_silence_clip`` and ``loop_still_long``.

Each skip breaks one pair, and the product of a broken pair carries the term of a tone at twice its frequency. A tone
therefore biases the skew estimate of a window by an amount that changes with the skip dither, and at M = 2 the bias
can reach the whole skew error. Cases whose premise is a small skew residue on a tone (``loop_freeze``,
``loop_step_range`` and ``loop_burst``) use a tone at an odd multiple of fs/512. With M*PERIOD = L = 2^10 the skips
of every rate lie a multiple of 256 samples apart, so every broken pair meets that term at one phase, every
correlator loses the same products and the tone leaves no bias.

Some loop cases fail on the RTL as it stands. Their result lines are listed in ``dv/tests/known_issues.txt`` with
the properties that fail and the reason for each, so ``make test`` reports them as known issues while they fail in
those properties and in nothing else. At (16, 10) the ``loop_tone_*`` cases other than ``loop_tone_start``, and
``loop_tone_period`` at (2, 14), fail only their spur check, on the bank that the last converged window decides
before the bad input. ``loop_tone_start`` fails at (16, 12), (16, 10) and (16, 14), and ``loop_stationary`` at
(16, 10) and (2, 14), where its tones play from reset. The cases of the reviews of the precision watch (design
review, Sections 13 and 14) fail where the known-issue list says: ``loop_level_drop`` and ``loop_level_small_step``
everywhere, ``loop_noise_then_step`` at (16, 14), ``loop_noise_same_level`` at M = 2 and 4,
``loop_noise_equal_power`` at M = 2 to 8, ``loop_noise_load`` everywhere, ``loop_tone_creep_full`` at M = 4 to 16,
``loop_tone_creep_quarter`` everywhere but (4, 12), and ``loop_spur_reset`` at (16, 10), (2, 12) and (2, 14).
``loop_growth_climb`` fails at (4, 12), (8, 12), (16, 12), (16, 10), (16, 14) and (2, 14) on the model and the RTL
alike, because the growth orders no rollback there and, once the skews are far past the store's range, good runs take
snapshots from within it. ``loop_rates`` fails at (2, 14), whose part has small skews that the loop has mostly
corrected by the window that the case reads. No other top-level case is listed.

4 Unit tests and proofs
=======================

The capture unit test drives capture and the scheduler from a behavioural lane model and checks every released frame
against expectations computed from the specification, across the three skip periods. The datapath unit test drives the
four datapath units with random frames, descriptors and coefficient banks and compares every sample with integer sums
of the specification's equations, the third-order terms included where the build has them. Its banks hold tau over
the whole store range, near zero and at the field limits, its rotation runs held, stepped by skips and random, and
its bank swaps fall inside the filter reach. The register unit test covers the whole map, legality, PSTRB, status and
interrupt, counters, host loads and the registered APB response through reset, and at (2, 14) the readback of tau3 at
ACT_SKEW3 on both sides of the swap clock. The correlator, solver, offset and gain, and
supervisor unit tests compare every window result with Python references built on the model's arithmetic or written
from the specification.

``make test`` also runs four Python checks, each with a result line of its own. The table below lists them.

======================  ================================  ==============================================================
Result                  Script                            Checks
======================  ================================  ==============================================================
``py_filters``          ``dv/tests/test_filters.py``      Filter package against each filter's bound and the shared
                                                          noise budget of the specification, Section 6.5, at the
                                                          14-bit pairs with the third-order term over eight seeds,
                                                          with the figure without the term reported
``py_model``            ``dv/model/test_model.py``        Transaction model's formats, products, solver, loops,
                                                          supervisor and register rules against worked values, and
                                                          its main path against a per-sample implementation
``py_float_model``      ``dv/tests/test_float_model.py``  Floating-point model's tables, ideal filters, multiplier,
                        ``--group model``                 SNDR yardstick, skip schedule, loop rules and short loop runs
``py_float_package``    ``dv/tests/test_float_model.py``  Correction with the filter package against ideal filters at
                        ``--group package``               every configuration and the 14-bit pairs with the term, and
                                                          noise-free parts with and without the term
======================  ================================  ==============================================================

``make formal`` runs the proofs, each with a time limit of 10 minutes (15 minutes for the store). The capture proof is
unbounded. At M = 4 and N = 8, any word on any lane in any clock after lock is delivered exactly once, at its frame
and position, with the right tag and marks, under free skip decisions, lane errors and resets. The scheduler proof
shows by k-induction of depth 8 that the bank bit changes only at the swap frame, that the decision, swap and sampling
events fall on the frames of the specification, and that skips follow the period, phase and rate of each window. The
capture proof runs at N = 8 because N = 12 did not converge within five minutes.

The store proofs take the coefficient store at M = 4 and N = 10 with free loop updates that sum to zero or hold an
entry at a saturation limit, and close by k-induction of depth 2. Each group of properties is a task of its own. The
skews of the store and of the snapshot sum to zero in every clock (``store_zero_sum``). An ordered loop whose
candidates stay in range moves every entry by exactly its update, and a loop with a candidate out of range moves no
entry, so updates saturate and never wrap. A host load is carried out only with the sums of the staged offsets and
gains inside their limits (``store_whole``). Loop updates keep the sum of the offsets and the sum of the gains
(``store_offset_sum`` and ``store_gain_sum``). A verdict that applies nothing, as for a frozen window, changes neither
the store nor the snapshot, a rollback restores the snapshot and a snapshot copies the store (``store_freeze``).
``store_update`` feeds the store from the solver at M = 2 and is a bounded proof of depth 16 over one window of free
correlator sums. The update is ready within M(M/2 + 1) + 10 clocks of the latched window and sums to zero unless an
entry is at a saturation limit. ``capture_cover``, ``sched_cover`` and ``store_cover`` show that the events the
properties depend on are reached.

The supervisor proof takes the supervisor at M = 2 and N = 10 and closes by k-induction of depth 4. No snapshot is
taken while the snapshot guard is on and REF lies above SNAP_RES shifted left by REF_FRAC + 1, compared at full
width, the guard turns on exactly at a rollback with its count at zero and off only at a snapshot, a carried-out load
or its limit, a snapshot records REF rounded up, the count steps by exactly the watched windows that do not climb, and
every valid precision level stays at or below (2^32 - 1) << REF_FRAC. A decision comes at least 8 clocks after the last
decision or carried-out load and after the last change of the window settings, RES, k, the direction flag, the
distance G and its flag against the size, and the offset and gain norms, as in the block. A carried-out load comes at least 4 clocks after the last decision or load. The
settings that the register file enforces hold, and every other input is free. The induction closes because the proof
also asserts that every compare pipeline register fed by these sources alone holds the value computed from them once
they have been stable for as many clocks as it lies stages behind them, up to the seven stages of the raised gear.
``supervisor_cover`` reaches the guard's events within depth 100, with Yices, because Bitwuzla did not finish within
the time limit.

5 Loop targets at full length
=============================

``make targets`` measures the loop targets of the requirements outside CI, at L = 2^13 and the register reset values
(intervention is switched off in one spur run), in two parts. ``make targets-model`` runs the transaction model alone
over the Monte Carlo breadth: parts 1 and 2 with nine tones evenly spread up to 0.44 fs at M = 8 and 16, low-passed
noise for 800 windows, and the ``am_carriers`` and ``still`` cases below. Its figures are the design's, because the
RTL output is bit-exact with the model. Every sinusoid and noise run is repeated in the floating-point model with
ideal filters, and that figure is reported beside the model's. ``make targets-rtl`` runs the subset in the table
below on the RTL, with every beat, read and skip request compared bit for bit with the transaction model. A part is
one draw of the sub-ADC array (skews of standard deviation 0.01 Ts, offset and gain errors, and input noise that
limits the ENOB to 11 bits), the same draw as the floating-point model's part of that number. ``make targets-float``
runs the floating-point model's own full-length checks (tone bursts, stationary tones and the C2 sweep besides the
sinusoids and noise) and is not part of ``make targets``.

=================  ======  ==========================================================================================
Case               M       Input and length
=================  ======  ==========================================================================================
``sine``           8, 16   Parts 1 and 2, each with tones at 0.1467, 0.2444, 0.3422 and 0.44 fs at -1 dBFS, 100
                           windows from reset
``noise``          8, 16   Part 1, noise of 0.2 full scale rms low-passed to 0.88 pi with a fresh realization in
                           every window, 600 windows from reset
``am_carriers``    2       Part 1, carriers at 373, 307 and 139 pi/512 of amplitude 0.2 full scale each, modulated to
                           a depth of 0.5 by cosines at 19, 22 and 27 fs/8192 with phases drawn from the seed,
                           intervention on and off in separate runs, 40 windows each
``still``          8, 16   The ``loop_still_long`` case at L = 2^13
=================  ======  ==========================================================================================

The figures are taken from the logged beats as the floating-point model takes them from its own output. Without a log,
``check_long.py`` takes them from the model's output at the specified latency and from its predicted reads. The SNDR
of a sinusoid run is computed over each window's measured frames with a Blackman-Harris window, and the settling cycle
is the first window from which every later window stays within 1 dB of the mean of the last ten. A noise run computes
the SNDR against the exact input at the mean skew in every fifth window and in the last one, averages it over blocks
of 50 windows, and settles at the first block from which every block is within 1 dB of the last. The spur figure is the
worst interleaving spur at k*fs/M plus or minus a carrier over the 1024 frames before the last swap, in the output less
its fit to the output corrected with the true coefficients, relative to that carrier, each taken over 16 bins either
side of its line with a Blackman-Harris window, as in ``loop_am_carriers``. Spurs are 25 dB down when this figure is at
most -25 dBc, 25 dB below their carrier. The same figure of the capture values is reported beside it as the level before
calibration. The stillness figure is the largest change of any ACT or SNAP skew, offset or gain entry over the silent
windows, and over the clipped ones, each span starting with the reads of the window before it.

A run fails when a step crashes, exceeds its time limit or differs from the model, and each run ends in a result line
as a CI case does. Each target gets a result line of its own (``targets_model_*`` or ``targets_rtl_*``), which fails
when the target is missed, and ``figures.txt`` gives the figure beside the target. Scenario files of these lengths
reach 570 MB, so ``gen_long.py`` writes them one block of clocks at a time with the lane words of every clock beside
them, and ``check_long.py`` holds the beats in arrays. The scenario self-check of ``gen.py`` is not run on them. The
testbench's checksum of every clock's lane words and the divider model's check of every skip request stand in for it.

Some targets are missed by the design as it stands. Their result lines are listed in ``dv/tests/known_issues.txt``
with the category ``target`` and the reason for each: the sinusoid settling at M = 8 and 16 on the model and on the RTL
(``targets_model_sine_settling_*`` and ``targets_rtl_sine_settling_*``), the mean sinusoid SNDR of the RTL subset at
M = 16 (``targets_rtl_sine_mean_16``) and the full-length checks of ``make targets-float`` (``targets_float``, which
lists each missed check by name).

``make decision`` runs the decision table of the skip schedule and its guard in the floating-point model
(``dv/model/decision_table.py`` with the inputs of ``dv/model/decision_inputs.py``), outside CI. Each candidate is a
set of loop settings of the model. Good inputs are the sinusoids and noise of ``targets-model``. Bad inputs are played
for 50 windows after a converged start on a -1 dBFS tone: tones stationary or drifting at the skip period near fs/M,
the C2 sweep, a tone that starts in the middle of a window, tones exactly at k*fs/M and k*fs/2M, silence, clipping and
a change from a tone to wideband noise, at M = 2, 4, 8 and 16 and L = 2^10, 2^13 and 2^16. A bad input passes when
no offset or gain moves by more than 1 LSB, the skews stay within their converged spread, the worst interleaving spur
of a fixed probe record rises by at most 1 dB and the probe SNDR is back within 40 windows of a good input. Without
options it runs the whole grid, which has not been run in full. The table recorded in the design review was run on a
stated subset in about 210 CPU minutes. ``dv/model/decision_runs.py`` runs the same bad inputs on the transaction model.

6 Coverage
==========

6.1 Measurement
---------------

The top-level testbench of every configuration is built with Verilator's line and user coverage, and the one build
serves both ``make test`` and ``make coverage``. Every case writes its own coverage data file beside its log.
``make coverage`` runs the top-level cases, merges the data files of every case at every configuration with
``verilator_coverage`` and judges three figures, each reported as a result line (``coverage_lines``,
``coverage_branches`` and ``coverage_points``). A data file that is missing or cannot be read fails all three.

Only the files in ``rtl/`` are measured. The testbench and the checkers are built without line coverage. The register
unit testbench is built with the coverage options of the top level and its data is merged with the top-level data,
because only it presets the event counters near their saturation. The other unit testbenches are built without
coverage and add nothing to the figures. Verilator places a point on each procedural block, on each arm of an if,
else-if or case statement and on each arm of a conditional operator, and every point lists the source lines that it
covers. A continuous assignment without a conditional operator carries no point, so its line is in neither figure.
Points of every instance and configuration are merged by their source position, and code in a generate branch that no
tested configuration elaborates has no point at all. The table below gives how each figure is counted.

============  ====================================================  ===============================================
Figure        Counted unit                                          Hit when
============  ====================================================  ===============================================
Lines         A source line listed by at least one point            Every point that lists the line was hit
Branch arms   A point of an if, else, else-if, case item or         The point was hit
              conditional operator arm
Cover points  A cover property or covergroup bin of the test plan   The point was hit at least once
============  ====================================================  ===============================================

Lines and branch arms must each reach 90% after exclusions, and every cover point must be hit in some case at some
configuration.

6.2 Exclusions
--------------

``dv/coverage/exclusions.txt`` lists every excluded point with its reason. An entry names a file, the kind of point and
the text of the line that the point starts on, or the header of a function whose body is excluded whole. An entry that
matches no point fails the check, so an exclusion cannot outlive its code. Code is excluded only where the elaboration
or the specification makes it unreachable, never because no case reaches it. Two groups are listed. The constant
functions of the filters, the carry-save trees and the range bounds are evaluated by the compiler for parameters and
never run in simulation. The SKEW_SHIFT_MAX arm of the solver's step limit is never selected, because the gear only
rises while SKEW_SHIFT + gear < SKEW_SHIFT_MAX and any STEP change returns it to zero (interface specification,
Section 10.2).

6.3 Cover points
----------------

The cover points are placed in ``dv/checkers/skw_cover.sv``, which is bound to ``skw_top`` in every top-level build.
Each is a ``cover property`` except the register accesses, which are the bins of one covergroup. There are 52 cover
properties and 50 bins (14 for writes and 36 for reads, one for each register or array of the map that allows the
access), 102 points in all. A point that a build cannot reach (the third-order points without the term, and the
unlisted ACT_SKEW3 with it) is hit at the other builds. The table below lists them.

===========================  ====================================================================  ===============
Name                         A hit shows                                                           Measured at
===========================  ====================================================================  ===============
``skip_last_lane``           A skip frame whose waiting sub-ADC sits on the last lane, so the      Capture output
                             rotation wraps to 0
``skip_consecutive``         Two skip frames in a row                                              Capture output
``skip_rate_*``              A skip frame in a window of rate 0, 1 and 2 of the three-rate cycle,  Capture output
                             one point each
``tone_half_bin``            64 frame pairs in a row whose samples negate within 2^(N-5) LSB at a  Capture output
                             level of at least 2^(N-3) LSB, which a tone at an odd multiple of
                             fs/(2M) produces
``lock_timeout``             LOCK_TIMEOUT raised                                                   Capture
``lock_after_timeout``       Lock after LOCK_TIMEOUT                                               Capture
``missing_word``             A missing lane word                                                   Capture
``missing_group_*``          A missing word of a sub-ADC in lane group 0 and in lane group 1, one  Capture marks
                             point each
``early_termination_error``  An early-termination error                                            Capture
``rotation_error``           A rotation error                                                      Capture
``overflow_tready_low``      TREADY low under a pending beat, followed by a discarded frame        Output stage
``window_l_min``             A decision of a window with L = 2^10                                  Supervisor
``window_l_other``           A decision of a window with a longer L                                Supervisor
``reject_*``                 Each of the six reject causes in the DIAG_CAUSE of a decision, one    Supervisor
                             point each
``hold_*``                   Each of the three hold causes in the DIAG_CAUSE of a decision, one    Supervisor
                             point each
``rate_left_out``            An accepted window with intervention whose check leaves out exactly   Supervisor
                             one other rate
``nothing_compared``         An accepted window with intervention whose check leaves out both      Supervisor
                             other rates
``left_out_valid_entry``     An accepted window with intervention whose check leaves out a rate    Supervisor
                             that holds a valid entry
``starved_hold``             A loop held at HOLD_LIMIT 0 while the miss count of another rate is   Supervisor
                             not zero
``miss_count_full``          A rejected window whose rate's miss count is already at 15            Supervisor
``starved_return``           An accepted window of a rate whose miss count is at least HOLD_LIMIT  Supervisor
                             and not zero
``rollback``                 A rollback carried out                                                Store
``snapshot``                 A snapshot taken                                                      Supervisor
``gear_rise``                The gear grows at a decision                                          Supervisor
``climb_window``             An applied skew update in a climb window that is not a rise window    Supervisor
``saturation_rollback``      A rollback ordered by the saturation run                              Supervisor
``gear_return``              The gear returns to 0 from a higher gear                              Supervisor
``saturate``                 An update held by saturation (SATURATE)                               Store
``saturate_*``               An update of the skew, offset or gain store leaving its range at a    Store
                             decision, one point each
``load_done``                A host load carried out                                               Store
``load_refused``             A host load refused                                                   Store
``load_refused_*_sum``       A host load refused by the offset sum or by the gain sum alone, with  Store
                             every projected skew in range, one point each
``bank_swap``                The bank bit toggling at a swap frame                                 Scheduler
``third_order_build``        A beat after a bank swap in a build with the third-order term         Output
``tau3_readback``            A non-zero ACT_SKEW3 read in a build with the term                    APB
``tau3_unlisted``            An ACT_SKEW3 read answered with PSLVERR in a build without the term   APB
``act_read_at_swap``         An ACT read whose setup clock is the swap clock                       APB, scheduler
``act_read_before_swap``     An ACT read whose setup clock is the clock before the swap clock      APB, scheduler
``apb_held_through_reset``   An access whose setup phase falls in reset, completed after it        APB
``written.*``                Each writable register written without PSLVERR, any entry of an       APB
                             array, one bin each
``read.*``                   Each readable register read without PSLVERR, any entry of an array,   APB
                             one bin each
===========================  ====================================================================  ===============

6.4 Results
-----------

The figures below come from ``make coverage`` over the 63 top-level cases at the seven configurations and the
register unit test at four.

============  ===========================  ===========================
Figure        Before exclusions            After exclusions
============  ===========================  ===========================
Lines         91.7% (1843 of 2009)         99.7% (1844 of 1850)
Branch arms   96.5% (661 of 685)           99.7% (661 of 663)
Cover points  102 of 102                   102 of 102
============  ===========================  ===========================

Six lines and two branch arms are left unhit after the exclusions and are not excluded. Two are the bodies of delay
loops in ``skw_coarse_corr`` that run only where the cross term of the third-order stage is shorter than the hc path
by more than one stage, which no built configuration is. Two are the limit of the supervisor's REF level to 32 bits,
which no case reaches because REF never comes near 2^47 in a window, and which the supervisor proof of
``make formal`` covers because its residues are free. The last two are the zero sign of an offset or gain update
entry in the precision watch of ``skw_og_loop``, because no top-level case gives an update entry of exactly zero. The saturation of the event
counters is reached only by the register unit test, from counters that it presets to just below 2^32 - 1. Verilator
does not count an if arm that ends in a ``return`` inside a function, so the solver's ``saturate`` function returns
once, at its end.

7 Netlist checks
================

``make netlist`` checks the synthesized netlist outside CI. The netlist of (2, 12) comes from the stock
synthesis step of the OpenROAD flow, in the folder that ``make synth`` uses, and is simulated in Icarus with the ASAP7
cell models, whose flip-flops are UDP tables that keep unknown values. The simulation has zero delay and no SDF is
annotated, so it does not check timing. The top-level testbench uses a parameterized class, which Icarus does not
compile, so ``dv/netlist/`` holds a testbench of its own. It is built once per run, and the plusarg ``+check=reset``
selects the reset check and ``+check=replay`` the replay of one case.

The reset check holds every input unknown for 8 clocks with the clock running, then holds ``rst_ni`` low for 5
clocks with the other inputs idle and releases it between edges. PREADY, TVALID, the skip request and the interrupt
must be low from the clock of the assertion until the first clock out of reset, and these four and PSLVERR must be
known in every clock after it. A read of ID set up in the first clock out of reset must complete in the next clock with
the ID value. The lanes then lock, and TVALID must rise at the latency of the interface specification, Section 7.2,
with TDATA and TUSER known in every beat. A reset in mid-traffic repeats these checks with a read whose setup falls in
reset. TDATA and TUSER may be unknown while TVALID is low, and PRDATA outside the completing clock of an access, because
the specification defines them only there.

The replay reads the scenario file of a top-level case, drives the netlist by the array, divider and APB rules of the
top-level testbench, compares the same lane checksum in every clock and writes the same log, which ``check.py``
compares with the transaction model. Scenarios with lane or divider faults are refused. Every case named in
``NETLIST_CASES`` is replayed. The default cases are ``host_load``, which has host-loaded skews, no skips and no loop
adaptation, and ``latency_skips``, whose skips, down to one in every frame, exercise the skip request, the rotation
and the early-terminated words on the netlist.

The table below gives the results at (2, 12) from the last run, on the RTL of release 1.0, on a shared machine of
eight cores, with both default cases.

=================  ==============  ==========================================================================
Step               Time            Result
=================  ==============  ==========================================================================
Synthesis          7 min           90,988 cells, the netlist of ``make synth`` at (2, 12)
Reset              14 s            Pass, 228 clocks
``host_load``      3.2 min         Pass, 2,425 beats, 19 APB accesses and the interrupt equal to the model
``latency_skips``  2.6 min         Pass, 2,705 beats, 961 skips, 9 APB accesses equal to the model,
                                   one of them a read whose value the model leaves open
=================  ==============  ==========================================================================

At (2, 14), with the third-order term, the snapshot guard and the filter sums written as one module,
``make netlist NETLIST_CONFIG=2_14`` ran in 21 minutes, 8 of them in synthesis. It left reset with every control output
known within 232 clocks, and ``latency_skips`` matched the model in every beat, skip and APB access. ``host_load``
matched in all 2,423 beats, but the STATUS read after the first decision returned WIN_REJECT unknown, so the run
fails. The unknown comes from flops of the offset and gain statistics that have no reset and whose first measured
frame clears them through gates that the cell models do not resolve. The same testbench on the elaborated RTL
(``make netlist-rtl NETLIST_CONFIG=2_14``) passes both cases. The failure is listed among the known issues.

The reset check takes the latency it waits for from the checker's table of Section 7.2 of the specification
(``dv/model/check.py``), which ``dv/netlist/run.sh`` passes as ``+latency``.

``make netlist-rtl`` runs the same checks on the RTL as Yosys elaborates and writes it, with no synthesis. Its
flip-flops are behavioural and an unknown value takes the branch that the RTL gives it, so a pass there shows that the
testbench works and not that the netlist leaves reset with its outputs known. On the RTL of release 1.0 at (2, 12) it
passes the reset check and both default cases, in 2.3 minutes on one core.

8 Planted faults
================

``make mutants`` checks that the unit testbenches catch one-line faults in the RTL. The faults are kept in
``dv/mutants/mutants.tsv``, whose header states that they are deliberate test bugs. Each row gives the unit, the class
of the line, the file and line number, the old and the new text, the unit testbench that must catch the fault and,
where one is granted, a waiver reason. ``scripts/run_mutants.sh`` applies each row to a copy of the repository, never
to the design in place, checks that the copy elaborates in Verilator at the configuration of the row's test ((4, 12)
unless the row names one), and runs the row's unit testbench on it there. A row is killed when its test fails. A
testbench that does not build on the copy, for example on a Verilator width or range warning that the unit builds
treat as an error, ends its run script with status 3 and is reported as a build error, not a kill. A survivor without
a waiver fails the run, and so does a row whose copy does not build, whose line cannot be found or whose test runs past
15 minutes. A row whose line has moved is found again by its text when that text occurs once in its file.

``scripts/draw_mutants.sh`` draws the lines of one unit's files with ``shuf`` on a fixed random source per unit and
class, from the lines that carry an operator of its fixed list, and gives each line the fault of the first operator of
the list found on it (for example ``==`` to ``!=``, ``&&`` to ``||`` or ``1'b1`` to ``1'b0``). A line that holds a
branch or names a valid, ready, enable, state, count, lock, skip, bank, rotation, swap or error signal is a control
line, and any other a data line. Each class is drawn to its own count. Rows are only appended, and a later draw with
``DRAW_SINCE`` set takes only the lines added since that revision. A row leaves the table only when its copy does not
build or its line is gone.

The table holds 42 rows, 19 on control lines and 23 on data lines. The rows M44 to M51 were drawn with
``DRAW_SINCE`` on the lines of the third-order term in the coarse, fine and store units, and M43 and M46 of that draw
left the table because their copies stop at an elaboration check. M45 left it because the testbench does not build
on its copy. The draw passes over elaboration checks, lines of parameters and literals alone (other than the
parameters of an instance) and lines that already carry a row, and a second draw on the same lines gave M53 in the
coarse unit and M55 in the fine unit, both killed. M52 and M54 of that draw left the table because the testbench does
not build on their copies. Two rows are waived as equivalent with their
reasons, M02 and M50, and three, M44, M47 and M48, change only elaboration constants and are proved equivalent by
``make mutants-equiv`` (``scripts/equiv_mutants.sh``), which shows with Yosys's equivalence checker that the unit of
the copy equals the unit of the design, flattened, at the configuration of the row's test or at the one its reason
names. eqy's partitioning did not
finish on these units within 15 minutes, so the proof uses Yosys's ``equiv_make``, ``equiv_simple`` and
``equiv_induct`` directly. The table below gives the rows by unit and the unit testbench that must catch them.

===============  =======  ====  ==========================================
Unit             Control  Data  Unit testbench
===============  =======  ====  ==========================================
``capture``      3        1     Capture
``sched``        2        1     Capture
``og_cal``       1        2     Datapath
``coarse_corr``  0        4     Datapath, at (2, 14) for the third-order rows
``fine_corr``    0        4     Datapath, at (16, 14) or (2, 14) for the third-order rows
``output``       2        1     Datapath
``coef_store``   2        4     Registers, at (2, 14) for two third-order rows
``regfile``      2        1     Registers
``corr_bank``    1        1     Correlator
``og_loop``      1        1     Offset and gain
``solver``       1        1     Solver
``supervisor``   4        2     Supervisor
===============  =======  ====  ==========================================

The outcome of each row is printed by ``make mutants`` and is not recorded in this plan.

9 Not yet covered
=================

The loop targets are measured on the RTL for the subset of Section 5 only, and on the transaction and floating-point
models for the two parts of Section 5 only.
