# ============================================================================
# random_mix.py : random traffic, lane faults, accesses and a reset
# ============================================================================

import numpy as np

from stimulus import (ARRAYS, DECISION_OFFSET, FIRST_SKIP_FRAME, REGISTERS, STATUS_BITS, STORE_FRACTION,
                      STORE_WIDTH, SWAP_OFFSET, WINDOW_GAP, LowpassNoise, Scenario, Tone, project_skews)

LOG2_L      = 10
LENGTH      = 1 << LOG2_L
ACCESS_GAP  = 40
QUIET       = 24
LAST_ACCESS = 1300

REGISTER_READS = ("ID", "CTRL", "CMD", "WINDOW", "INTV", "STEP", "REJECT", "CLIP_MAX", "SUPV", "STATUS", "IRQ_EN",
                  "STATE", "WINDOW_CNT", "MISSING_CNT", "ET_ERR_CNT", "ROT_ERR_CNT", "OVERFLOW_CNT", "SAT_CNT",
                  "ROLLBACK_CNT", "REFUSED_CNT")
READ_ONLY      = ("ID", "STATE", "WINDOW_CNT", "MISSING_CNT", "OVERFLOW_CNT", "REJECT_CNT", "DIAG_CAUSE",
                  "ACT_SKEW", "ACT_SKEW2", "SNAP_OFS")
UNMAPPED       = ((0x028, 0x040), (0x080, 0x100), (0x3C0, 0x1000))
ACCESS_KINDS   = ("read", "read", "read", "array_read", "array_read", "bad_read", "ctrl", "window", "intv", "intv",
                  "tuning", "status", "status", "irq_en", "clear", "stage", "bad_write")
FAULT_KINDS    = ("missing", "late", "flag")


def pick(rng, items):
    return items[int(rng.integers(len(items)))]


def random_strobe(rng):
    return 0xF if rng.random() < 0.7 else int(rng.integers(16))


def random_period(rng, lm):
    log2_period = 2 if rng.random() < 0.35 else int(rng.integers(2, LOG2_L - lm + 1))
    return log2_period, int(rng.integers(1 << log2_period))


def intv_word(rng, lm, legal):
    log2_period, phase = random_period(rng, lm)
    if not legal and rng.random() < 0.2:
        log2_period = int(rng.integers(2))
    elif not legal and rng.random() < 0.5:
        log2_period = int(rng.integers(LOG2_L - lm + 1, 32))
    elif not legal:
        phase = int(rng.integers(1 << log2_period, 1 << 16))
    return phase << 16 | int(rng.integers(1 << 11)) << 5 | log2_period


def bad_address(rng, m):
    if rng.random() < 0.3:
        return pick(rng, [offset for offset, _ in REGISTERS.values()]) + int(rng.integers(1, 4))
    spans = list(UNMAPPED) + [(base + 4 * m, base + 0x40) for base, *_ in ARRAYS.values() if m < 16]
    low, high = pick(rng, spans)
    return low + 4 * int(rng.integers((high - low) // 4))


def refused_skews(rng, m):
    """Staged skews whose zero-mean projection leaves the store range."""
    if m == 2:
        return [-(1 << (STORE_WIDTH - 1)), (1 << (STORE_WIDTH - 1)) - 1]
    step = int(rng.uniform(0.09, 0.124) * 2**STORE_FRACTION) * pick(rng, (1, -1))
    skews = [-step] * m
    skews[int(rng.integers(m))] = step
    return skews


# ============================================================================
# Random register access
# ============================================================================

def random_access(scenario, rng, clock):
    m, lm = scenario.m, scenario.lm
    kind = pick(rng, ACCESS_KINDS)
    word = int(rng.integers(1 << 32))
    legal = rng.random() < 0.6
    strobe = random_strobe(rng)

    if kind == "read":
        scenario.read(pick(rng, REGISTER_READS), clock=clock)
    elif kind == "array_read":
        scenario.read(pick(rng, tuple(ARRAYS)), index=int(rng.integers(m)), clock=clock)
    elif kind == "bad_read":
        scenario.read_address(bad_address(rng, m), clock=clock, label="refused read")
    elif kind == "bad_write":
        if rng.random() < 0.5:
            scenario.write_address(bad_address(rng, m), word, strobe, clock=clock, label="refused write")
        else:
            name = pick(rng, READ_ONLY)
            scenario.write(name, word, index=0 if name in ARRAYS else None, clock=clock, strobe=strobe)

    # loops stay off, so only INTV_EN, FREEZE and reserved bits move
    elif kind == "ctrl":
        scenario.write("CTRL", word & ~0x1F | word & 0x10 | 0x08, clock=clock, strobe=strobe)
    elif kind == "window":
        log2_l = LOG2_L if legal else pick(rng, (*range(LOG2_L), *range(17, 32)))
        scenario.write("WINDOW", word & ~0x1F | log2_l, clock=clock, strobe=strobe)
    elif kind == "intv":
        scenario.write("INTV", intv_word(rng, lm, legal), clock=clock, strobe=strobe)
    elif kind == "tuning":
        scenario.write(pick(rng, ("STEP", "REJECT", "CLIP_MAX", "SUPV")), word, clock=clock, strobe=strobe)

    # status, enables and commands
    elif kind == "status":
        scenario.write("STATUS", word, clock=clock, strobe=strobe)
    elif kind == "irq_en":
        scenario.write("IRQ_EN", word & ~(1 << STATUS_BITS["WIN_REJECT"]), clock=clock, strobe=strobe)
    elif kind == "clear":
        scenario.write("CMD", word & ~0x1 | 0x2 if strobe & 1 else word, clock=clock, strobe=strobe)

    # staged skews get only illegal words and staged offsets and gains stay in the inner half of their fields,
    # so the host loads keep their outcome
    elif kind == "stage":
        name = pick(rng, ("STAGE_SKEW", "STAGE_OFS", "STAGE_GAIN"))
        width = ARRAYS[name][2]
        index = int(rng.integers(m))
        if legal and name != "STAGE_SKEW":
            value = int(rng.integers(-(1 << (width - 2)), 1 << (width - 2))) & 0xFFFFFFFF
            scenario.write(name, value, index=index, clock=clock, strobe=strobe)
        else:
            scenario.write(name, word & ((1 << width) - 1) | 1 << (width - 1), index=index, clock=clock)


# ============================================================================
# Case
# ============================================================================

def build(m, n, seed):
    rng = np.random.default_rng([seed, m, n, 53])
    reset_clock = int(rng.integers(2600, 3600))
    reset_length = int(rng.integers(1, 7))
    release = reset_clock + reset_length
    scenario = Scenario(m, n, seed, clocks=release + 1480 + int(rng.integers(600)))
    lm = scenario.lm

    # input and settings of the first lock
    if rng.random() < 0.5:
        scenario.play(Tone(float(rng.uniform(0.01, 0.49)), amplitude=float(rng.uniform(0.5, 1.05)),
                           phase=float(rng.uniform(0, 2 * np.pi))))
    else:
        scenario.play(LowpassNoise(rms=float(rng.uniform(0.12, 0.3)), seed=int(rng.integers(1000))))
    log2_period, phase = random_period(rng, lm)
    scenario.configure(log2_l=LOG2_L, log2_period=log2_period, phase=phase, intervention=True)

    # reset under traffic, lanes back in the first clocks after it
    scenario.reset(reset_clock, length=reset_length)
    scenario.start_array(1, int(rng.integers(4)))
    lock = scenario.lock_clock(1)
    frames = (reset_clock - scenario.lock_clock(0), scenario.clocks - lock)
    actions = []

    def after_reset():
        access_clock = int(rng.integers(reset_clock - 1, release + 3))
        if rng.random() < 0.5:
            scenario.read(pick(rng, ("CTRL", "INTV", "STATE", "STATUS", "ID", "WINDOW_CNT")), clock=access_clock)
        else:
            scenario.write("IRQ_EN", int(rng.integers(1 << 12)) & ~(1 << STATUS_BITS["WIN_REJECT"]),
                           clock=access_clock)
        log2_period, phase = random_period(rng, lm)
        scenario.configure(epoch=1, log2_l=LOG2_L, log2_period=log2_period, phase=phase, intervention=True)

    actions.append((reset_clock - 1, after_reset))

    # host loads, one possibly refused, the second possibly meeting the first decision
    decision = FIRST_SKIP_FRAME + LENGTH + DECISION_OFFSET
    load_frames = [(0, int(rng.integers(70, 1000)))]
    second = pick(rng, ("none", "window", "collide", "dropped", "relock"))
    latest = frames[0] - 6 * m - 2 * QUIET
    if second == "window":
        load_frames.append((0, int(rng.integers(1350, 2400))))
    elif second == "collide":
        load_frames.append((0, decision - 6 * m - 1 + int(rng.integers(-2, 3))))
    elif second == "dropped" and latest > 2620:
        load_frames.append((0, int(rng.integers(2600, latest))))
    elif second != "none":
        load_frames.append((1, int(rng.integers(70, 1150))))
    refused = int(rng.integers(3))
    for number, (epoch, frame) in enumerate(load_frames):
        skews = refused_skews(rng, m) if number == refused else None
        if skews is not None and project_skews(skews, m)[1]:
            raise ValueError("the refused pattern projects inside the store range")
        load_clock = scenario.frame_clock(frame, epoch)
        actions.append((load_clock, lambda clock=load_clock, skews=skews: scenario.host_load(clock, skew=skews)))

    # reads after every decision, reads and a setting write across every swap
    def read(name, clock=None):
        return lambda: scenario.read(name, index=int(rng.integers(m)) if name in ARRAYS else None, clock=clock)

    def write_intv():
        return lambda: scenario.write("INTV", intv_word(rng, lm, True))

    for epoch in (0, 1):
        for start in range(FIRST_SKIP_FRAME, frames[epoch] - LENGTH - SWAP_OFFSET - 2 * QUIET, LENGTH + WINDOW_GAP):
            decision_clock = scenario.frame_clock(start + LENGTH + DECISION_OFFSET + 12, epoch)
            swap_clock = scenario.frame_clock(start + LENGTH + SWAP_OFFSET, epoch) - int(rng.integers(7))
            actions += [(decision_clock, read("STATUS", decision_clock)), (decision_clock, read("STATE")),
                        (decision_clock, read("REFUSED_CNT"))]
            actions += [(swap_clock, read("ACT_SKEW", swap_clock)), (swap_clock, write_intv())]
            actions += [(swap_clock, read(name))
                        for name in ("ACT_OFS", "ACT_SKEW", "ACT_GAIN", "SNAP_SKEW", "STATE")]

    # random accesses away from the reset
    for _ in range((lock + LAST_ACCESS) // ACCESS_GAP):
        clock = int(rng.integers(20, lock + LAST_ACCESS))
        if not reset_clock - QUIET <= clock < lock + 48:
            actions.append((clock, lambda clock=clock: random_access(scenario, rng, clock)))
    for _, action in sorted(actions, key=lambda item: item[0]):
        action()

    # lane faults
    faulted = []
    for _ in range(int(rng.integers(3, 7))):
        epoch = int(rng.random() < frames[1] / sum(frames))
        lane, frame = int(rng.integers(m)), int(rng.integers(1, frames[epoch] - 10))
        if not any(entry[:2] == (epoch, lane) and abs(entry[2] - frame) <= 3 for entry in faulted):
            faulted.append((epoch, lane, frame))
            scenario.fault(pick(rng, FAULT_KINDS), lane, frame, epoch)

    # TREADY low stretches, one near the first beat of each lock
    first_beat = scenario.frame_clock(16)
    for epoch in (0, 1):
        scenario.tready_low(scenario.frame_clock(16, epoch) + int(rng.integers(15, 30)), int(rng.integers(1, 20)))
    for _ in range(int(rng.integers(2, 6))):
        scenario.tready_low(int(rng.integers(first_beat, scenario.clocks - 50)), int(rng.integers(1, 40)))
    scenario.tready_random(int(rng.integers(first_beat, scenario.clocks - 500)), int(rng.integers(100, 400)),
                           low_probability=float(rng.uniform(0.2, 0.6)))

    # final readback
    scenario.read("STATUS", clock=scenario.frame_clock(FIRST_SKIP_FRAME + LENGTH + SWAP_OFFSET + 8, 1))
    for name in ("STATE", "WINDOW_CNT", "MISSING_CNT", "ET_ERR_CNT", "ROT_ERR_CNT", "OVERFLOW_CNT", "REFUSED_CNT",
                 "CTRL", "INTV", "WINDOW", "IRQ_EN"):
        scenario.read(name)
    for index in range(m):
        scenario.read("ACT_SKEW", index=index)
    scenario.read("SNAP_SKEW", index=int(rng.integers(m)))

    # window acceptance stays open to the checker while the supervisor is not built
    scenario.expect.update(estimator=False, reset_clock=reset_clock, load_frames=load_frames,
                           refused_load=refused if refused < len(load_frames) else None)
    return scenario
