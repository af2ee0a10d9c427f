# ============================================================================
# loop_deriv.py : a tone at fs/8 at several phases keeps S positive
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import Scenario, Sequence, Tone, loop_clocks

PHASES = 4
EACH   = 2
CHANGE = 128


def build(m, n, seed):
    windows = PHASES * EACH
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows))
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # each phase plays for EACH windows, switched in the gap
    parts = []
    for number in range(PHASES):
        start = 0 if number == 0 else scenario.frame_clock(plan[number * EACH]["start"] - CHANGE)
        parts.append((start, Tone(Fraction(1, 8), amplitude=0.891, phase=float(np.pi * number / PHASES + 0.1))))
    scenario.play(Sequence(m, parts))
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",), status=("DIAG_DERIV", "DIAG_CAUSE"))

    scenario.expect_property("field", "S > 0 in every window", register="DIAG_DERIV", mask=0x100, value=0x100,
                             min_reads=windows)
    scenario.expect_property("field", "no derivative rejection", register="DIAG_CAUSE", mask=0x20, value=0,
                             min_reads=windows)
    return scenario
