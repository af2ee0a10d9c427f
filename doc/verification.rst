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

2 Environment
=============

The table below lists the parts of the environment.

=============================  =========================================================================================
Part                           Contents
=============================  =========================================================================================
``dv/model/stimulus.py``       Analog input per sampling instant (skews, offsets, gains, 11-bit ENOB noise), expected
                               skip schedule, lane and divider faults, APB sequences, TREADY patterns
``dv/model/skw_model*.py``     Bit-accurate transaction model of the whole block, calibration loop included
``dv/model/check.py``          Comparison of a simulation log with the model, case properties, SNDR and SFDR reports
``dv/model/float_model.py``    Floating-point correction, estimation and loop, FFT-based SNDR, SFDR and spur levels
``dv/model/loop_study.py``     Loop target runs of the floating-point model (sinusoid sweep, noise, burst, C2 sweep)
``dv/tb/``                     Top-level testbench with the sub-ADC array and ring divider models, APB4 driver, stream
                               sink and protocol checkers
``dv/checkers/``               Design checkers bound into every simulation
``dv/unit/``                   Unit testbenches of capture with the scheduler, the datapath, the registers, the
                               correlator bank, the solver, the offset and gain loops and the supervisor
``formal/``                    SymbiYosys proofs of the re-sequencer, the scheduler and the coefficient store
``dv/mutants/mutants.tsv``     Planted one-line faults and the test that must catch each
=============================  =========================================================================================

The sub-ADC array model quantizes the analog value of each sampling instant, follows the divider model's rotation,
which the divider takes from the block's own skip requests, drops the unresolved bits and raises the flags of the
early-terminated samples, and places each word on its lane in its specified clock. Python computes the same lane words
with the same rule, and the testbench compares a checksum of every clock's lane words with the one in the scenario.

3 Top-level cases
=================

Each case below runs at every built configuration under ``make test`` and is compared beat by beat, read by read and
skip request by skip request with the model. Loop cases use windows of 2^10 frames and a few tens of windows, so the
window counts of the requirements and the review are scaled down, and each case file states its scaling.

========================  ===========================================================================================
Case                      Purpose
========================  ===========================================================================================
``host_load``             True skews, offsets and gains loaded by the host, SNDR before and after the swap
``latency_skips``         Constant latency through skip frames and consecutive skips
``skip_wrap``             Skips through a whole rotation cycle, the last lane and the wrap, a tone at k*fs/(2M)
``reset_mid``             Reset in mid-traffic, an APB access and lane data in the first clock after reset
``reset_apb``             Reset alone in mid-traffic with an access in flight, an access held through reset and one in
                          the first clock after reset, PRDATA and PSLVERR checked
``rotation_error``        Divider one rotation off after a reset, and a spontaneous divider skip
``lock_timeout``          Lane 0 silent beyond the lock time, then a late lock
``backpressure``          TREADY low for one clock, for many and at random, clipping and silence on the input
``lane_errors``           A late, a lost and a spurious word and a wrong flag on different lanes
``window_reject``         Each reject cause alone, with the window's coefficients unchanged
``host_load_refused``     A load refused by the projection range, then a legal load during traffic
``apb_errors``            Unmapped, misaligned and out-of-range accesses, read-only writes, illegal values, PSTRB
``random_mix``            Random input, PERIOD and PHASE, lane faults, TREADY stretches, register traffic, host loads
                          and a reset in mid-traffic, on a fixed seed
``loop_tone``             Convergence on a tone with intervention on, every window's coefficients read back
``loop_silence_clip``     Silence, clipping, silence mid-convergence, then a tone that converges again
``loop_sums``             Offset and gain mismatch on a steady tone, sums of offsets and gains never change
``loop_freeze``           Snapshot, freeze, residue rise and a host load under freeze
``loop_rollback``         A drifting input whose residue grows, rolled back to the snapshot
``loop_snapshots``        Tone, a 20 dB level drop, back, then low-passed noise, snapshots in every phase
``loop_step_range``       Convergence at both ends of the legal SKEW_SHIFT range and a write of 0 refused
``loop_noise_spread``     Low-passed noise after a tone, skew spread and gear
``loop_burst``            Wideband input, a tone burst and wideband again, gear and rollbacks
``loop_stationary``       A tone near k*fs/M that drifts by half a cycle per window, then a sinusoid
``loop_rates``            PHASE at or above the shorter periods and a LOG2_PERIOD write during the run
``loop_deriv``            A tone at fs/8 at several phases, the derivative sum positive in every window
``loop_host_write``       Host loads of skews while the loop adapts
``loop_spur_tone``        A tone exactly at k*fs/(2M)
``loop_am_carriers``      The three-AM-carrier input, intervention on and off, interleaving spurs
========================  ===========================================================================================

4 Unit tests and proofs
=======================

The capture unit test drives capture and the scheduler from a behavioural lane model and checks every released frame
against expectations computed from the specification, across the three skip periods. The datapath unit test drives the
four datapath units with random frames, descriptors and coefficient banks and compares every sample with integer sums
of the specification's equations. The register unit test covers the whole map, legality, PSTRB, status and interrupt,
counters, host loads and the registered APB response through reset. The correlator, solver, offset and gain, and
supervisor unit tests compare every window result with Python references built on the model's arithmetic or written
from the specification.

``make formal`` runs the proofs. At M = 4 and N = 8, any word on any lane in any clock after lock is delivered exactly
once, at its frame and position, with the right tag and marks, under free skip decisions, lane errors and resets. The
scheduler proof shows by k-induction that the bank bit changes only at the swap frame, that the decision, swap and
sampling events fall on the frames of the specification, and that skips follow the period, phase and rate of each
window. The capture proof runs at N = 8 because N = 12 did not converge within five minutes.

5 Not yet covered
=================

Coverage measurement has not been run. The loop targets of the requirements are measured in the floating-point model
and not yet on the RTL at their full window length.
