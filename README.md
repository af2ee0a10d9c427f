# Sekondi-TIADC

Sekondi-TIADC is the digital background calibration subsystem of a 16-way, 12-bit time-interleaved SAR ADC. It takes
one word per sub-ADC and clock, corrects offset, gain and time skew per sub-ADC, and delivers M corrected samples per
clock on an AXI4-Stream master. It runs on one clock equal to the conversion rate of one sub-ADC, designed for 533 MHz
on ASAP7, with an APB4 slave on the same clock for configuration.

```
 lanes[M] --> CAPTURE --> OFFSET/GAIN --> COARSE --> FINE --> OUTPUT --> AXI4-Stream
 (word,valid,   | tags        ^ o, g |     ^ tau      ^ tau, tau^2/2 |
  early)        |             |      v     |          |              v
 skip request <-+- SCHEDULER -+-- frame descriptors (rotation, skip, rate, window, bank)
                     |        |   S1, S2 sums             CORRELATOR BANK (Mitchell products)
                     |        |      |                        | C[M], S
                     |        |   OFFSET/GAIN LOOPS       SKEW SOLVER (circulant U-pseudo-inverse)
                     |        |      |                        |
                     +------> SUPERVISOR (reject, agreement, residue watch, gear)
                                     |
 APB4 <------> REGISTER FILE, STAGING BANK, STORE (LMS update, snapshot), COEFFICIENT BANKS A/B
```

## Status

Release 1.0 had every feature of the requirements, built and tested at six configurations. Since then the block has
gained the first item of the requirements' later work, the third-order Taylor term for 14-bit parts, built by default
at N = 14 and absent from the 10- and 12-bit builds, where every test gives the same result as before. (2, 14) has
joined the built configurations, so the design is built and tested at the seven named under Running. The supervisor
now also keeps the snapshot from before a growth that goes on through every later rollback, at every configuration. Every
unit has been laid out at (2, 12), and the block timed from those layouts, with no layout of the top, meets setup
and hold at both corners. On the RTL as it stands every unit was laid out again and the block timed again, and both
pass. The netlists at (2, 12) and (2, 14) leave reset from unknown state and match the transaction model.

Every beat, register read and skip request of every test is bit-exact with the transaction model, and no test shows a
hung stream or bus. A listed failing case counts as known only while it fails in its listed categories alone, and a
top-level case lists each of its properties that fails, so a listed case that stopped matching the model or failed
another of its properties would fail the run. Every figure below names the make target or the script that measured it,
or says where it comes from when no make target repeats it. A figure is taken on the RTL as it stands unless it says
otherwise, or on the transaction and floating-point models where it says so. The supervisor holds a converged loop on
windows whose estimate is far worse than the precision the loop has reached, and it takes the loop back to its former
step only on a window whose estimate lies within that precision of the last one, so noise after a tone at M = 8 and 16,
the tones at and near the interleaving spurs of the test suite and a real skew change after noise are handled. Some
loop targets of the requirements are still missed, among them the settling of a sinusoid within 40 cycles, and two
reviews of the precision watch found inputs that it does not handle (a level drop, noise at M = 2 and 4, a load during
noise, full-scale tones creeping near a spur and spur tones from reset), each with a failing case. These are data
corruption on named inputs, so the block is not ready for a release. The known issues at the end list each miss with
its best figure.

## Features

The table below lists the features of the block.

| Feature | State |
| --- | --- |
| Third-order Taylor term for 14-bit parts (build parameter THIRD_ORDER, on by default at N = 14): second-order coarse stage with its own short filters, third-derivative fine filter, tau^3/6 formed once per bank write and read back at ACT_SKEW3 | Built |
| Capture and re-sequencer: lane groups, lock, lock timeout, arrival-clock framing, rotation and tags, mid-code fill, missing words, early-termination and rotation checks | Built |
| Intervention scheduler: skip requests with PERIOD and PHASE cycling through three periods with a per-window phase dither, rotation, window timeline, bank swap | Built |
| Offset and gain application, coarse correction, fine first- and second-derivative correction | Built |
| Output rounding, overrange, fixed-rate AXI4-Stream with overflow counting | Built |
| Correlator bank: M adjacent-pair correlators with Mitchell's multiplier and the derivative correlator, every pair of every measured frame | Built |
| Skew solver: differences, power-of-two normalization, serial circulant U-pseudo-inverse product, residue and direction | Built |
| Offset and gain loops: per-tag sums at full rate, exactly zero-sum updates on stores with 16 extra fraction bits | Built |
| Loop supervisor: reject causes, three-rate agreement check with per-rate miss counts that leave a starved rate out, precision watch that holds a converged loop on windows far worse than the precision it has reached and raises the gear until a window within that precision of the last one restores it, residue watch with snapshot, rollback on a run of growth windows, on a steady rise and on a run of saturated updates, a snapshot guard after each rollback, and gear | Built |
| Coefficient store: zero-sum LMS update, whole-or-nothing saturation, snapshot, rollback, host load with zero-mean projection | Built |
| APB4 register file with registered responses: freeze, loop enables, step sizes and thresholds, status, interrupt, counters, factory preload through the staging bank and host load, two shadowed coefficient banks swapped only at window boundaries, readback of the active bank and the snapshot | Built |

The behaviour at the ports and registers is given in the interface specification. The review findings on the
architecture and the tests that cover them are in the design review record, and the test plan is in the verification
plan. All three are in `doc/` (see Layout).

## Layout

The table below lists the folders of the repository.

| Folder | Contents |
| --- | --- |
| `rtl/` | Design sources, `skw.f` file list, lint waivers |
| `dv/` | Testbenches, array and divider models, bound checkers, Python models, test cases, planted-fault table |
| `doc/` | Specification, verification plan and review record |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration checks, synthesis configuration and per-unit place and route configuration |
| `include/` | C register header |
| `scripts/` | Filter design, test and mutant scripts |

## Running

The test command is `make -j"$(nproc)" ci`. It runs `make lint` (Verilator `-Wall` and slang at every configuration),
`make elab` (Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net), `make formal`
(the SymbiYosys proofs), `make test` (Python checks, unit testbenches and the top-level cases against the transaction
model at every configuration), `make mutants` (the planted faults of `dv/mutants/mutants.tsv`) and `make coverage`
(line, branch and cover-point coverage of the top-level cases). `make targets` (the loop targets at full length,
`targets-model` on the transaction model with the floating-point model beside it and `targets-rtl` on the RTL),
`make targets-float`, `make synth`, `make pnr`, `make pnr-block`, `make netlist`, `make netlist-rtl`, `make unit-cells`, `make filters`,
`make decision` (the decision table of the skip schedule in the floating-point model, which lists a setting that a
candidate cannot be configured for as not applicable, with its reason) and `make decision-aligned` (the same table
with the rows of design review Sections 9.3 and 9.4 added) run outside CI. Python 3 with NumPy and SciPy is needed.
`.ci/run` installs both into a virtual environment in `build/venv` and puts it first on the path, so it also runs
where the system Python refuses installs into its own packages. The configurations built are (M, N) = (16, 12),
(8, 12), (4, 12), (2, 12), (16, 10), (16, 14) and (2, 14), each with THIRD_ORDER at its default.

## Results

The table below gives figures per configuration, measured by `make test`. Latency is from the frame's nominal arrival
clock to its beat on the stream, and is the same for skip frames. The host-load SNDR is from the `host_load` case, a
-1 dBFS tone at 0.4 fs with sub-ADC skews of standard deviation 0.01 Ts, offset and gain errors and noise that limits
the ENOB to 11 bits, after the host loads the true coefficients. The loop SNDR is from the `loop_tone` case, a -1 dBFS
tone at 0.37 fs on the same kind of array with the loop converging on its own for 20 windows of 2^10 frames, beside
the floating-point figure with the true coefficients. Every beat of these runs is bit-exact with the transaction model.

| (M, N) | Latency (clocks) | SNDR after host load | SNDR after 20 loop windows | True-coefficient SNDR |
| --- | --- | --- | --- | --- |
| (16, 12) | 21 | 66.0 dB | 63.4 dB | 65.7 dB |
| (8, 12) | 23 | 66.1 dB | 61.3 dB | 65.8 dB |
| (4, 12) | 27 | 65.9 dB | 65.5 dB | 65.9 dB |
| (2, 12) | 33 | 66.1 dB | 60.8 dB | 60.8 dB |
| (16, 10) | 21 | 54.0 dB | 52.9 dB | 53.9 dB |
| (16, 14) | 24 | 67.0 dB | 64.4 dB | 66.9 dB |
| (2, 14) | 35 | 66.9 dB | 65.5 dB | 65.5 dB |

The filter package `rtl/skw_filter_pkg.sv` is written whole by `make filters`, which designs the coarse filter, the
fine filters of all twelve (M, N) pairs and the third-order filters with SciPy's `milp`. Every integer solve ends
proven optimal or proven infeasible, and a solve that stops without proof stops the design, so the package is the same
on every machine. Two runs with `JOBS=3` took 165 and 164 seconds and wrote identical packages. One coarse filter of
23 taps of 9 bits serves every configuration. The coarse residual, the fine errors, the third-order terms and the
datapath rounding share one quantization-noise budget (specification, Section 6.5). The table below gives the fine
filters of the built configurations with the figures of `make test` (`py_filters`): each filter's worst magnitude
error to 0.88 pi against its bound in the skew paper cited in Section 6.5 of the specification (equations 31 and 33),
and the combined figure of Section 6.5 against the quantization noise. That figure is the exact error of both
correction stages plus the datapath rounding, taken for each part at its worst tone up to 0.88 pi (225 tones and
every pi k/M at its worst phase), and its 98th percentile over the parts. For the 10- and 12-bit pairs it is taken
over 20,000 parts of one seed. For the 14-bit pairs, which are built with the third-order term, it is the largest over
eight seeds of 2,500 parts each, and the figure of the same filters without the term is given beside it.

| (M, N) | h1 taps, bits | h1 error / bound (31) | h2 taps, bits | h2 error / bound (33) | Combined / quantization noise |
| --- | --- | --- | --- | --- | --- |
| (16, 12) | 29, 10 | 0.54 | 5, 7 | 0.33 | 0.45 |
| (8, 12) | 29, 10 | 0.52 | 7, 6 | 0.24 | 0.46 |
| (4, 12) | 29, 11 | 0.50 | 7, 6 | 0.23 | 0.46 |
| (2, 12) | 29, 11 | 0.46 | 5, 7 | 0.27 | 0.49 |
| (16, 10) | 21, 9 | 0.54 | 3, 5 | 0.21 | 0.34 |
| (16, 14) | 35, 13 | 0.54 | 9, 8 | 0.29 | 0.58 (1.05 without the term) |
| (8, 14) | 35, 13 | 0.53 | 9, 8 | 0.33 | 0.53 (1.12 without the term) |
| (4, 14) | 35, 14 | 0.52 | 9, 8 | 0.33 | 0.58 (1.58 without the term) |
| (2, 14) | 37, 13 | 0.46 | 9, 8 | 0.25 | 0.54 (2.06 without the term) |

(8, 14) and (4, 14) are designed and checked but not built. Each third-order filter has a bound of its own, derived
from its share of the noise as the skew paper derives its equations (31) and (33), and the table below gives them
with the figures of `py_filters`. hc2, gin and gout serve every pair and h3 is designed per pair. The bounds of hc2,
gin and gout vary with frequency and are loose at low frequencies, where the terms they correct are small, so the
shortest filters that meet them are far from derivatives there (gin and gout respond as j(2 sin w - sin 2w)). The
combined figure above holds them.

| Filter | Taps, bits | Fraction bits | Worst error / bound |
| --- | --- | --- | --- |
| hc2 | 3, 4 | 1 | 0.69 |
| gin | 5, 3 | 1 | 0.98 |
| gout | 5, 3 | 1 | 0.98 |
| h3 at (2, 14) | 5, 4 | 1 | 0.99 |
| h3 at (4, 14) | 7, 4 | 0 | 0.99 |
| h3 at (8, 14) and (16, 14) | 7, 4 | 0 | 0.93 and 0.91 |

In runs of the check of the 10- and 12-bit pairs with five other seeds and with a grid of 901 tones in place of
225, which no make target repeats, their figures stayed within 7% of those above and no figure rose by more than 1.1%
on the finer grid. The `third_order` case of `make test` shows the term at work on the RTL: a noise-free part beyond
the 98th percentile with a -1 dBFS tone at 0.44 fs, host-loaded, reaches 82.3 dB at (16, 14) and at (2, 14), against
85.7 and 85.8 dB for the mismatch-free part, where the budget asks for at least 80.9 and 81.1 dB and the transaction
model without the term gives 80.4 and 80.3 dB.

With the true coefficients in the floating-point model, a -1 dBFS tone at 0.44 fs loses at most 1.28 dB of SNDR
against the mismatch-free part after output rounding, over ten parts (seeds 1 to 10) at every built configuration,
against the limit of 1.5 dB (`make test`, `py_float_package`).

The loop targets of the requirements are measured at full length (L = 2^13, register reset values) by `make targets`
in two parts. A part is one draw of the sub-ADC array: skews of standard deviation 0.01 Ts, offset and gain errors,
and noise that limits the ENOB to 11 bits. `make targets-model` runs the bit-exact transaction model alone over the
Monte Carlo breadth: two parts with nine tones evenly spread up to 0.44 fs for 100 windows, low-passed noise for 800
windows, the three AM carriers at M = 2, and 50 silent and 50 clipped windows. It repeats every sinusoid and noise run
in the floating-point model with ideal filters and reports that figure beside it. Its figures are the design's,
because the RTL is bit-exact with the model. `make targets-rtl` runs a subset on the RTL with every beat, read and
skip request compared bit for bit with the transaction model: the same two parts with tones at 0.1467, 0.2444, 0.3422
and 0.44 fs, low-passed noise for 600 windows, the AM carriers and the silent and clipped windows. Both were run on the
design as it stands, `make targets-model` with three jobs and `make targets-rtl` with three on a machine
shared with layout runs, and every RTL run was bit-exact with the model. A mean is taken over the runs in dB, and the lowest run of each mean is
given beside it. The table below gives the figures of both parts against the targets.

| Target | Required | Transaction model (`make targets-model`) | Lowest tone, transaction model | Floating-point model, beside it | RTL subset (`make targets-rtl`) |
| --- | --- | --- | --- | --- | --- |
| Mean SNDR after 100 cycles, tones up to 0.88 Nyquist, M = 8 | 64.5 dB | 65.4 dB | 61.5 dB at 0.44 fs | 65.6 dB, lowest 63.3 dB at 0.44 fs | 65.0 dB, lowest 61.5 dB at 0.44 fs |
| Mean SNDR after 100 cycles, tones up to 0.88 Nyquist, M = 16 | 64.5 dB | 64.7 dB | 59.0 dB at 0.44 fs | 64.7 dB, lowest 59.4 dB at 0.44 fs | 64.0 dB (missed), lowest 59.0 dB at 0.44 fs |
| Convergence of a sinusoid to within 1 dB, M = 8 | 40 cycles | 60 cycles (missed), 0.44 fs | - | 71 cycles (missed), 0.44 fs | 60 cycles (missed), 0.44 fs |
| Convergence of a sinusoid to within 1 dB, M = 16 | 40 cycles | 65 cycles (missed), 0.0489 fs | - | 40 cycles | 40 cycles, 0.3422 fs |
| Convergence of low-passed noise to within 1 dB, M = 8 | 400 cycles | 250 cycles | - | 250 cycles | 250 cycles over 600 windows |
| Convergence of low-passed noise to within 1 dB, M = 16 | 400 cycles | 350 cycles | - | 500 cycles (missed) | 300 cycles over 600 windows |
| Skew spurs on the three-AM-carrier input of the verification plan, Section 5, at M = 2, intervention on | 25 dB down from the carrier | -70.3 dBc (-38.8 dBc before) | - | not run | -70.3 dBc (-38.8 dBc before) |
| Coefficient movement under silence and under clipping, M = 8 and 16 | 1 LSB over 50 windows | 0 LSB, every window rejected | - | not run | 0 LSB, every window rejected |

The floating-point runs of `make targets-model` take the tones rounded to six decimals of fs, as the transaction
model receives them, while the decision table (`make decision`, design review Section 9.2) runs the same nine tones
unrounded with the same parts, amplitude, phases, ideal filters, run length and mean in dB. The rounding shifts each
tone's phase from window to window and its SNDR after 100 windows by about 1 dB at 0.0489 fs, so the floating-point
mean at M = 16 is 64.7 dB here and 64.9 dB there, which study runs of both tone sets (no make target repeats them)
reproduce.

`make targets-float` runs the floating-point model's own full-length checks (the sinusoids and noise above, tone
bursts, stationary tones and the C2 sweep), outside `make targets`. Its sinusoid settling runs use tones of their
own, so their cycles differ from the floating-point column above. The floating-point model's probe of the
spur-coincident input reaches -96.3 dBc with intervention (`make test`, `py_float_model`).

At L = 2^10 `make test` checks the same input classes at every configuration: the AM carriers at M = 2 reach
-64.7 dBc with intervention on and -10.4 dBc without (`loop_am_carriers`), and no coefficient moves over 50 silent
and 50 clipped windows (`loop_still_long`). The pipeline latency is 21 to 35 clocks against at most 40, the same
through skips (`make test`, table above).

`make coverage` merges the line and user coverage of every top-level case at every configuration and of the register
unit test. In its last run, on the design as it stands, it reported 99.7% of lines (1844 of 1850) and 99.7% of branch
arms (661 of 663) of `rtl/` after the listed exclusions, against 90%, and all 102 cover points of the test plan hit.
The lines left are two delay loops of the coarse unit that no built configuration gives more than one stage, the
limit of the supervisor's REF level to 32 bits, which no case reaches and the supervisor proof of `make formal` covers,
and the zero sign of an offset or gain update entry in the precision watch, because no top-level case gives an update
entry of exactly zero.
The method and the exclusions are in the verification plan, Section 6.

In the last run of `make ci` on the design as it stands, from a clean clone with an empty HOME in 23 minutes on a
machine shared with layout, synthesis and target runs, `make test` passed 414 result lines and reported the 61
failures listed in `dv/tests/known_issues.txt` as known issues, `make mutants` killed 37 of the 42 planted faults, two
survivors (M02 and M50) are waived as equivalent with their reasons and three (M44, M47 and M48) are proved equivalent
by `make mutants-equiv` (M44 at (2, 14), M47 and M48 at (16, 14)), and all 13 proofs and cover runs of `make formal`
passed.

Synthesis on ASAP7 with the stock OpenROAD flow runs to the floorplan stage with `make synth`, for the configurations
named in `SYN_CONFIGS`, and keeps every unit of the top as a module so that its cells can be counted. The table below
gives its figures at 1876 ps, before placement and with ideal clocks, from runs of `make synth` on the RTL as it stands
(`SYN_CONFIGS="2_12 16_12 16_14"`). Setup is taken at the slow corner and hold at the fast corner. No path
runs from an input port to an output port.

| (M, N) | Cells | Setup, register to register | Setup, input to register | Setup, register to output | Hold |
| --- | --- | --- | --- | --- | --- |
| (2, 12) | 96,217 | +702 ps | +964 ps | +1330 ps | +10 ps |
| (16, 12) | 509,204 | +544 ps | +915 ps | +1376 ps | +10 ps |
| (16, 14) | 784,718 | +353 ps | +888 ps | +1388 ps | +10 ps |

The worst end points at (2, 12) are the low parts of the offset and gain sums and the offset and gain norms, and at
(16, 12) and (16, 14) the low parts of the correlator accumulators. The table below gives the cells of each unit in
the same runs. The third-order term more than doubles the coarse unit at (16, 14), against 101,728 cells at (16, 12),
and grows the fine unit from 183,349 to 300,865 cells.

| Unit | (2, 12) | (16, 12) | (16, 14) |
| --- | --- | --- | --- |
| `skw_capture` | 572 | 4,719 | 5,411 |
| `skw_sched` | 1,883 | 1,952 | 1,952 |
| `skw_og_cal` | 12,433 | 71,717 | 80,197 |
| `skw_coarse_corr` | 13,018 | 101,728 | 241,237 |
| `skw_fine_corr` | 25,818 | 183,349 | 300,865 |
| `skw_output` | 270 | 1,802 | 1,980 |
| `skw_corr_bank` | 5,504 | 31,900 | 35,546 |
| `skw_solver` | 9,835 | 24,908 | 26,530 |
| `skw_supervisor` | 13,030 | 13,817 | 13,865 |
| `skw_coef_store` | 7,395 | 45,130 | 45,999 |
| `skw_coef_banks` | 1,593 | 12,663 | 14,485 |
| `skw_regfile` | 4,852 | 15,449 | 16,613 |

Every synthesized configuration exceeds the 40,000 cells up to which the whole block is laid out, so `make pnr` places
and routes the units one at a time, at (2, 12) unless `PNR_CONFIG` names another, from one flow configuration and SDC
in `syn/pnr/`, with separate minimum (20 ps) and maximum (375 ps) delays on every port at the 1876 ps clock, and then
times the block assembled from them. The settings that synthesis and layout share (front end, corners and libraries)
are kept in `syn/flow.mk`, which both flow configurations include. A port of a unit that is also a port of `skw_top` is
timed as the block constraints time it, from the edge of the unit's own clock with no latency. Every other port, the
reset input included, joins two units, so it is timed from a virtual clock whose source latency spans the routed clock
insertion delay of the units, 30 ps early and 225 ps late at (2, 12) and 50 ps and 290 ps at (2, 14). A setup check
launches at the late value and captures at the early one, and a hold check does the reverse. OpenSTA takes one source
latency for every corner, and a set of constraints per corner was not tried in the flow, so one span covers the
insertion at both corners. It is pessimistic at each, and the hold buffers it asks for more than double the cells of a
unit whose port bits rival its cells. Such units (`skw_capture`, `skw_output` and `skw_coef_banks`) are placed at 20%
utilization, and hold is repaired to a margin of 50 ps with up to as many buffers as the unit has instances
(`syn/pnr/repair.tcl`). A unit passes only when every net is routed, the router reports no DRC, every setup, hold,
recovery and removal check at both corners has no negative slack, with every asynchronous reset pin that is not tied
off checked, and the unit's own routed insertion delay at each corner lies inside the span.

Each unit checks its inner outputs only against the block's output delay, while the unit that takes them assumes that
they arrive by the late latency plus the input delay, so two units can each pass while a path that crosses both misses
setup. `make pnr` therefore times the block itself with `make pnr-block`, which can also be run alone on the layouts
that exist. It joins the routed netlist and SPEF of every unit with the connections of the synthesized top that
`make synth` leaves, taken ahead of the optimization across unit boundaries, and the reset synchronizer as synthesis
mapped it. OpenSTA applies the block constraints (`syn/constraint.sdc`) with propagated clocks and reports setup at the
slow and fast corners, hold at both, recovery and removal at both, each with its worst path, and the worst setup and
hold slack into every bus that joins two units. The top has no layout of its own. Its nets carry no parasitics, the
clock reaches the clock pin of every unit with no delay of the top, and the two flops of the reset synchronizer are
clocked with no insertion delay. A net that joins two units takes its wire from the SPEF of the driving unit alone, so
the wire from the input pin to the first cell of a receiving unit is left out. The block passes only when every unit
has passed, no check has negative slack, every asynchronous reset pin outside the synchronizer is checked, and every
line of the report is understood. The unit reports are held to the same rule, so a line that the parser does not
understand inside a section, a repeated section or a warning not known to be harmless fails a unit.

Every unit has been laid out at (2, 12), and the five units that the third-order term changes at (2, 14), by
`make pnr` with the flow settings above. The units at (2, 12) were all laid out again on the RTL as it stands, and
the nine that the last change of the precision watch leaves alone gave the same figures as before. The three that it
changes (the supervisor, the solver and `skw_og_cal`, whose sums gained a reset) were laid out anew, with no ECO. The
five units at (2, 14) are unchanged by it and were not laid out again. The table below gives each unit with setup at
the slow corner, hold at the fast corner, recovery and removal at the worse of the two corners and the routed
insertion delay at each corner. Every unit at (2, 12) also meets setup at the fast corner (+632 ps at least) and hold
at the slow corner (+58 ps at least).

| Unit | (M, N) | Cells | Unrouted nets | Router DRC | Setup | Hold | Recovery | Removal | Insertion, slow and fast | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `skw_output` | (2, 12) | 1,033 | 0 | 0 | +906 ps | +35 ps | +1197 ps | +70 ps | 85 to 103 ps, 42 to 48 ps | Pass |
| `skw_capture` | (2, 12) | 1,993 | 0 | 0 | +894 ps | +31 ps | +1159 ps | +56 ps | 97 to 117 ps, 47 to 56 ps | Pass |
| `skw_sched` | (2, 12) | 4,355 | 0 | 0 | +776 ps | +34 ps | +891 ps | +61 ps | 124 to 151 ps, 63 to 75 ps | Pass |
| `skw_corr_bank` | (2, 12) | 7,193 | 0 | 0 | +750 ps | +35 ps | +1087 ps | +75 ps | 132 to 160 ps, 67 to 80 ps | Pass |
| `skw_coef_banks` | (2, 12) | 7,615 | 0 | 0 | +635 ps | +33 ps | +872 ps | +64 ps | 133 to 165 ps, 67 to 83 ps | Pass |
| `skw_regfile` | (2, 12) | 8,670 | 0 | 0 | +484 ps | +34 ps | +856 ps | +67 ps | 131 to 161 ps, 67 to 81 ps | Pass |
| `skw_solver` | (2, 12) | 11,177 | 0 | 0 | +247 ps | +25 ps | +1040 ps | +72 ps | 118 to 149 ps, 64 to 82 ps | Pass |
| `skw_supervisor` | (2, 12) | 17,107 | 0 | 0 | +225 ps | +25 ps | +791 ps | +84 ps | 157 to 195 ps, 87 to 108 ps | Pass |
| `skw_coef_store` | (2, 12) | 11,637 | 0 | 0 | +282 ps | +29 ps | +956 ps | +66 ps | 116 to 143 ps, 63 to 79 ps | Pass |
| `skw_og_cal` | (2, 12) | 15,800 | 0 | 0 | +624 ps | +23 ps | +878 ps | +78 ps | 142 to 188 ps, 80 to 102 ps | Pass |
| `skw_coarse_corr` | (2, 12) | 15,801 | 0 | 0 | +270 ps | +30 ps | +853 ps | +82 ps | 145 to 194 ps, 82 to 108 ps | Pass |
| `skw_fine_corr` | (2, 12) | 31,026 | 0 | 0 | +89 ps | +20 ps | +859 ps | +99 ps | 157 to 205 ps, 90 to 118 ps | Pass |
| `skw_coef_banks` | (2, 14) | 9,269 | 0 | 0 | +672 ps | +30 ps | +727 ps | +66 ps | 133 to 167 ps, 65 to 85 ps | Pass |
| `skw_regfile` | (2, 14) | 9,715 | 0 | 0 | +494 ps | +35 ps | +736 ps | +69 ps | 137 to 175 ps, 70 to 89 ps | Pass |
| `skw_coef_store` | (2, 14) | 16,016 | 0 | 0 | +36 ps | +25 ps | +825 ps | +84 ps | 116 to 149 ps, 64 to 84 ps | Pass |
| `skw_coarse_corr` | (2, 14) | 32,278 | 0 | 0 | +101 ps | +17 ps | +749 ps | +142 ps | 156 to 206 ps, 89 to 120 ps | Pass |
| `skw_fine_corr` | (2, 14) | 47,474 | 0 | 0 | +8 ps | +14 ps | +552 ps | +114 ps | 206 to 280 ps, 121 to 164 ps | Pass |

The table below gives the block assembled from the (2, 12) layouts above by `make pnr-block`, 133,412 cells with
2,983 asynchronous reset pins checked. The block is not timed at (2, 14), where only five units are laid out.

| Check | Worst slack | Worst path |
| --- | --- | --- |
| Setup, slow corner | +97 ps | Bank select of `skw_sched` through `skw_coef_store` into the coefficient banks, across three units |
| Setup, fast corner | +1028 ps | The same path |
| Hold, fast corner | +34 ps | Between the two flops of the reset synchronizer, which has no layout |
| Hold, slow corner | +74 ps | The same path |
| Hold between units, fast and slow corners | +224 ps and +446 ps | |
| Recovery, worse corner | +1246 ps | From the reset synchronizer |
| Removal, worse corner | +63 ps | From the reset synchronizer |

Of the 101 buses that join two units, 99 carry a timed path. The two others, the done flags of the offset and gain unit
and of the solver into the supervisor, are read only by its bound checker and have no load in the routed unit.

`make netlist` synthesizes (2, 12) with the stock flow's synthesis step, or takes the netlist that `make synth` left,
and simulates it in Icarus Verilog with the ASAP7 cell models. The netlist is reset from unknown state, and then each
top-level case named in `NETLIST_CASES` is replayed into it and compared with the transaction model. The default cases
are `host_load`, with host-loaded skews and no skips, and `latency_skips`, with skips down to every frame and the
early-terminated words that follow each skip. The simulation has zero delay. In the last runs, on the RTL as it
stands, the (2, 12) netlist left reset with every control output known within 228 clocks, `host_load` matched the
transaction model in all 2,425 beats, 19 APB accesses and the interrupt, and `latency_skips` in all 2,705 beats,
961 skips and 8 APB accesses. `make netlist NETLIST_CONFIG=2_14` left reset within 232 clocks and matched in all
2,423 and 2,703 beats of the two cases. Each run took about 15 minutes, 5 to 7 of them in synthesis, on a machine
shared with layout, synthesis and test runs. Both runs pass only since the offset and gain sums carry a reset: without
it the first measured frame cleared them through adders whose unknown inputs the gate-level simulation could not
resolve, and STATUS returned WIN_REJECT and HOLD unknown after the first decision.

## Known issues

Every check that fails and every target not yet met is listed below, with the weaknesses found by reasoning and by
probes. The failing tests of `make test`, `make coverage`, `make targets` and `make targets-float` named here stay in
the suite and are listed in `dv/tests/known_issues.txt` with the failure categories expected of each, so they are
reported without failing the run while they fail in those categories alone. A loop case lists each of its properties
that fails (`expect_<n>`, its place in the case's list), and a property with nothing to judge (`unjudged`) is never
listed. A listed loop case that also fails another property, or differs from the transaction model in a beat, read
or skip request, fails the run. `make netlist` does not read that file.

- Residual skew distortion stays below the quantization noise in the middle of the band but not at its edge. A -1 dBFS
  tone at 0.44 fs ends at 59.0 and 60.4 dB at M = 16 and at 61.5 and 63.7 dB at M = 8 on the transaction model (`make
  targets-model`), where the other tones reach 63.7 to 65.9 dB. The mean over nine tones meets 64.5 dB there (64.7 dB
  at M = 16), but the RTL subset of `make targets-rtl`, with a quarter of its runs at 0.44 fs, misses it at M = 16
  (64.0 dB). The lowest run at M = 16 ends 0.1 dB below the 59.1 dB it reached before the precision watch, after two
  attempts: with the offset and gain precision watch at four times its level it ended at 57.3 dB. 0.44 fs lies 0.0025
  fs from 7*fs/16, and the part of the pair products at twice the input frequency that the window and segment ends
  leave uncancelled keeps its phase for several windows there. The decision table of the skip schedule (`make
  decision`, design review Section 9) measured a single period, two periods, a taper at each skip, a split guard and a
  step that follows the estimate, and three reviews worked through the candidates that held still best. None of them
  reaches both the band-edge figures and stillness on aligned tones without stalling a loop on clean tones, so the
  three-period cycle stays and these figures are the best this design reaches (design review, Section 9.5).
- Convergence of a sinusoid to within 1 dB of its final SNDR takes 60 cycles at M = 8 and 65 at M = 16 on the
  transaction model over the nine tones of `make targets-model` (the 0.44 fs runs at M = 8, a 0.0489 fs run at M = 16)
  and 60 and 40 cycles on the RTL subset (`make targets-rtl`), against 40 cycles. The floating-point runs of
  `make targets-model` take 71 at M = 8 and 40 at M = 16. In the decision table (`make decision`) the revised schedule
  candidate settles within 28 windows in the floating-point model, but it is not built because its reviews found
  faults, among them clean tones that hold the loops for good (design review, Sections 9.4 and 9.5).
- Low-passed noise at M = 16 comes within 1 dB of its final 55.3 dB only after 500 cycles in the floating-point
  runs of `make targets-model` over 800 windows, against 400. The transaction model over the same 800 windows settles
  at 350 cycles and the RTL run of 600 windows at 300 (`make targets-rtl`), and M = 8 takes 250 in all three. The
  skew spread keeps falling after convergence at both sizes.
- `make targets-float` reports its misses as failed checks (8 of 54). They are the sinusoid settling at M = 8 and 16
  and the noise settling at M = 16 on its own tones and parts, the stationary-tone run at M = 16 and k = 1, and the
  four C2 sweeps (see the item on the floating-point model's loop below).
- In that stationary-tone run a tone stationary at one rate at M = 16 and 0.0625 fs, followed by a sinusoid, converges
  in 46 cycles against 40 (`make targets-float`), because at low frequency the skew estimate takes up part of the gain
  residue.
- Tones just off k*fs/(2M) near the band edge under intervention lose SNDR, by more than 10 dB at M = 8 in study runs
  of the floating-point model (`dv/model/loop_study.py`, which no make target runs), because the segments between
  skips leave an uncancelled part of the 2-omega term that periodic skips line up. With intervention off such tones
  reach the full SNDR.
- The precision watch (specification, Sections 9.7 and 10.2) holds a converged loop on windows far worse than the
  precision it has reached and restores the saved gear only on a window that lies within that precision of the last
  one. Noise after a tone of the same or higher level, at M = 8 and 16, the -20 dBFS tones at and near the
  interleaving spurs of `make test` and a real skew step after noise no longer move the coefficients or stall the loop
  (`loop_noise_same_level`, `loop_noise_then_step`, `loop_noise_small_step`, `loop_noise_long_step` and the
  `loop_tone_*` cases). At (16, 10) the bank that the last converged window decides, before any bad input, already
  raises the worst interleaving spur of the sinusoid by 1.7 to 2.1 dB against the 1 dB that the `loop_tone_*` cases
  allow, and at (2, 14) `loop_tone_period` by 1.3 dB. A -20 dBFS tone that joins the sinusoid in the middle of a
  window at M = 16 biases that window while its residue stays at the converged level, so the update is applied at
  gear 0 and the skews leave their converged spread by up to 64% (`loop_tone_start`). `loop_stationary` plays its
  tones from reset, before the loop has reached any precision, and at (16, 10) and (2, 14) the sinusoid that follows
  does not close the error that they leave. At (16, 14) the agreement check holds several updates of the 0.2966 fs
  tone after the noise, and the 0.002 Ts step closes to 0.29 of its error in 12 windows against 0.25
  (`loop_noise_then_step`).
- Inputs that the precision watch does not handle, each a case of `make test` that fails and is listed (design review,
  Sections 13 and 14). A clean tone that drops 13 dB lowers the derivative exponent, every loop is held for about 50
  windows and a skew step in that time is not followed (`loop_level_drop`, `loop_level_small_step`). At M = 2 and 4
  the residue vector has one and three degrees of freedom, so a noise window now and then lies within a quarter of
  its size of the last one, is confirmed and restores gear 0, and noise after a tone throws the skews past the
  uncorrected mismatch (`loop_noise_same_level`, and `loop_noise_equal_power` at M = 2 to 8, where the noise has the
  tone's power). A host load or a rollback during noise restarts the precision watch on the noise, whose windows are
  then applied from gear 0 (`loop_noise_load`, every configuration). A full-scale tone creeping near k*fs/M or fs/4
  biases every window alike, so its windows are applied and the skews move by 3 to 80 times their converged spread
  (`loop_tone_creep_full`, `loop_tone_creep_quarter`). Tones at the spurs from reset move the skews past the
  uncorrected mismatch at (16, 10), (2, 12) and (2, 14) before any precision is reached (`loop_spur_reset`). These are
  data corruption on named inputs and block a release.
- The floating-point model's loop keeps the supervisor rules from before the precision watch, so the stationary-tone
  and C2 checks of `make targets-float` judge those rules and not the design.
- A residue that grows by less than 1 + 2^-(REF_SHIFT+1) per window (1.125 at the reset values) orders no rollback by
  itself and is followed as drift, because it cannot be told from the residue creep of a tone near an interleaving
  spur by the residue and its direction alone (specification, Section 10.2). Growth slower than about 1.03 per window,
  or still inside the residue noise, completes good runs, so the snapshot can follow its start. At the reset GEAR_RUN
  the gear rises during such growth, so the rise run or the saturation run usually ends it with a rollback, and
  `loop_growth_slow` sets GEAR_RUN and SNAP_RUN to 15 to check the followed growth and the snapshot alone.
- A rollback ends in a snapshot guard (specification, Section 10.2), so a growth that goes on no longer moves the
  snapshot. The guard lasts at most `8 << REF_SHIFT` counted windows, so a fault that leaves the store's range and
  stops ordering rollbacks is then taken as the new state of the part (design review, W3). `loop_growth_snapshot`
  passes at its seed, but with other seeds the window in which the growth leaves the residue noise can complete a good
  run before any rollback (window 22 at M = 4 with seeds 3 and 4, window 24 at M = 2 with seed 3, about 0.001 Ts from
  the held snapshot), a study of the design review (W8) that no make target repeats.
- Input skews that grow by 1.06 per window, between the growth that climbs and the growth that rises, order no
  rollback at M = 4 to 16. The gear reaches 6, no skew update saturates, and the skews leave the store's range by
  window 105 of the run. By window 128 they reach 0.5 Ts, the residue falls, and good runs take snapshots from within
  the growth, 0.064 to 0.068 Ts from the one held before (`make test`, `loop_growth_climb`, which passes at (2, 12),
  where the rise run orders a rollback and the snapshot guard holds the snapshot, and fails at (2, 14) as at
  M = 4 to 16). The saturation run of the specification (Section 10.2) does not catch this growth, because no update
  saturates.
- When both other rates are starved, a loop adapts on one rate with nothing compared, so the stationary-tone
  protection of the agreement check lapses until another rate measures again (specification, Section 9.7), and only
  the precision watch guards a converged loop meanwhile. At M = 2, where an
  early-terminated word keeps only 6 bits, such a word within 64 codes of a rail counts as clipped, and a sine with a
  peak of 2016 LSB gives 58 to 230 clipped samples per window, a count made in the design review (Section 6) that no
  test measures. The reset CLIP_MAX of 64 then rejects the windows of the faster skip rates, which
  HOLD_LIMIT leaves out of the check after two windows.
- The capture proof of `make formal` runs at N = 8, because N = 12 did not converge within five minutes. The proof that
  the solver's update sums to zero is bounded (depth 16) at M = 2, because at M = 4 it had not finished after 15
  minutes. At other sizes that property is checked by a simulation assertion only. The store proofs take the
  supervisor's verdict one clock after the decision, as the specification times it, and the store checker asserts that
  timing in simulation.
- A sub-ADC whose own offset or gain error lies further from the mean than the half range that a load leaves drives
  its entry to the edge of the store. Every later update of that store is then held whole for as long as the entry
  wants to move outward, and SAT_CNT counts every such window (`make test`, `store_limits`).
- `loop_rates` fails at (2, 14), where the part drawn has small skews and the loop has closed most of their error by
  the second window, so the skews end at 0.107 of the rms error read then against 0.1 (`make test`). Without the
  third-order term the RTL ends the same way, so the case's premise, not the term, sets the figure.
- At (16, 14) `make synth` now gives +353 ps of setup slack against +484 ps on the RTL before the precision watch. The
  worst end points lie in the low parts of the correlator accumulators of `skw_corr_bank`, a unit that neither change
  touched, so the drop comes from synthesis of the unchanged unit in a changed top, and it was not chased. The slack
  stays positive at 1876 ps, and (16, 12) keeps +544 ps.
- The precision watch lowers the supervisor's own setup slack in its layout from +312 ps before it to +225 ps, and the
  solver's from +336 to +247 ps with the distance pipeline. The assembled block keeps +97 ps (`make pnr-block`).
- The block is laid out only unit by unit (`make pnr`). Every unit passes at (2, 12) and the five units that the
  third-order term changes pass at (2, 14), and the block assembled from the (2, 12) layouts passes with +97 ps of setup slack on a path across three units (`make pnr-block`). That figure is of a top with no layout of its own, no
  clock tree between the units and no wire of its own, and on a net that joins two units the receiving unit's wire is
  left out, so a top layout would take part of the margin. The span of the inner ports' clock latency is taken at both
  corners, so every hold check at the fast corner assumes the slow corner's latest insertion and the hold buffers more
  than double the cells of the port-bound units. The block is not timed at (2, 14), the whole block has not been laid
  out at any configuration, no unit has been laid out at M = 16, and KLayout DRC and LVS have not been run on the
  unit layouts.
- Of the requirements' later work only the third-order Taylor term is built. Bandwidth-mismatch correction,
  tone-assisted fast acquisition, temperature-indexed coefficient interpolation and per-sub-ADC static nonlinearity
  correction are not.
- A line of `dv/tests/known_issues.txt` lists the union of the properties that fail at the configurations its glob
  covers, so a property that fails at one of them is also accepted as known at the others. Properties are numbered by
  their place in the case's list, so a case that gains or reorders a property needs its line rewritten, and until then
  it fails.
