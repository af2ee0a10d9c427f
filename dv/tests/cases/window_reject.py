# ============================================================================
# window_reject.py : a window with bad frames is rejected and reported
# ============================================================================

import importlib.util
from pathlib import Path


def build(m, n, seed):
    path = Path(__file__).with_name("lane_errors.py")
    spec = importlib.util.spec_from_file_location("case_lane_errors", path)
    lane_errors = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(lane_errors)

    scenario = lane_errors.build(m, n, seed)
    decision = scenario.window(0)["decision"]
    scenario.read("REJECT_CNT", clock=scenario.frame_clock(decision + 24))
    scenario.read("DIAG_CAUSE")
    scenario.expect.update(window0_causes=["BAD_FRAME"])
    return scenario
