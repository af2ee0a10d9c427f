# Sekondi-TIADC

Sekondi-TIADC is the digital background calibration subsystem of a 16-way, 12-bit time-interleaved SAR ADC. It takes
one word per sub-ADC and clock, corrects offset, gain and time skew per sub-ADC, and delivers M corrected samples per
clock on an AXI4-Stream master. It runs on one clock, equal to the conversion rate of one sub-ADC (533 MHz on ASAP7 in
the reference flow), with an APB4 slave for configuration.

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
| `doc/` | Specification and review record |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration checks and synthesis configuration |
| `include/` | C register header |
| `scripts/` | Filter design, test and mutant scripts |

## Running

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and slang at every configuration), `make elab`
(Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net), `make test` (Python checks,
unit testbenches and the top-level cases against the transaction model at every configuration) and `make mutants`.
Python 3 with NumPy and SciPy is needed. The configurations built are (M, N) = (16, 12), (8, 12), (4, 12), (2, 12),
(16, 10) and (16, 14).

## Results

Results are filled in from the runs that measured them.

## Known issues

Every check that fails, every target not yet met and every feature not yet built is listed below.

- The calibration loop (correlators, solver, offset and gain loops, supervisor) is not built. The CTRL loop enables,
  the supervisor thresholds and the diagnostic registers exist but have no effect yet, and the top-level cases disable
  the loops. None of the loop targets (SNDR after convergence, convergence speed, spur suppression, stillness under
  silence and clipping) has been measured on the RTL.
- A tone at `k*fs/M + fs/(M^2*PERIOD)` looks like a per-sub-ADC offset to the offset and gain estimators under strictly
  periodic skips. No countermeasure is specified yet.
