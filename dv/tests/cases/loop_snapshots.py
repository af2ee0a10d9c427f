# ============================================================================
# loop_snapshots.py : snapshots keep coming through level and input changes
# ============================================================================

from stimulus import STATUS_BITS, LowpassNoise, Scenario, Sequence, Tone, coherent_frequency, loop_clocks

MEASURED = 1024
CHANGE   = 128
SNAPSHOT = 1 << STATUS_BITS["SNAPSHOT"]

# The case of row R6 of the design review at CI length, six to eight windows of each input. SNAP_RUN 2 and REF_SHIFT 1
# let the residue watch take a snapshot within a phase of that length after the residue steps up on noise, and
# AGREE_SHIFT 3 lets most noise windows reach the residue watch instead of being held. REF_SHIFT 1 brings REF within the
# climb margin of the noise residue after one or two windows, where REF_SHIFT 2 left the noise phase at M = 4 without a
# pair of windows below it.
PHASES = (("tone", 8), ("quiet", 6), ("tone", 6), ("noise", 8))


def build(m, n, seed):
    windows = sum(count for _, count in PHASES)
    clocks = loop_clocks(windows)
    scenario = Scenario(m, n, seed, clocks=clocks)
    tone = Tone(coherent_frequency(0.37, MEASURED * m), amplitude=0.891, phase=0.7)
    signals = {
        "tone":  tone,
        "quiet": Tone(tone.freq, amplitude=0.0891, phase=0.7),
        "noise": LowpassNoise(rms=0.22, band=0.88, seed=seed + 23, period=1 << max(19, (clocks * m).bit_length())),
    }
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("SUPV", SNAP_RUN=2, REF_SHIFT=1)
    scenario.write("AGREE", AGREE_SHIFT=3)
    plan = scenario.windows()[:windows]

    # each input starts in the gap before its first window, after the previous decision's measurement
    parts, first, spans = [], 0, []
    for kind, count in PHASES:
        start = 0 if first == 0 else scenario.frame_clock(plan[first]["start"] - CHANGE)
        parts.append((start, signals[kind]))
        spans.append((kind, first, first + count))
        first += count
    scenario.play(Sequence(m, parts))

    # the bank in effect for every window and the snapshot after it; SNAPSHOT is read and cleared after the
    # last swap of each phase, before the next phase's first decision
    names = ("ACT_SKEW", "SNAP_SKEW")
    status = ("DIAG_CAUSE", "DIAG_RESIDUE", "STATE")
    for _, first, stop in spans:
        for window in plan[first:stop - 1]:
            scenario.read_window(window, names=names, status=status)
        scenario.read_window(plan[stop - 1], names=names, status=status + ("STATUS",))
        scenario.clear_status("SNAPSHOT")
    scenario.read("ROLLBACK_CNT")

    # a snapshot is taken in each phase, and it holds a bank that was in effect during that phase
    for number, (kind, first, stop) in enumerate(spans):
        label = f"phase {number} ({kind}, windows {first} to {stop - 1})"
        in_effect = scenario.frame_clock(plan[first - 1]["swap"]) if first else 0
        last_swap = scenario.frame_clock(plan[stop - 1]["swap"])
        after_last = {"from": last_swap, "to": last_swap + 600}
        scenario.expect_property("field", f"snapshot taken in {label}", register="STATUS", mask=SNAPSHOT,
                                 value=SNAPSHOT, **after_last)
        scenario.expect_property("member", f"snapshot of {label} from its own banks", register="SNAP_SKEW",
                                 reference="ACT_SKEW", reference_from=in_effect, reference_to=last_swap - 1,
                                 **after_last)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.expect_property("sum", "snapshot sum zero", register="SNAP_SKEW", value=0)
    return scenario
