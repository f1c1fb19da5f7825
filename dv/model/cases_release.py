# =============================================================================
# cases_release.py : automatic acquisitions up to the release point
# =============================================================================

import numpy as np

from . import cases_reset

# Complex RMS of 512 input LSBs, the level at which the preset gain meets AGC_TARGET
LEVEL_512 = 512 / np.sqrt(2.0) / 2048
ECHO_23 = [[23.0, -8.0, 147.6]]             # 0.41 turn
ECHO_57 = [[57.625, -10.0, 30.0]]
FRAMES_12 = "DD" + ("P" + "D" * 12) * 2 + "D" * 6
HARD = {"snr_db": 35.0, "cfo": 50.0, "ppm": 100.0, "echoes": ECHO_57}


def _auto(name, seed, kinds, lead_in, window_start, chan, margin=0, est_2d=False):
    chan = dict(chan, level=LEVEL_512)
    return {"name": name, "seed": seed, "kinds": kinds, "lead_in": lead_in,
            "cfg": cases_reset._cfg(window_start, margin=margin, est_2d=est_2d),
            "auto": True, "release": 2, "at_reset": True, "chan": chan}


# Registers at reset but for the window, 4096-QAM at a complex RMS of 512 LSB. The -20 ppm
# cases start far enough from the signal that the coarse walk runs before the clock
# reference, with a preamble soon after it. The 35 dB cases vary the window, the noise draw
# and the first preamble.
def case_list():
    walk = {"cfo": 3.3, "ppm": -20.0}
    cases = [
        _auto("auto_walk_m20", 443, FRAMES_12, 1499.25, 457822, walk),
        _auto("auto_walk_m20_frame40", 443, "DD" + "P" + "D" * 40, 1499.25, 457822, walk),
        _auto("auto_offset_echo_2d", 462, "D" * 8 + ("P" + "D" * 12) * 2, 2750.8, 317159,
              {"cfo": -3.04, "echoes": ECHO_23}, est_2d=True),
        _auto("auto_awgn35_w205195", 480, "D" * 17 + "P" + "D" * 16, 3611.53, 205195, HARD,
              margin=400),
        _auto("auto_awgn35_w457822", 462, "D" * 17 + "P" + "D" * 16, 1186.08, 457822, HARD,
              margin=400),
        _auto("auto_awgn35_w93456", 465, "D" * 6 + ("P" + "D" * 16) * 2, 202.34, 93456, HARD,
              margin=400),
    ]
    return cases
