# ============================================================================
# register_readback.py : every register written and read back
# ============================================================================

from stimulus import FIELDS, Scenario, Tone, loop_clocks

READ_ONLY = ("ID", "STATE", "WINDOW_CNT", "MISSING_CNT", "ET_ERR_CNT", "ROT_ERR_CNT", "OVERFLOW_CNT", "REJECT_CNT",
             "SAT_CNT", "ROLLBACK_CNT", "REFUSED_CNT", "DIAG_DERIV", "DIAG_RESIDUE", "DIAG_CAUSE", "DIAG_POWER")
# ACT_SKEW3 is listed only in a build with the third-order term, and every read of it elsewhere gets PSLVERR
ARRAYS_READ = ("ACT_SKEW", "ACT_SKEW2", "ACT_SKEW3", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")
STAGED = (("STAGE_SKEW", 0x1FFFFF, 0xFFE00000), ("STAGE_OFS", 0x7FFF, 0xFFFF8000), ("STAGE_GAIN", 0x0123, 0xFFFFFEDC))


def written_values(n):
    """A legal value other than the reset value for every field of each read-write register."""
    return (
        ("INTV", {"LOG2_PERIOD": 3, "PHASE": 5}),
        ("WINDOW", {"LOG2_L": 11}),
        ("CTRL", {"SKEW_EN": 1, "OFS_EN": 0, "GAIN_EN": 1, "INTV_EN": 1, "FREEZE": 0}),
        ("STEP", {"SKEW_SHIFT": 2, "SKEW_SHIFT_MAX": 11, "OFS_SHIFT": 3, "GAIN_SHIFT": 4}),
        ("REJECT", {"PWR_MIN_EXP": 2 * n - 16, "DEXP_MIN": 7, "DEXP_MAX": 62}),
        ("CLIP_MAX", {"CLIP_MAX": 100}),
        ("SUPV", {"REF_SHIFT": 3, "SNAP_RUN": 5, "ROLL_RUN": 4, "GROWTH_SHIFT": 3, "GEAR_RUN": 2}),
        ("AGREE", {"AGREE_SHIFT": 2, "HOLD_LIMIT": 5}),
        ("IRQ_EN", {}),
    )


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(2, log2_l=11))
    scenario.play(Tone(0.2113, amplitude=0.7, phase=0.4))
    scenario.configure(log2_l=10, intervention=True, loops=True)
    first = scenario.window(0)

    # every read-write register during window 0, so window 1 runs with L = 2^11
    during = scenario.frame_clock(first["start"] + 200)
    for number, (name, fields) in enumerate(written_values(n)):
        clock = during if number == 0 else None
        if name == "IRQ_EN":
            scenario.write(name, 0x1FFF, clock=clock)
        else:
            scenario.write(name, clock=clock, **fields)
        scenario.read(name)
    for name, low, high in STAGED:
        scenario.write(name, low, index=0)
        scenario.write(name, high, index=m - 1)
        scenario.read(name, index=0)
        scenario.read(name, index=m - 1)

    # read-only registers and arrays after the first decision
    scenario.read_window(first, names=ARRAYS_READ, status=READ_ONLY)
    scenario.write("STATUS", 0x1FFF)
    scenario.read("STATUS")
    scenario.write("CMD", CLEAR=1)
    cleared = scenario.read("WINDOW_CNT")

    # the second window, the first with L = 2^11
    second = scenario.window(1)
    if second["length"] != 1 << 11:
        raise ValueError("window 1 was not sampled with L = 2^11")
    scenario.read_window(second, names=("ACT_SKEW",), status=READ_ONLY)
    scenario.read("STATUS")

    # the read-write registers hold what was written
    for name, fields in written_values(n):
        value = 0x1FFF if name == "IRQ_EN" else 0
        mask = 0x1FFF if name == "IRQ_EN" else 0
        for field, field_value in fields.items():
            _, lsb, width = FIELDS[field]
            value |= field_value << lsb
            mask |= ((1 << width) - 1) << lsb
        scenario.expect_property("field", f"{name} reads back", register=name, mask=mask, value=value)
    scenario.expect_property("counter", "WINDOW_CNT cleared", register="WINDOW_CNT", min=0, max=0,
                             **{"from": cleared["end"], "to": cleared["end"]})
    scenario.expect.update(second_window_length=second["length"])
    return scenario
