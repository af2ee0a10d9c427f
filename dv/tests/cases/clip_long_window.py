# ============================================================================
# clip_long_window.py : every sample clipped through a window of 2^14 frames
# ============================================================================

from fractions import Fraction
from math import pi

from stimulus import Scenario, Tone, loop_clocks

LOG2_L = 14
CLIP_MAX = (1 << 17) - 1


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(1, log2_l=LOG2_L))

    # A tone at an odd multiple of fs/(2M) samples only 2M phases. Placed halfway between them and driven far
    # past full scale, it clips every sample while its sign still changes from frame to frame.
    k = min(range(1, 2 * m, 2), key=lambda odd: abs(odd - 0.75 * m))
    scenario.play(Tone(Fraction(k, 2 * m), amplitude=100.0, phase=pi / (2 * m)))

    # the period stays at its reset value, so the window can grow past it
    scenario.configure(log2_l=LOG2_L, log2_period=13 - scenario.lm, intervention=False, loops=True)
    scenario.write("CLIP_MAX", CLIP_MAX)
    window = scenario.window(0)
    if window["length"] != 1 << LOG2_L:
        raise ValueError("window 0 was not sampled with L = 2^14")
    scenario.read_window(window, names=("ACT_SKEW",), status=("DIAG_CAUSE", "REJECT_CNT", "STATUS"))

    # M * L clipped samples: from M = 8 on more than the largest CLIP_MAX, at M = 16 past the count's width
    clipped = m << LOG2_L
    swap = scenario.frame_clock(window["swap"])
    scenario.expect_property("field", "clip cause as the count demands", register="DIAG_CAUSE", mask=0x08,
                             value=0x08 if clipped > CLIP_MAX else 0, **{"from": swap, "to": swap + 400})
    scenario.expect.update(clipped_samples=clipped)
    return scenario
