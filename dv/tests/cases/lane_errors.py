# ============================================================================
# lane_errors.py : late, lost, spurious and wrongly flagged lane words
# ============================================================================

from stimulus import Scenario, Tone, group_delay


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=1400)
    scenario.play(Tone(0.2813, amplitude=0.8))
    release = scenario.resets[0][1]
    scenario.start_array(0, 12)
    scenario.spurious_valid(1, release + 5)
    scenario.configure(log2_l=10, intervention=True)

    skips = set(scenario.skip_frames(0))
    late = next(f for f in range(300, 400) if not {f + 1, f + 2} & skips)
    scenario.late_word(m - 1, late)
    scenario.missing_word(0, 400)

    skip = next(f for f in sorted(skips) if f >= 500)
    rotation = int(scenario.block_rotation(0, [skip - 1])[0])
    flagged = [lane for lane in range(m) if lane != rotation]
    lane = next((lane for lane in (2, 3, 1) if lane in flagged and m >= 4), flagged[0])
    scenario.wrong_flag(lane, skip - 1)

    # a word lost where an early-terminated one was due
    later = next(f for f in sorted(skips) if f >= skip + 100)
    later_rotation = int(scenario.block_rotation(0, [later - 1])[0])
    scenario.missing_word((later_rotation + 1) % m, later - 1)

    scenario.read("MISSING_CNT", clock=scenario.frame_clock(skip + 100))
    scenario.read("ET_ERR_CNT")
    scenario.read("ROT_ERR_CNT")
    scenario.read("STATUS")

    decision = scenario.window(0)["decision"]
    scenario.read("WINDOW_CNT", clock=scenario.frame_clock(decision + 20))
    scenario.expect.update(missing_words=3, et_error_frames=1, rotation_error_frames=0,
                           status_bits=["MISSING", "ET_ERR"], wrong_flag_lane=lane,
                           late_lane_group=group_delay(m - 1, m))
    return scenario
