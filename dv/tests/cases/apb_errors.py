# ============================================================================
# apb_errors.py : refused APB accesses and their read-back
# ============================================================================

from stimulus import Scenario, Tone

UNMAPPED = (0x028, 0x03C, 0x080, 0x0FC, 0x3C0, 0xFFC)
MISALIGNED = (0x006, 0x105, 0x201, 0x043)
READ_ONLY = ("ID", "STATE", "WINDOW_CNT", "OVERFLOW_CNT", "DIAG_CAUSE")


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=720)
    scenario.play(Tone(0.1571, amplitude=0.8))
    lm = scenario.lm

    # Window length before the period: refused while LOG2_PERIOD is at reset
    scenario.write("WINDOW", clock=0, LOG2_L=10)
    scenario.read("WINDOW")
    scenario.configure(log2_l=10, intervention=False, clock=scenario.next_free_clock())
    scenario.read("ID")

    # Unmapped and misaligned addresses
    for address in UNMAPPED:
        scenario.read_address(address, label=f"unmapped {address:03x}")
        scenario.write_address(address, 0xFFFFFFFF, label=f"unmapped {address:03x}")
    for address in MISALIGNED:
        scenario.read_address(address, label=f"misaligned {address:03x}")
        scenario.write_address(address, 0x1, label=f"misaligned {address:03x}")
    scenario.read("CTRL")

    # Entries past the last sub-ADC
    for name in ("STAGE_SKEW", "STAGE_OFS", "STAGE_GAIN", "ACT_GAIN", "SNAP_OFS"):
        for index in sorted({m, 15} & set(range(m, 16))):
            scenario.read(name, index=index)
            scenario.write(name, 1, index=index)
    scenario.read("STAGE_SKEW", index=m - 1)

    # Read-only registers
    for name in READ_ONLY:
        scenario.write(name, 0x5A5A5A5A)
        scenario.read(name)
    scenario.write("ACT_SKEW", 0x1234, index=0)
    scenario.read("ACT_SKEW", index=0)
    scenario.write("SNAP_GAIN", 0x1234, index=m - 1)
    scenario.read("SNAP_GAIN", index=m - 1)

    # Illegal field values
    scenario.write("STEP", SKEW_SHIFT=0)
    scenario.write("STEP", SKEW_SHIFT=13)
    scenario.read("STEP")
    scenario.write("WINDOW", LOG2_L=9)
    scenario.write("WINDOW", LOG2_L=17)
    scenario.read("WINDOW")
    scenario.write("INTV", LOG2_PERIOD=10 - lm + 1, PHASE=0)
    scenario.write("INTV", LOG2_PERIOD=10 - lm, PHASE=1 << (10 - lm))
    scenario.read("INTV")
    scenario.write("REJECT", DEXP_MIN=20, DEXP_MAX=19)
    scenario.write("SUPV", GROWTH_SHIFT=0)
    scenario.write("SUPV", SNAP_RUN=0)
    scenario.read("REJECT")
    scenario.read("SUPV")
    scenario.write("STAGE_SKEW", 0x00200000, index=0)
    scenario.write("STAGE_OFS", 0x00008000, index=m - 1)
    scenario.read("STAGE_SKEW", index=0)
    scenario.read("STAGE_OFS", index=m - 1)

    # Partial strobes, judged on the merged word
    scenario.write("STEP", 0xFFFFFF03, strobe=0x1)
    scenario.read("STEP")
    scenario.write("INTV", 0xFF000000, strobe=0x8)
    scenario.write("INTV", 0x00030000, strobe=0x4)
    scenario.read("INTV")
    scenario.write("STAGE_SKEW", 0x00FF0000, index=0, strobe=0x4)
    scenario.write("STAGE_SKEW", 0xFFE00000, index=0)
    scenario.write("STAGE_SKEW", 0x000000A5, index=0, strobe=0x1)
    scenario.read("STAGE_SKEW", index=0)
    scenario.write("AGREE", 0xFFFFFF5A, strobe=0x1)
    scenario.read("AGREE")
    scenario.write("AGREE", 0x0000F000, strobe=0x2)
    scenario.read("AGREE")
    scenario.write("CTRL", 0xFFFFFFFF, strobe=0x0)
    scenario.write("CTRL", 0xFFFFFFE0)
    scenario.read("CTRL")

    # Write-only and clear-on-one registers
    scenario.read("CMD")
    scenario.write("IRQ_EN", 0xFFFFFFFF)
    scenario.read("IRQ_EN")
    scenario.write("IRQ_EN", 0)
    scenario.write("STATUS", 0xFFFFFFFF)
    scenario.read("STATUS")
    scenario.read("STATE", clock=scenario.frame_clock(600))
    return scenario
