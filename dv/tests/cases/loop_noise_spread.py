# ============================================================================
# loop_noise_spread.py : skew spread on low-passed noise after a tone
# ============================================================================

from stimulus import LowpassNoise, Scenario, Sequence, Tone, coherent_frequency, loop_clocks

MEASURED = 1024
CHANGE   = 128

# The 400 noise windows of the settling target at CI length: TONE windows converge on a tone, then NOISE windows of
# noise low-passed to 0.88 Nyquist. GEAR_RUN 2 lets the gear rise within that length, and AGREE_SHIFT 3 lets most noise
# windows reach the residue watch instead of being held. The spread is the rms distance of the active skews from the
# array's zero-mean skews. At the end of the noise phase it is the mean over the last SPAN sets, and it must not exceed
# the spread of the bank in effect when the noise starts, nor the mean over the first half of the noise phase, nor the
# spread with no correction (design review, row B2).
TONE  = 8
NOISE = 20
SPAN  = 4


def build(m, n, seed):
    windows = TONE + NOISE
    clocks = loop_clocks(windows)
    scenario = Scenario(m, n, seed, clocks=clocks)
    tone = Tone(coherent_frequency(0.31, MEASURED * m), amplitude=0.891, phase=0.4)
    noise = LowpassNoise(rms=0.22, band=0.88, seed=seed + 31, period=1 << max(19, (clocks * m).bit_length()))
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("SUPV", GEAR_RUN=2)
    scenario.write("AGREE", AGREE_SHIFT=3)
    plan = scenario.windows()[:windows]
    scenario.play(Sequence(m, [(0, tone), (scenario.frame_clock(plan[TONE]["start"] - CHANGE), noise)]))
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",),
                             status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT"))
    truth = scenario.skew_truth()

    # sets read after the swaps of windows first to last; window 0 holds every loop, so its set is all zero
    def after(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]),
                "to": scenario.frame_clock(plan[first if last is None else last]["swap"]) + 600}

    half = TONE + NOISE // 2
    end = after(windows - SPAN, windows - 1)
    for label, first in (("when the noise starts", after(TONE - 1)),
                         ("over the first half of the noise", after(TONE, half - 1)),
                         ("with no correction", after(0))):
        scenario.expect_property("spread", f"skew spread at the end of the noise at most that {label}",
                                 register="ACT_SKEW", truth=truth, first=first, last=end, factor=1.0)
    scenario.expect_property("field_rises", "gear rises on noise", register="STATE", field="GEAR", shift=8, width=4,
                             first=after(TONE - 1), last=after(windows - 1))
    scenario.expect_property("converges", "the tone converges first", register="ACT_SKEW", truth=truth,
                             first=after(0), last=after(TONE - 1), ratio=0.25)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
