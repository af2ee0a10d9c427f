# ============================================================================
# loop_silence_clip.py : silence and clipping mid-convergence, then a tone
# ============================================================================

from stimulus import Scenario, Sequence, Silence, Tone, clipping_tone, coherent_frequency, loop_clocks

MEASURED = 1024
CHANGE   = 128

# input of each run of windows; the 50 still windows of the target are scaled to eight for CI length
PHASES = (("tone", 3), ("silence", 3), ("clipping", 3), ("silence", 2), ("tone", 11))


def build(m, n, seed):
    windows = sum(count for _, count in PHASES)
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows))
    tone = Tone(coherent_frequency(0.29, MEASURED * m), amplitude=0.891, phase=1.1)
    signals = {"tone": tone, "silence": Silence(), "clipping": clipping_tone(0.1713, overdrive=2.0)}
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # each input starts in the gap before its first window, after the previous decision's measurement
    parts, first = [], 0
    for kind, count in PHASES:
        start = 0 if first == 0 else scenario.frame_clock(plan[first]["start"] - CHANGE)
        parts.append((start, signals[kind]))
        first += count
    scenario.play(Sequence(m, parts))
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW"))
    scenario.read("REJECT_CNT")
    scenario.read("WINDOW_CNT")

    # nothing moves from the last tone window's swap to the first tone window after the still run
    still_first = PHASES[0][1]
    still_last = still_first + sum(count for _, count in PHASES[1:4])
    still_from = scenario.frame_clock(plan[still_first - 1]["swap"])
    still_to = scenario.frame_clock(plan[still_last - 1]["end"])
    scenario.expect_property("still", "no coefficient moves while rejected",
                             registers=["ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW"], tolerance=1,
                             **{"from": still_from, "to": still_to})
    # the power or clip cause rejects, whatever the derivative check makes of the input, and holds no loop
    causes = {"silence": 0x04, "clipping": 0x08}
    first = 0
    for kind, count in PHASES:
        if kind in causes:
            scenario.expect_property(
                "field", f"{kind} rejected", register="DIAG_CAUSE", mask=0x1C0 | causes[kind], value=causes[kind],
                min_reads=count, **{"from": scenario.frame_clock(plan[first]["swap"]),
                                    "to": scenario.frame_clock(plan[first + count - 1]["end"])})
        first += count
    scenario.expect_property("counter", "eight windows rejected", register="REJECT_CNT", min=8, max=8)

    # the tone converges again after the still run
    last = plan[-1]
    scenario.expect_property("converges", "skews converge again", register="ACT_SKEW",
                             truth=scenario.skew_truth(), first={"from": still_from, "to": still_to},
                             last={"from": scenario.frame_clock(last["swap"])}, ratio=0.25)
    scenario.measure("after", last["swap"] - MEASURED - 200, MEASURED, signal_freq=tone.freq, coefficients="truth")
    return scenario
