# ============================================================================
# loop_tone_half.py : a tone half-drifting at PERIOD after convergence
# ============================================================================

import importlib.util
from fractions import Fraction
from pathlib import Path

from stimulus import Tone


def shared():
    """loop_tone_period, which holds the run of every bad-input case."""
    path = Path(__file__).resolve().with_name("loop_tone_period.py")
    spec = importlib.util.spec_from_file_location("loop_tone_period", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def build(m, n, seed):
    # +1/2 cycle per window at PERIOD and -1/2 at PERIOD/2, the tone that defeats two periods
    run = shared()
    period = (1 << run.LOG2_L) // m
    tone = Tone(Fraction(1, m) + Fraction(3, 2 * m * m * period), amplitude=0.1, phase=2.0)
    return run.bad_input_run(m, n, seed, [("tone half-drifting at PERIOD", tone, 12)])
