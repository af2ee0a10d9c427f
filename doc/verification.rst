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
every skip request, every APB response and the interrupt, and a checker compares them with the simulation log. Where
the model and the RTL disagree, the specification decides which one is fixed. A NumPy floating-point model of the
correction and estimation equations is the yardstick for SNDR, SFDR and skew spur levels.

Every simulation is built with random initial state and run on fixed seeds, with the protocol and design checkers bound
in and a cycle watchdog in the testbench. A failed assertion or watchdog ends the run as a failure.

2 Environment
=============

The table below lists the parts of the environment.

=============================  =========================================================================================
Part                           Contents
=============================  =========================================================================================
``dv/model/stimulus.py``       Sub-ADC array and ring divider at sample level, skews, offsets, gains, 11-bit ENOB noise,
                               early termination, lane timing, lane faults, APB sequences, TREADY patterns
``dv/model/skw_model*.py``     Bit-accurate transaction model of the whole block, calibration loop included
``dv/model/check.py``          Comparison of a simulation log with the model, with SNDR and SFDR reports
``dv/model/float_model.py``    Floating-point correction and estimation, FFT-based SNDR, SFDR and spur levels
``dv/tb/``                     Replay testbench, APB4 driver, stream sink, divider check, protocol checkers
``dv/checkers/``               Design checkers bound into every simulation
``dv/unit/``                   Unit testbenches of capture with the scheduler, of the datapath and of the registers
``formal/``                    SymbiYosys proofs of the re-sequencer and of the bank swap timing
``dv/mutants/mutants.tsv``     Planted one-line faults and the test that must catch each
=============================  =========================================================================================

3 Top-level cases
=================

Each case below runs at every built configuration under ``make test`` and is compared beat by beat with the model.

=====================  ==============================================================================================
Case                   Purpose
=====================  ==============================================================================================
``host_load``          True skews, offsets and gains loaded by the host, SNDR before and after the swap
``latency_skips``      Constant latency through skip frames and consecutive skips
``skip_wrap``          Skips through a whole rotation cycle, the last lane and the wrap, a tone at k*fs/(2M)
``reset_mid``          Reset in mid-traffic, an APB access and lane data in the first clock after reset
``rotation_error``     Divider one rotation off after a reset, and a spontaneous divider skip
``lock_timeout``       Lane 0 silent beyond the lock time, then a late lock
``backpressure``       TREADY low for one clock, for many and at random, clipping and silence on the input
``lane_errors``        A late, a lost and a spurious word and a wrong flag on different lanes
``window_reject``      The window with those lane errors is rejected and reported
``host_load_refused``  A load refused by the projection range, then a legal load during traffic
``apb_errors``         Unmapped, misaligned and out-of-range accesses, read-only writes, illegal values, PSTRB
``random_mix``         Random input, PERIOD and PHASE, lane faults, TREADY stretches, register traffic, host loads
                       and a reset in mid-traffic, on a fixed seed
=====================  ==============================================================================================

4 Unit tests and proofs
=======================

The capture unit test drives capture and the scheduler from a behavioural lane model and checks every released frame
against expectations computed from the specification. Its cases are the whole rotation cycle with the last lane and the
wrap, consecutive skips, late, lost and spurious words, a divider one rotation off, a spontaneous skip, a wrong flag,
the lock timeout and its two edges, and reset in mid-traffic. The datapath unit test drives the four datapath units with
random frames, descriptors and coefficient banks and compares every sample with integer sums of the specification's
equations. The register unit test covers the whole map, legality, PSTRB, status and interrupt, counters and host loads.

``make formal`` runs two unbounded proofs. At M = 4 and N = 8, any word on any lane in any clock after lock is delivered
exactly once, at its frame and position, with the right tag and marks, under free skip decisions, lane errors and
resets. The scheduler proof shows by k-induction that the bank bit changes only at the swap frame and that the decision,
swap and sampling events fall on the frames of the specification. The capture proof runs at N = 8 because N = 12 did
not converge within five minutes. Its simulation twin in the capture checker compares every delivered word, its
missing mark and its early mark with the lane inputs of its arrival clock, in every simulation at every configuration.

5 Not yet covered
=================

The calibration loop is not built, so its targets, the supervisor's decisions, freeze and rollback are not tested on the
RTL. The model implements them and its own self-test covers their arithmetic. Coverage measurement has not been run.
