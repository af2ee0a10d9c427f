# ============================================================================
# reset_apb.py : APB accesses in flight, held through and just after reset
# ============================================================================

from stimulus import Scenario, Tone

EPOCH = 900


def exactly(op, setup, what):
    if op["setup"] != setup:
        raise ValueError(f"{what} starts in clock {op['setup']}, not {setup}")
    return op


def traffic(scenario, epoch, log2_l=10):
    """Skips every few frames and a shorter window, so a reset meets skips and window settings."""
    lm = scenario.lm
    scenario.write("INTV", clock=scenario.resets[epoch][0] + scenario.resets[epoch][1] + 4, LOG2_PERIOD=2, PHASE=1)
    scenario.write("WINDOW", LOG2_L=log2_l)
    scenario.read("INTV")
    if (scenario.registers.field("LOG2_PERIOD"), scenario.registers.field("LOG2_L")) != (2, log2_l):
        raise ValueError(f"epoch {epoch}: settings refused at M = {scenario.m}, LM = {lm}")


def build(m, n, seed):
    lengths = (5, 1, 3, 4, 2)
    scenario = Scenario(m, n, seed, clocks=EPOCH * (len(lengths) + 1))
    scenario.play(Tone(0.2719, amplitude=0.85, phase=0.2))
    starts = [EPOCH * (number + 1) for number in range(len(lengths))]
    for start, length in zip(starts, lengths):
        scenario.reset(start, length=length)

    def first_out(number):
        # the first clock out of reset: two rising edges with rst_ni high after its release
        return starts[number] + lengths[number] + 2

    # a read of WINDOW in flight when reset asserts completes after it with the reset value
    traffic(scenario, 0)
    scenario.read("STATUS", clock=starts[0] - 120)
    exactly(scenario.read("WINDOW", clock=starts[0] - 1), starts[0] - 1, "the read in flight")

    # an access whose setup is the first clock out of reset completes without a wait state
    exactly(scenario.read("ID", clock=first_out(1)), first_out(1), "the read after the short reset")
    scenario.read("WINDOW")
    traffic(scenario, 1)
    scenario.read("STATE", clock=starts[2] - 300)

    # a write held through reset is judged on the registers after it, where LOG2_L 10 breaks M*PERIOD <= L
    traffic(scenario, 2)
    scenario.read("WINDOW", clock=starts[2] - 40)
    exactly(scenario.write("WINDOW", clock=starts[2] + 1, LOG2_L=11), starts[2] + 1, "the held write")
    scenario.read("WINDOW")
    scenario.read("INTV")

    # a read of an unmapped address held through reset completes with PSLVERR and zero data
    traffic(scenario, 3)
    exactly(scenario.read_address(0x0FC, clock=starts[3] + 1, label="unmapped 0fc"), starts[3] + 1,
            "the held unmapped read")
    scenario.read("ID")

    # a write in flight when reset asserts takes effect after it
    traffic(scenario, 4)
    exactly(scenario.write("IRQ_EN", 0x1FFF, clock=starts[4] - 1), starts[4] - 1, "the write in flight")
    scenario.read("IRQ_EN")
    scenario.read("STATUS", clock=first_out(4) + 300)
    traffic(scenario, 5)
    scenario.read("STATE")

    scenario.expect_property("field", "read in flight returns the reset value", register="WINDOW", mask=0x1F,
                             value=13, **{"from": starts[0], "to": first_out(0) + 2})
    scenario.expect_property("field", "held write refused", register="WINDOW", mask=0x1F, value=13,
                             **{"from": starts[2], "to": first_out(2) + 8})
    scenario.expect_property("field", "write in flight lands after reset", register="IRQ_EN", mask=0x1FFF,
                             value=0x1FFF, **{"from": starts[4]})
    return scenario
