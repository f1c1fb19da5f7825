# =============================================================================
# cases_fe.py : top-level cases of the DC loop and the AGC
# =============================================================================

import numpy as np

from . import c2
from . import cases_reset

# IQ and AGC at their presets, the DC loop as after reset (FE_CTRL 0x000CCC28)
PRESET_LOOPS = {"iq_override": 1, "agc_override": 1}

# Centre carrier 3408 q + 96 with q = 2 mod 4 is continual pilot 96 on a multiple of 64
DC_PILOT_BLOCKS = (2, 6, 10, 14, 18, 22, 26, 30)
TUNER_DC = ((6, -2), (3, -6))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _manual_cfg(window_start, gi128=False):
    return {"bw6": False, "gi128": gi128, "window_start": window_start,
            "kmin": window_start, "kmax": window_start + c2.KL1 - 1, "notches": [],
            "rc_enable": False, "qam": 4096, "man_lmod": 0}


def dc_pilot_window(block):
    return c2.KL1 * block + 96 - c2.KL1 // 2


def dc_pilot_cases(blocks=DC_PILOT_BLOCKS):
    """Tuner DC with continual pilot 96 at 0 Hz, the two DC values taken in turn."""
    cases = []
    for index, block in enumerate(blocks):
        cases.append({
            "name": "dc_pilot_q%d_gi64" % block, "seed": 3600 + block, "kinds": "D" * 28,
            "lead_in": 2.0, "release": 2, "cfg": _manual_cfg(dc_pilot_window(block)),
            "chan": {"dc": list(TUNER_DC[index % 2])}, "registers": dict(PRESET_LOOPS),
            "read_dc": True})
    return cases


def half_carrier_cases():
    """Half a carrier off, where two carriers lie half a carrier from 0 Hz."""
    cases = []
    for name, window_start, cfo, seed in (("dc_half_carrier_up_gi128", 99864, 0.5, 3651),
                                          ("dc_half_carrier_down_gi128", 100631, -0.5, 3652)):
        cases.append({"name": name, "seed": seed, "kinds": "D" * 28, "lead_in": 3.0,
                      "release": 2, "cfg": _manual_cfg(window_start, gi128=True),
                      "chan": {"cfo": cfo}, "registers": dict(PRESET_LOOPS), "read_dc": True})
    return cases


# Complex input RMS in LSBs and carrier offset. The reset gain meets the AGC target at 512.
AGC_LEVELS = ((256, 2.7), (362, -3.3), (724, 4.1), (1024, -2.2))


def agc_level_cases():
    """Automatic mode at the register reset values, input level away from the AGC target."""
    window_start = 4 * c2.KL1 + 1000
    kinds = "D" * 8 + ("P" + "D" * 12) * 2
    cases = []
    for index, (rms, cfo) in enumerate(AGC_LEVELS):
        cases.append({
            "name": "reset_agc_rms%d" % rms, "seed": 3700 + index, "kinds": kinds,
            "lead_in": 1234.0 + 511.0 * index, "cfg": cases_reset._cfg(window_start, margin=400),
            "auto": True, "release": 2, "at_reset": True,
            "chan": {"level": rms / np.sqrt(2.0) / 2048, "cfo": cfo}})
    return cases


def agc_manual_cases():
    """Manual mode at the register reset values, same levels, the offset in MAN_NCO."""
    window_start = 4 * c2.KL1 + 1000
    kinds = "D" * 8 + "P" + "D" * 12
    cases = []
    for index, (rms, cfo) in enumerate(AGC_LEVELS):
        cases.append({
            "name": "reset_agc_manual_rms%d" % rms, "seed": 3710 + index, "kinds": kinds,
            "lead_in": 2.0, "cfg": cases_reset._cfg(window_start), "release": 2,
            "at_reset": True, "chan": {"level": rms / np.sqrt(2.0) / 2048, "cfo": cfo}})
    return cases


def agc_restart_case():
    """Automatic mode at the reset values 6 dB below the target, lock lost over a gap."""
    window_start = 4 * c2.KL1 + 1000
    lead_in = 1900.0
    gap = int(round((lead_in + 20.3 * cases_reset.TS64) * 2))
    return {
        "name": "reset_agc_restart_rms256", "seed": 3720, "kinds": "D" * 46,
        "lead_in": lead_in, "cfg": cases_reset._cfg(window_start, margin=400), "auto": True,
        "release": 2, "at_reset": True,
        "chan": {"level": 256 / np.sqrt(2.0) / 2048, "cfo": -3.6, "gap_noise_db": -40.0,
                 "gaps": [[gap, 3 * 2 * cases_reset.TS64]]}}


def case_list():
    return (dc_pilot_cases() + half_carrier_cases() + agc_level_cases() + agc_manual_cases() +
            [agc_restart_case()])
