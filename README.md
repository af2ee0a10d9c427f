# Sekondi-TIADC

Sekondi-TIADC is the digital background calibration subsystem of a 16-way, 12-bit time-interleaved SAR ADC. It takes
one word per sub-ADC and clock, corrects offset, gain and time skew per sub-ADC, and delivers M corrected samples per
clock on an AXI4-Stream master. It runs on one clock equal to the conversion rate of one sub-ADC, designed for 533 MHz
on ASAP7, with an APB4 slave on the same clock for configuration.

```
 lanes[M] --> CAPTURE --> OFFSET/GAIN --> COARSE --> FINE --> OUTPUT --> AXI4-Stream
 (word,valid,   | tags        ^ o, g       ^ tau      ^ tau, tau^2/2
  early)        |             |            |          |
 skip request <-+- SCHEDULER -+-- frame descriptors (rotation, skip, window, bank)
                                    |
 APB4 <------> REGISTER FILE, STAGING BANK, COEFFICIENT BANKS A/B, STORE (host load)
```

## Features

The table below lists what the repository holds today.

| Feature | State |
| --- | --- |
| Capture and re-sequencer: lane groups, lock, lock timeout, arrival-clock framing, rotation and tags, mid-code fill, missing words, early-termination and rotation checks | Built |
| Intervention scheduler: skip requests with PERIOD and PHASE, rotation, window timeline, bank swap | Built |
| Offset and gain application, coarse correction, fine first- and second-derivative correction | Built |
| Output rounding, overrange, fixed-rate AXI4-Stream with overflow counting | Built |
| APB4 register file, status, interrupt, counters, staging bank, two coefficient banks, host load with zero-mean projection | Built |
| Correlator bank, skew solver and LMS update, offset and gain loops, loop supervisor | Not built |

The behaviour at the ports and registers is specified in `doc/interface.rst`. The review findings on the architecture
and the tests that cover them are in `doc/design_review.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Design sources, `skw.f` file list, lint waivers |
| `dv/` | Testbenches, bound checkers, Python models, test cases, planted-fault table |
| `doc/` | Specification, verification plan and review record |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration checks and synthesis configuration |
| `include/` | C register header |
| `scripts/` | Filter design, test and mutant scripts |

## Running

The test command is `make -j"$(nproc)" ci`. It runs `make lint` (Verilator `-Wall` and slang at every
configuration), `make elab` (Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net),
`make formal` (the two SymbiYosys proofs), `make test` (Python checks, unit testbenches and the top-level cases against
the transaction model at every configuration) and `make mutants` (the planted faults of `dv/mutants/mutants.tsv`).
`make synth` and `make filters` run outside CI.
Python 3 with NumPy and SciPy is needed. The configurations built are (M, N) = (16, 12), (8, 12), (4, 12), (2, 12),
(16, 10) and (16, 14).

## Results

The table below gives the main-path figures per configuration, measured by `make test`. Latency is from the frame's
nominal arrival clock to its beat on the stream, and is the same for skip frames. SNDR is from the `host_load` case, a
-1 dBFS tone at 0.4 fs with sub-ADC skews of standard deviation 0.01 Ts, offset and gain errors and noise that limits
the ENOB to 11 bits, before and after the host loads the true coefficients. Every beat of these runs is bit-exact with
the transaction model, and the floating-point yardstick agrees within 0.1 dB.

| (M, N) | Latency (clocks) | SNDR before | SNDR after | SFDR after |
| --- | --- | --- | --- | --- |
| (16, 12) | 20 | 30.2 dB | 65.7 dB | 84.5 dB |
| (8, 12) | 21 | 33.1 dB | 65.8 dB | 83.4 dB |
| (4, 12) | 22 | 35.2 dB | 65.8 dB | 83.2 dB |
| (2, 12) | 26 | 38.0 dB | 66.0 dB | 87.4 dB |
| (16, 10) | 19 | 33.3 dB | 53.9 dB | 77.7 dB |
| (16, 14) | 20 | 32.7 dB | 67.0 dB | 96.4 dB |

Synthesis on ASAP7 with the stock OpenROAD flow runs to the floorplan stage with `make synth`, for the configurations
named in `SYN_CONFIGS`. The table below gives its figures at 1876 ps, before placement and with ideal clocks. Setup is
taken at the slow corner and hold at the fast corner.

| (M, N) | Cells | Worst setup slack | Register to register | Worst hold slack |
| --- | --- | --- | --- | --- |
| (2, 12) | 43,360 | +77 ps | +623 ps | +10 ps |
| (16, 12) | 302,400 | -269 ps | +522 ps | +10 ps |

The worst setup path at both sizes runs from the reset synchronizer through the reset net to PSLVERR. Before placement
that net is a single unbuffered net of over 5,000 loads at M = 16. Place and route has not been run.

## Known issues

Every check that fails, every target not yet met and every feature not yet built is listed below. The tests named here
stay in the suite and are listed in `dv/tests/known_issues.txt`, so they are reported without failing the run.

- The calibration loop (correlators, solver and LMS update, offset and gain loops, supervisor) is not built. The CTRL
  loop enables, the supervisor thresholds and the diagnostic registers exist but have no effect yet, and the top-level
  cases disable the loops. None of the loop targets (SNDR after 100 cycles, convergence in 40 and 400 cycles, skew spurs
  25 dB down on the spur-coincident input, stillness under silence and clipping) has been measured on the RTL.
- `window_reject` fails at every configuration because no supervisor rejects the window, so REJECT_CNT and DIAG_CAUSE
  stay zero.
- `py_float_package` fails. Genie correction with the package filters at M = 16, N = 12 and 0.44 fs reaches 65.3 dB,
  1.7 dB under the mismatch-free figure, where the check allows 1.5 dB. The 64.5 dB target is met there.
- The floating-point model puts two loop targets at risk. The top of the band, 0.44 fs, lies 0.0025 fs from 7fs/16,
  a k*fs/(2M) frequency at M = 8 and 16, and a 9-tone sweep after 100 cycles averages 63.7 dB at M = 8, under the
  64.5 dB target. On low-passed noise the residue stalls near 2e-3 Ts, because the gear rule needs 8 windows in a row
  whose residue does not fall and that rarely happens.
- A tone at `k*fs/M + fs/(M^2*PERIOD)` looks like a per-sub-ADC offset to the offset and gain estimators under strictly
  periodic skips. No countermeasure is specified yet.
- The capture proof runs at N = 8, because N = 12 did not converge within five minutes.
- Place and route has not been run. Before placement, `make synth SYN_CONFIGS=16_12` misses 533 MHz by 269 ps on the
  port path from the reset net to PSLVERR, while every register-to-register path meets it with at least 522 ps to
  spare. A copy of the last synchronizer stage to drive PREADY was tried and merged back by synthesis.
- Coverage has not been measured.
- The bound checkers leave some rules to the model comparison and the unit scoreboards: the outcome table of the
  early-termination check, the skip schedule against PERIOD and PHASE, the projected value of each host-load entry,
  counter increments and saturation, and PSTRB handling, which the register checker reads from RTL internals.
- PSLVERR is combinational from PSEL and PENABLE, so that path uses both the input and the output port budget.
