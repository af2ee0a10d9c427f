# ============================================================================
# loop_rollback_load.py : snapshot guard meets freeze and a host load
# ============================================================================

import math

import numpy as np

from stimulus import (STATUS_BITS, STORE_FRACTION, Scenario, SkewDrift, Tone, coherent_frequency, loop_clocks,
                      project_skews)

WINDOWS      = 56
DRIFT        = 10
SIZE         = 0.0005
GROWTH       = 1.2
STOP         = 27
FROZEN       = 39
LOAD         = 42
SNAP_RUN     = 4
REF_SHIFT    = 2
GROWTH_SHIFT = 2
SNAPSHOT     = 1 << STATUS_BITS["SNAPSHOT"]
ROLLBACK     = 1 << STATUS_BITS["ROLLBACK"]
LOADED       = 1 << STATUS_BITS["LOAD_DONE"]

# The growth of loop_rollback_drift orders a rollback by window 35 at every configuration and stops at step STOP, in
# window DRIFT + STOP. The snapshot guard is then on, and REF stays far above twice the held residue while the loop
# catches up with skews 0.07 Ts away. FREEZE holds windows FROZEN to LOAD, where nothing may move and no snapshot or
# rollback may come. The host load in window LOAD is carried out under FREEZE with the skews that the input has
# reached, so it ends the guard and clears the held residue. The agreement history refills in two windows, the first
# applied window sets REF, and the first good run of SNAP_RUN windows after it takes the snapshot. Whether a window
# is good depends on its residue against REF and on the sign of its direction product, which no register shows. At
# the noise floor the residue of one rate can lie more than REF/8 above that of the window that set REF, which is a
# climb window when the direction is positive, so the snapshot is judged against the good runs that the read
# residues allow rather than a fixed count. A guard still on with the cleared residue would allow no good window for
# 8 << REF_SHIFT applied windows, far past the end of the case.


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.27, 1024 * m), amplitude=0.891, phase=2.1)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]

    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    drift = SkewDrift(tone, m, scenario.frame_clock(plan[DRIFT]["start"] - 128), pattern, SIZE, growth=GROWTH,
                      step_clocks=step, stop=STOP)
    scenario.play(drift)

    emerge = DRIFT + math.ceil(math.log(8) / math.log(GROWTH))
    names = ("ACT_SKEW", "SNAP_SKEW")
    status = ("STATUS", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT")
    for window in plan[:emerge]:
        scenario.read_window(window, names=names, status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[emerge:FROZEN - 1]:
        scenario.read_window(window, names=names, status=status)

    # FREEZE written while window FROZEN - 1 measures is sampled for window FROZEN, and cleared for window LOAD + 1
    scenario.write("CTRL", clock=scenario.frame_clock(plan[FROZEN - 1]["start"] + 100), FREEZE=1)
    for window in plan[FROZEN - 1:LOAD]:
        scenario.read_window(window, names=names, status=status)
    truth = scenario.skew_truth()
    offset = np.round(pattern * drift.amount(STOP) * 2**STORE_FRACTION).astype(int)
    staged = [value + int(extra) for value, extra in zip(truth, offset)]
    scenario.host_load(clock=scenario.frame_clock(plan[LOAD]["start"] + 64), skew=staged)
    scenario.write("CTRL", clock=scenario.frame_clock(plan[LOAD]["start"] + 100), FREEZE=0)
    scenario.clear_status("SNAPSHOT", "SATURATE")
    for window in plan[LOAD:]:
        scenario.read_window(window, names=names, status=status)

    # premise: every drift window accepted, a rollback before the growth ends
    swap = {number: scenario.frame_clock(window["swap"]) for number, window in enumerate(plan)}
    end = DRIFT + STOP
    scenario.expect_property("field", "every drift window accepted", register="DIAG_CAUSE", mask=0x3F, value=0,
                             **{"from": swap[DRIFT]})
    scenario.expect_property("counter", "rollback during the growth", register="ROLLBACK_CNT", min=1,
                             **{"from": swap[end], "to": swap[end + 1] - 1})

    # the guard holds the snapshot from the growth to the load, and nothing moves under FREEZE
    scenario.expect_property("still", "snapshot held up to the load", registers=["SNAP_SKEW"], tolerance=0,
                             **{"from": swap[emerge - 1], "to": swap[LOAD] - 1})
    scenario.expect_property("field", "no snapshot up to the load", register="STATUS", mask=SNAPSHOT, value=0,
                             **{"from": swap[emerge], "to": swap[LOAD] - 1})
    scenario.expect_property("still", "nothing moves under freeze", registers=["ACT_SKEW", "SNAP_SKEW", "ROLLBACK_CNT"],
                             tolerance=0, **{"from": swap[FROZEN - 1], "to": swap[LOAD] - 1})

    # the load under FREEZE is carried out and ends the guard
    projected = project_skews(staged, m)[0]
    loaded = {"from": swap[LOAD], "to": swap[LOAD + 1] - 1}
    for name in names:
        scenario.expect_property("equals", f"{name} loaded under freeze", register=name, values=projected,
                                 what="projected staged skews", **loaded)
    scenario.expect_property("field", "load done", register="STATUS", mask=LOADED | ROLLBACK,
                             value=LOADED | ROLLBACK, **loaded)
    scenario.expect_property("load_snapshot", "snapshot in the first good run after the load",
                             swaps=list(swap.values()), start=LOAD, ref_shift=REF_SHIFT, growth_shift=GROWTH_SHIFT,
                             snap_run=SNAP_RUN)
    scenario.expect_property("field", "snapshot taken after the load", register="STATUS", mask=SNAPSHOT,
                             value=SNAPSHOT, **{"from": swap[WINDOWS - 1]})
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
