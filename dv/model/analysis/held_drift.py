#!/usr/bin/env python3
# =============================================================================
# held_drift.py : pilot drift when the held pilot enters or leaves a pass
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import bt_chain         # noqa: E402
from model import bt_fe            # noqa: E402
from model import bt_loop          # noqa: E402
from model import bt_pilot         # noqa: E402
from model import c2               # noqa: E402

# Continual pilot 2016 on the window centre. With the signal 0.431 carrier low, the
# words -883 and -882 hold it and release it.
WINDOW_START = 312
TOGGLE_WORDS = (-883, -882)
PILOT_LEVEL = 40000.0
JUMP_BOUND = 852
DRIFT = 0.01


# -----------------------------------------------------------------------------
# FFT mantissas of the continual pilots
# -----------------------------------------------------------------------------
def mantissas(spans, signs, delay, echoes, phase):
    mant = np.zeros(c2.FFT_N, dtype=complex)
    for span, sign in zip(spans, signs):
        m = int(span) - 1800
        h = np.exp(-2j * np.pi * m * delay / c2.FFT_N)
        for echo_delay, gain_db, phase_deg in echoes:
            h = h + 10.0 ** (gain_db / 20.0) * np.exp(
                1j * np.deg2rad(phase_deg) - 2j * np.pi * m * (delay + echo_delay) / c2.FFT_N)
        mant[(int(span) + 2296) % c2.FFT_N] = (1 - 2 * int(sign)) * PILOT_LEVEL * h * \
            np.exp(2j * np.pi * phase)
    return np.round(mant.real).astype(np.int64), np.round(mant.imag).astype(np.int64)


def drift(cfg, held_frame, held_pass, delay, echoes):
    """rho_p of a pass against its frame, each with or without the held pilot."""
    spans, signs = bt_pilot.cp_list(cfg)
    cell = int(cfg["window_start"] + c2.KL1 // 2 - (cfg["window_start"] - c2.SPAN_MARGIN))
    frame_spans, frame_signs = bt_chain.loop_pilots(spans, signs, cell if held_frame else None)
    pass_spans, pass_signs = bt_chain.loop_pilots(spans, signs, cell if held_pass else None)
    frame = bt_loop.measure(*mantissas(frame_spans, frame_signs, delay, echoes, 0.0),
                            frame_spans, frame_signs)
    later = bt_loop.measure(*mantissas(pass_spans, pass_signs, delay + DRIFT, echoes, 0.1),
                            pass_spans, pass_signs, frame_pilots=frame["pilots"])
    return later["drift"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    cfg = {"bw6": False, "gi128": False, "window_start": WINDOW_START, "kmin": WINDOW_START,
           "kmax": WINDOW_START + c2.KL1 - 1, "notches": [], "rc_enable": False}
    for word in TOGGLE_WORDS:
        print("word %d: held carrier %s" % (word, bt_fe.held_carrier(word % (1 << 24), False,
                                                                     WINDOW_START)))
    channels = (("flat", ()), ("echo -10 dB at 5", ((5.0, -10.0, 60.0),)),
                ("echo -6 dB at 40", ((40.0, -6.0, 30.0),)))
    print("%-18s %6s %10s %10s %10s" % ("channel", "delay", "aligned", "held on", "held off"))
    worst = 0
    for name, echoes in channels:
        for delay in (0.0, 0.25, 0.5):
            aligned = drift(cfg, True, True, delay, echoes)
            start = drift(cfg, False, True, delay, echoes)
            end = drift(cfg, True, False, delay, echoes)
            worst = max(worst, abs(start), abs(end))
            print("%-18s %6.2f %10d %10d %10d" % (name, delay, aligned, start, end))
    print("expected drift of %.2f sample: %d units, jump bound %d, largest with a change %d"
          % (DRIFT, round(DRIFT * bt_loop.SAMPLE_SLOPE), JUMP_BOUND, worst))


if __name__ == "__main__":
    main()
