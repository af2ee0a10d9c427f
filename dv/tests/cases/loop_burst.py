# ============================================================================
# loop_burst.py : a tone burst inside wideband input keeps the gear
# ============================================================================

from stimulus import LowpassNoise, Scenario, Sequence, Tone, loop_clocks, skip_aligned_frequency

# Row C1 of the design review runs 15 burst windows after about 128 on noise at gear 8, where REF decays far enough that
# the return to noise is a jump. CI starts from a load of the array's coefficients and runs 14, 4 and 6 windows with
# GEAR_RUN 1 and REF_SHIFT 1, so the gear rises and REF follows the burst within CI length. The three step shifts are
# written 8 above their reset values, the steps of gear 8, so the noise windows leave the coefficients near the loaded
# ones. The burst tone sits on a skip-aligned frequency, so its residue is the floor of a few hundred, against tens of
# thousands on noise at L = 2^10, and the return to noise is a jump over four times REF at the reset GROWTH_SHIFT. At
# M = 2 the noise residue of a window is the magnitude of a single estimate, so the first window that counts toward the
# gear comes late, up to the tenth in the model's draws, and NOISE leaves room for it. AGREE_SHIFT 3 lets the residue
# watch see most noise windows at M = 2 too. It holds the first two noise windows after the burst, and the watch sees
# the jump in the third.
NOISE  = 14
BURST  = 4
AFTER  = 6
CHANGE = 128
STEP_SHIFTS = {"SKEW_SHIFT": 9, "OFS_SHIFT": 10, "GAIN_SHIFT": 10}


def build(m, n, seed):
    windows = NOISE + BURST + AFTER
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows))
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("STEP", **STEP_SHIFTS)
    scenario.write("SUPV", GEAR_RUN=1, REF_SHIFT=1)
    scenario.write("AGREE", AGREE_SHIFT=3)
    scenario.host_load(clock=scenario.frame_clock(100))
    plan = scenario.windows()[:windows]

    noise = LowpassNoise(rms=0.22, band=0.88, seed=seed + 17)
    burst = Tone(skip_aligned_frequency(0.4137), amplitude=0.891, phase=0.9)
    scenario.play(Sequence(m, [(0, noise), (scenario.frame_clock(plan[NOISE]["start"] - CHANGE), burst),
                               (scenario.frame_clock(plan[NOISE + BURST]["start"] - CHANGE), noise)]))
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",),
                             status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT"))

    before_burst = scenario.frame_clock(plan[NOISE - 1]["swap"])
    scenario.expect_property("counter", "gear raised on noise", register="STATE", field="GEAR", shift=8, width=4,
                             min=1, max=15, **{"from": before_burst, "to": before_burst + 400})
    scenario.expect_property("monotonic", "gear never falls through the burst", register="STATE", field="GEAR",
                             shift=8, width=4, **{"from": before_burst})
    after_burst = scenario.frame_clock(plan[NOISE + BURST - 1]["swap"])
    scenario.expect_property("rises", "return to noise is a jump", register="DIAG_RESIDUE", factor=2,
                             first={"from": after_burst, "to": after_burst + 400},
                             last={"from": scenario.frame_clock(plan[NOISE + BURST]["swap"]),
                                   "to": scenario.frame_clock(plan[NOISE + BURST]["swap"]) + 400})
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
