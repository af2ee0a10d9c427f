# ============================================================================
# loop_still_long.py : 50 silent and 50 clipped windows mid-convergence
# ============================================================================

from stimulus import Scenario, Sequence, Silence, Tone, clipping_tone, coherent_frequency, loop_clocks

TONE     = 10
STILL    = 50
MEASURED = 1024
CHANGE   = 128
BANKS    = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")

# DIAG_CAUSE bit that rejects each still input
CAUSES = {"silence": 0x04, "clipping": 0x08}


def still_run(m, n, seed, log2_l):
    """A tone for TONE windows, then STILL windows of silence and STILL of full-scale clipping, every bank read
    after every swap. The spans of the figures go in expect["target"]."""
    phases = (("tone", TONE), ("silence", STILL), ("clipping", STILL))
    windows = sum(count for _, count in phases)
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=log2_l))
    tone = Tone(coherent_frequency(0.29, MEASURED * m), amplitude=0.891, phase=1.1)
    signals = {"tone": tone, "silence": Silence(), "clipping": clipping_tone(0.1713, overdrive=2.0)}
    scenario.configure(log2_l=log2_l, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # each input starts in the gap before its first window, after the previous decision's measurement
    parts, first = [], 0
    for kind, count in phases:
        start = 0 if first == 0 else scenario.frame_clock(plan[first]["start"] - CHANGE)
        parts.append((start, signals[kind]))
        first += count
    scenario.play(Sequence(m, parts))

    # the last read of each window ends its span
    read_end = []
    for window in plan:
        scenario.read_window(window, names=BANKS, status=("DIAG_CAUSE", "REJECT_CNT"))
        read_end.append(scenario.ops[-1]["end"])
    scenario.read("WINDOW_CNT")
    scenario.read("ROLLBACK_CNT")

    # a span runs from the swap before an input's first window to the reads after its last one
    spans, causes, first = {}, {}, 0
    for kind, count in phases:
        last = first + count - 1
        spans[kind] = {"from": scenario.frame_clock(plan[first - 1]["swap"]) if first else 0, "to": read_end[last]}
        causes[kind] = {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[last]}
        first += count
    for kind, bit in CAUSES.items():
        scenario.expect_property("still", f"no coefficient moves over the {kind} windows", registers=list(BANKS),
                                 tolerance=1, **spans[kind])
        scenario.expect_property("field", f"{kind} rejected", register="DIAG_CAUSE", mask=0x1C0 | bit, value=bit,
                                 min_reads=STILL, **causes[kind])
    scenario.expect_property("counter", "no tone window rejected", register="REJECT_CNT", max=0, **spans["tone"])
    scenario.expect_property("counter", "every still window rejected", register="REJECT_CNT", min=2 * STILL,
                             max=2 * STILL, **{"from": scenario.frame_clock(plan[-1]["swap"])})
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0)
    scenario.expect["target"] = {"kind": "still", "registers": list(BANKS), "windows": windows,
                                 "spans": {kind: spans[kind] for kind in CAUSES}}
    return scenario


def build(m, n, seed):
    return still_run(m, n, seed, log2_l=10)
