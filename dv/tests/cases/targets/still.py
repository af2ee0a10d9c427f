# ============================================================================
# still.py : 50 silent and 50 clipped windows of 2^13 frames
# ============================================================================

import importlib.util
from pathlib import Path

LOG2_L = 13


def build(m, n, seed):
    """The CI case loop_still_long at the full window length."""
    path = Path(__file__).resolve().parents[1] / "loop_still_long.py"
    spec = importlib.util.spec_from_file_location("loop_still_long", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.still_run(m, n, seed, log2_l=LOG2_L)
