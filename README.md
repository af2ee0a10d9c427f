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

## Features

The table below lists what the repository holds today.

| Feature | State |
| --- | --- |
| Capture and re-sequencer: lane groups, lock, lock timeout, arrival-clock framing, rotation and tags, mid-code fill, missing words, early-termination and rotation checks | Built |
| Intervention scheduler: skip requests with PERIOD and PHASE cycling through three periods with a per-window phase dither, rotation, window timeline, bank swap | Built |
| Offset and gain application, coarse correction, fine first- and second-derivative correction | Built |
| Output rounding, overrange, fixed-rate AXI4-Stream with overflow counting | Built |
| Correlator bank: M adjacent-pair correlators with Mitchell's multiplier and the derivative correlator, every pair of every measured frame | Built |
| Skew solver: differences, power-of-two normalization, serial circulant U-pseudo-inverse product, residue and direction | Built |
| Offset and gain loops: per-tag sums at full rate, exactly zero-sum updates on stores with 16 extra fraction bits | Built |
| Loop supervisor: reject causes, three-rate agreement check, residue watch with snapshot, rollback and gear | Built |
| Coefficient store: zero-sum LMS update, whole-or-nothing saturation, snapshot, rollback, host load with zero-mean projection | Built |
| APB4 register file with registered responses, status, interrupt, counters, staging bank, two coefficient banks | Built |

The behaviour at the ports and registers is specified in `doc/interface.rst`. The review findings on the architecture
and the tests that cover them are in `doc/design_review.rst`, and the test plan is in `doc/verification.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Design sources, `skw.f` file list, lint waivers |
| `dv/` | Testbenches, array and divider models, bound checkers, Python models, test cases, planted-fault table |
| `doc/` | Specification, verification plan and review record |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration checks, synthesis configuration and per-unit cell count |
| `include/` | C register header |
| `scripts/` | Filter design, test and mutant scripts |

## Running

The test command is `make -j"$(nproc)" ci`. It runs `make lint` (Verilator `-Wall` and slang at every
configuration), `make elab` (Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net),
`make formal` (the SymbiYosys proofs), `make test` (Python checks, unit testbenches and the top-level cases against
the transaction model at every configuration) and `make mutants` (the planted faults of `dv/mutants/mutants.tsv`).
`make targets` (loop targets of the floating-point model at full length, about 12 minutes), `make synth`,
`make unit-cells` and `make filters` run outside CI. Python 3 with NumPy and SciPy is needed. The configurations
built are (M, N) = (16, 12), (8, 12), (4, 12), (2, 12), (16, 10) and (16, 14).

## Results

The table below gives figures per configuration, measured by `make test`. Latency is from the frame's nominal arrival
clock to its beat on the stream, and is the same for skip frames. The host-load SNDR is from the `host_load` case, a
-1 dBFS tone at 0.4 fs with sub-ADC skews of standard deviation 0.01 Ts, offset and gain errors and noise that limits
the ENOB to 11 bits, after the host loads the true coefficients. The loop SNDR is from the `loop_tone` case, the same
kind of input with the loop converging on its own for 20 windows of 2^10 frames, beside the floating-point figure with
the true coefficients. Every beat of these runs is bit-exact with the transaction model.

| (M, N) | Latency (clocks) | SNDR after host load | SNDR after 20 loop windows | True-coefficient SNDR |
| --- | --- | --- | --- | --- |
| (16, 12) | 20 | 65.7 dB | 63.2 dB | 65.6 dB |
| (8, 12) | 21 | 65.8 dB | 61.3 dB | 65.7 dB |
| (4, 12) | 22 | 65.8 dB | 65.5 dB | 65.8 dB |
| (2, 12) | 26 | 66.0 dB | 60.8 dB | 60.8 dB |
| (16, 10) | 19 | 53.9 dB | 53.1 dB | 53.9 dB |
| (16, 14) | 20 | 67.0 dB | 64.6 dB | 66.9 dB |

The loop targets of the requirements are measured at full length (L = 2^13) in the floating-point model of the same
rules by `make targets`, and are not yet measured on the RTL at that length. The table below compares them with the
targets.

| Target | Required | Measured | Source |
| --- | --- | --- | --- |
| Mean SNDR after 100 cycles, tones up to 0.88 Nyquist, M = 8 | 64.5 dB | 65.6 dB | `make targets` |
| Mean SNDR after 100 cycles, tones up to 0.88 Nyquist, M = 16 | 64.5 dB | 64.9 dB | `make targets` |
| Convergence of a sinusoid to within 1 dB | 40 cycles | 71 cycles at M = 8, 44 at M = 16 | `make targets` |
| Convergence of low-passed noise to within 1 dB | 400 cycles | 250 cycles at M = 8, 500 at M = 16 | `make targets` |
| Skew spurs on the three-AM-carrier input at M = 2, intervention on | 25 dB down | -64.4 dBc (-39.2 dBc before) | `make test`, `loop_am_carriers` |
| Coefficient movement under silence and clipping | 1 LSB over 50 windows | within 1 LSB over 8 rejected windows of each | `make test`, `loop_silence_clip` |
| Pipeline latency, identical through skips | 40 clocks | 19 to 26 clocks | `make test` |

Synthesis on ASAP7 with the stock OpenROAD flow runs to the floorplan stage with `make synth`, for the configurations
named in `SYN_CONFIGS`. The table below gives its figures at 1876 ps, before placement and with ideal clocks. Setup is
taken at the slow corner and hold at the fast corner.

| (M, N) | Cells | Worst setup slack | Worst hold slack |
| --- | --- | --- | --- |
| (2, 12) | 73,784 | +210 ps | +10 ps |
| (16, 12) | 413,872 | +54 ps | +10 ps |

The (2, 12) run is on the RTL as it stands. The (16, 12) run is on the RTL before its last two changes, the gear in
the offset and gain shifts and the doubling gear run, which add a few narrow adds and a 19-bit counter in units whose
paths are not the worst ones, and it has not been repeated.

Both sizes exceed the 40,000 cells up to which the whole block is laid out, so place and route is planned unit by unit
at M = 2 from one configuration and SDC. It has not been run. The table below gives the generic cell count of each unit
synthesized alone at M = 16 and N = 12 by `make unit-cells`, which shows where the area lies.

| Unit | Generic cells |
| --- | --- |
| `skw_capture` | 3,914 |
| `skw_sched` | 1,134 |
| `skw_og_cal` | 62,943 |
| `skw_coarse_corr` | 65,514 |
| `skw_fine_corr` | 215,610 |
| `skw_output` | 1,251 |
| `skw_corr_bank` | 17,099 |
| `skw_solver` | 15,696 |
| `skw_supervisor` | 5,120 |
| `skw_coef_store` | 32,677 |
| `skw_coef_banks` | 2,842 |
| `skw_regfile` | 14,294 |

## Known issues

Every check that fails, every target not yet met and every feature not yet built is listed below. The tests named here
stay in the suite and are listed in `dv/tests/known_issues.txt`, so they are reported without failing the run.

- The loop targets have not been measured on the RTL at their full length (L = 2^13, 100 cycles). They are measured
  in the floating-point model by `make targets`, and the RTL is compared bit for bit with the transaction model only
  in the short loop cases of `make test` (L = 2^10, 8 to 28 windows).
- Convergence of a sinusoid to within 1 dB of its final SNDR takes up to 71 cycles at M = 8 and 44 at M = 16 in the
  floating-point model, against 40 cycles, for tones at 0.34 fs and 0.44 fs. The first loop rules and the revised
  rules (dither, wider offset and gain stores, gear in the offset and gain steps) both miss it, and the revised
  figure is the best one.
- Low-passed noise at M = 16 comes within 1 dB of its final 55.3 dB only after 500 cycles in the floating-point
  model, against 400. M = 8 takes 250. The skew spread keeps falling after convergence at both sizes.
- A tone stationary at one rate at M = 16 and 0.0625 fs, followed by a sinusoid, converges in 43 cycles in the
  floating-point model against 40, because at low frequency the skew estimate takes up part of the gain residue.
- The stillness target under silence and clipping (1 LSB over 50 windows) is checked over 8 rejected windows of each
  in `loop_silence_clip`, not over 50.
- Tones just off k*fs/(2M) near the band edge under intervention lose SNDR, by more than 10 dB at M = 8 in study runs
  of the floating-point model (`dv/model/loop_study.py`, not part of `make targets`), because the segments between
  skips leave an uncancelled part of the 2-omega term that periodic skips line up. With intervention off such tones
  reach the full SNDR.
- `loop_stationary` fails at every configuration but (2, 12). A tone that drifts by a fraction of a cycle per window
  keeps that fraction at all three skip periods, so the agreement check lets a biased window through, and the
  offsets and gains move by more than 1 LSB in the short run. The floating-point C2 sweep (`make targets`) also
  shows skew errors above the converged spread and spur rises of 3 to 15 dB.
- `loop_noise_spread` fails at every configuration. At L = 2^10 a tone leaves the gear at zero, and the first
  wideband window moves the skews by the estimator noise of about 0.015 Ts at a step of 1/2.
- `loop_burst` fails at (4, 12) and (2, 12), where the return to noise is not a jump over the tone's reference at
  L = 2^10, so the case's premise does not hold. It passes at M = 8 and 16.
- `loop_freeze` and `loop_step_range` fail at (2, 12). The dithered rate-1 windows change the sign of the tone bias
  from window to window, so the residue under freeze rises 3.7 times where the case needs 4, and one move at
  SKEW_SHIFT 6 points away from the true skews.
- With intervention on and the reset values, a residue that grows gradually cannot order a rollback. The agreement
  check lets the residue at most double every two windows, and with REF_SHIFT 2 REF then trails it by less than the
  growth factor of 4.
- A tone that is stationary at one rate and gives S <= 0 there rejects every window of that rate, so its history entry
  never becomes valid and every loop holds for as long as the tone plays.
- `py_float_package` fails. Genie correction with the package filters at M = 16, N = 12 and 0.44 fs reaches 65.3 dB,
  1.7 dB under the mismatch-free figure, where the check allows 1.5 dB. The 64.5 dB target is met there.
- The capture proof runs at N = 8, because N = 12 did not converge within five minutes. The proof that the solver's
  update sums to zero is bounded (depth 16) at M = 2, because at M = 4 it had not finished after 15 minutes. At other
  sizes that property is checked by a simulation assertion only.
- Place and route has not been run, and synthesis has not been run at N = 14. At M = 16 the setup margin before
  placement is only 54 ps. The worst paths run from the measured-frame flag of the offset and gain statistics through
  its buffer tree into the 32-bit low part of the per-tag accumulators, and from the offset norm's low add into its
  carry flop. Both are expected to need a narrower split or a registered copy of the flag once wires are placed.
- Coverage has not been measured.
- The bound checkers leave the projected value of each host-load entry to the model comparison, and the capture
  checker does not see the early-termination error pulse, so that rule is checked through the frame's bad mark.
- The top-level testbench does not log PRDATA of writes, so PRDATA being zero in the completing clock of a write is
  checked by the register unit test and the register checker only.
