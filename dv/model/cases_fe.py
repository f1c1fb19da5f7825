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

# FE_DC_STAT at the end of a case against 8 times the tuner DC, front-end LSBs per part
DC_BOUND = 2


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _manual_cfg(window_start, gi128=False, est_2d=False):
    return {"bw6": False, "gi128": gi128, "window_start": window_start,
            "kmin": window_start, "kmax": window_start + c2.KL1 - 1, "notches": [],
            "rc_enable": False, "qam": 4096, "man_lmod": 0, "est_2d": est_2d}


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
            "read_dc": True, "dc_bound": DC_BOUND})
    return cases


# Window and offset that put a returning continual pilot half a carrier from 0 Hz
HALF_CARRIER = {"up": (99864, 0.5), "down": (100631, -0.5)}


def half_carrier_cases():
    """Half a carrier off, where two carriers lie half a carrier from 0 Hz."""
    cases = []
    for index, sign in enumerate(("up", "down")):
        window_start, cfo = HALF_CARRIER[sign]
        cases.append({"name": "dc_half_carrier_%s_gi128" % sign, "seed": 3651 + index,
                      "kinds": "D" * 28, "lead_in": 3.0, "release": 2,
                      "cfg": _manual_cfg(window_start, gi128=True), "chan": {"cfo": cfo},
                      "registers": dict(PRESET_LOOPS), "read_dc": True})
    return cases


def half_carrier_dc_cases():
    """Half a carrier off with tuner DC, the two DC values taken in turn."""
    cases = []
    for index, sign in enumerate(("up", "down")):
        window_start, cfo = HALF_CARRIER[sign]
        cases.append({"name": "dc_half_carrier_dc_%s_gi128" % sign, "seed": 3653 + index,
                      "kinds": "D" * 40, "lead_in": 3.0, "release": 2,
                      "cfg": _manual_cfg(window_start, gi128=True),
                      "chan": {"cfo": cfo, "dc": list(TUNER_DC[index])},
                      "registers": dict(PRESET_LOOPS), "read_dc": True, "dc_bound": DC_BOUND})
    return cases


# Windows and offsets that put continual pilot 96 a quarter carrier from 0 Hz, returning in
# every symbol
QUARTER_CARRIER = {"up": (8616, 0.25), "down": (15432, -0.25)}


def quarter_carrier_dc_cases():
    """A quarter carrier off with tuner DC, the two DC values taken in turn."""
    cases = []
    for index, sign in enumerate(("up", "down")):
        window_start, cfo = QUARTER_CARRIER[sign]
        cases.append({"name": "dc_quarter_carrier_dc_%s_gi64" % sign, "seed": 3672 + index,
                      "kinds": "D" * 40, "lead_in": 2.0, "release": 2,
                      "cfg": _manual_cfg(window_start), "chan": {"cfo": cfo,
                                                                 "dc": list(TUNER_DC[index])},
                      "registers": dict(PRESET_LOOPS), "read_dc": True, "dc_bound": DC_BOUND})
    return cases


def held_2d_cases():
    """Two-dimensional mode: continual pilot 96 at 0 Hz, and half a carrier off, with tuner DC."""
    window_start, cfo = HALF_CARRIER["up"]
    return [
        {"name": "dc_pilot_2d_gi64", "seed": 3659, "kinds": "D" * 28, "lead_in": 2.0,
         "release": 2, "cfg": _manual_cfg(dc_pilot_window(DC_PILOT_BLOCKS[0]), est_2d=True),
         "chan": {"dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS), "read_dc": True,
         "dc_bound": DC_BOUND},
        {"name": "dc_half_carrier_dc_2d_gi128", "seed": 3660, "kinds": "D" * 40,
         "lead_in": 3.0, "release": 2, "cfg": _manual_cfg(window_start, gi128=True, est_2d=True),
         "chan": {"cfo": cfo, "dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS),
         "read_dc": True, "dc_bound": DC_BOUND}]


def held_echo_case():
    """Continual pilot 96 at 0 Hz with tuner DC and an echo inside the guard."""
    return {"name": "dc_pilot_echo_gi64", "seed": 3656, "kinds": "D" * 28, "lead_in": 2.0,
            "release": 2, "cfg": _manual_cfg(dc_pilot_window(DC_PILOT_BLOCKS[0])),
            "chan": {"dc": list(TUNER_DC[0]), "echoes": [[5.0, -10.0, 60.0]]},
            "registers": dict(PRESET_LOOPS), "read_dc": True, "dc_bound": DC_BOUND}


def held_fourth_case():
    """Tuner DC with continual pilot 5088 at 0 Hz, whose phase returns every fourth symbol."""
    return {"name": "dc_pilot_fourth_gi64", "seed": 3661, "kinds": "D" * 28, "lead_in": 2.0,
            "release": 2, "cfg": _manual_cfg(5088 - c2.KL1 // 2),
            "chan": {"dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS),
            "read_dc": True, "dc_bound": DC_BOUND}


def held_sp_case():
    """Tuner DC with a scattered pilot at 0 Hz every fourth symbol, data cells between."""
    return {"name": "dc_sp_hold_gi64", "seed": 3658, "kinds": "D" * 28, "lead_in": 2.0,
            "release": 2, "cfg": _manual_cfg(37 * 192 - c2.KL1 // 2),
            "chan": {"dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS),
            "read_dc": True, "dc_bound": DC_BOUND}


def held_auto_case():
    """Automatic mode at the register reset values, continual pilot 96 at tuner 0 Hz.

    The tuner DC lies below the bounds of the outlier rule, which replaces the pilot for
    DC values near (3, -6) in this case.
    """
    window_start = dc_pilot_window(DC_PILOT_BLOCKS[0]) + 3
    return {"name": "dc_pilot_auto", "seed": 3657, "kinds": "DD" + "P" + "D" * 40,
            "lead_in": 1500.0, "cfg": cases_reset._cfg(window_start, margin=400),
            "auto": True, "release": 2, "at_reset": True,
            "chan": {"cfo": 3.0, "dc": [4, 1]}, "dc_bound": DC_BOUND}


def held_restart_cases():
    """The automatic case above with an offset step of 0.05 carrier at framed symbol 24.

    The symbols after the step keep their guard ratio and are drained and reported, so DC
    ratios wait when the frequency lock is lost and the block restarts. The restarted run
    is held again, with the pilot 0.05 carrier from tuner 0 Hz.
    """
    base = held_auto_case()
    cases = []
    for two_d, suffix, seed in ((False, "", 3670), (True, "_2d", 3671)):
        cases.append(dict(base, name="dc_restart_auto" + suffix, seed=seed,
                          kinds="DD" + "P" + "D" * 60, cfg=dict(base["cfg"], est_2d=two_d),
                          chan=dict(base["chan"], cfo_steps=[[24.0, 0.05]])))
    return cases


# Notches below continual pilot 96 at the window centre. The first puts the edge pilot 12
# carriers below the held carrier, so the held pilot opens its segment (first grid pilot at
# P = 48, second at P = 12). The second makes the held carrier the edge pilot itself.
HELD_NOTCHES = (("first", (6712, 6899)), ("edge", (6712, 6911)))


def held_notch_cases():
    """Tuner DC with the held pilot at the lower end of the segment above a notch."""
    window_start = dc_pilot_window(DC_PILOT_BLOCKS[0])
    cases = []
    for index, (place, notch) in enumerate(HELD_NOTCHES):
        cfg = _manual_cfg(window_start)
        cfg["notches"] = [notch]
        cases.append({
            "name": "dc_held_notch_%s_gi64" % place, "seed": 3662 + index, "kinds": "D" * 28,
            "lead_in": 2.0, "release": 2, "cfg": cfg, "chan": {"dc": list(TUNER_DC[0])},
            "registers": dict(PRESET_LOOPS), "read_dc": True, "dc_bound": DC_BOUND})
    cfg = _manual_cfg(window_start, est_2d=True)
    cfg["notches"] = [HELD_NOTCHES[0][1]]
    cases.append({
        "name": "dc_held_notch_first_2d_gi64", "seed": 3664, "kinds": "D" * 28,
        "lead_in": 2.0, "release": 2, "cfg": cfg, "chan": {"dc": list(TUNER_DC[0])},
        "registers": dict(PRESET_LOOPS), "read_dc": True, "dc_bound": DC_BOUND})

    # The held edge pilot in two-dimensional mode and at GI 1/128
    for name, seed, gi128, two_d in (("dc_held_notch_edge_2d_gi64", 3667, False, True),
                                     ("dc_held_notch_edge_gi128", 3668, True, False)):
        cfg = _manual_cfg(window_start, gi128=gi128, est_2d=two_d)
        cfg["notches"] = [HELD_NOTCHES[1][1]]
        cases.append({
            "name": name, "seed": seed, "kinds": "D" * 28, "lead_in": 2.0, "release": 2,
            "cfg": cfg, "chan": {"dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS),
            "read_dc": True, "dc_bound": DC_BOUND})
    return cases


def held_2d_preamble_case():
    """Two-dimensional mode with a preamble of four symbols after nine data symbols.

    Data symbol 8 carries the held pilot and is emitted on the arrival of symbol 15, after
    the boundary of symbol 16 at which its report would apply.
    """
    return {"name": "dc_pilot_2d_preamble4_gi64", "seed": 3666,
            "kinds": "D" * 9 + "P" * 4 + "D" * 15, "lead_in": 2.0, "release": 2,
            "cfg": _manual_cfg(dc_pilot_window(DC_PILOT_BLOCKS[0]), est_2d=True),
            "chan": {"dc": list(TUNER_DC[0])}, "registers": dict(PRESET_LOOPS),
            "read_dc": True, "dc_bound": DC_BOUND}


def held_auto_restart_case():
    """The automatic held case in two-dimensional mode, lock lost over a gap after LOCK.

    The restart flushes the held symbols after the front end has restarted with word 0,
    which puts carrier 6915, off the grid, at 0 Hz.
    """
    window_start = dc_pilot_window(DC_PILOT_BLOCKS[0]) + 3
    lead_in = 1500.0
    gap = int(round((lead_in + 30.3 * cases_reset.TS64) * 2))
    return {"name": "dc_pilot_auto_2d_restart", "seed": 3667, "kinds": "DD" + "P" + "D" * 52,
            "lead_in": lead_in, "cfg": cases_reset._cfg(window_start, margin=400, est_2d=True),
            "auto": True, "release": 2, "at_reset": True,
            "chan": {"cfo": 3.0, "dc": [4, 1], "gap_noise_db": -40.0,
                     "gaps": [[gap, 3 * 2 * cases_reset.TS64]]}}


def hold_toggle_auto_case():
    """Automatic mode with the signal 0.431 carrier low, so the carrier loop's word moves
    between -883, which holds continual pilot 29280 on the window centre, and -882, which
    does not."""
    return {"name": "dc_hold_toggle_auto", "seed": 3668, "kinds": "DD" + "P" + "D" * 36,
            "lead_in": 1500.0, "cfg": cases_reset._cfg(27576, margin=400), "auto": True,
            "release": 2, "at_reset": True, "chan": {"cfo": -0.431}}


def hold_toggle_auto_2d_case():
    """The toggle in two-dimensional mode at window 312, where continual pilot 2016 is the
    centre carrier, with the signal ending at both window borders."""
    return {"name": "dc_hold_toggle_auto_2d", "seed": 3815, "kinds": "DD" + "P" + "D" * 36,
            "lead_in": 1500.0, "cfg": cases_reset._cfg(312, est_2d=True), "auto": True,
            "release": 2, "at_reset": True, "chan": {"cfo": -0.431}}


def hold_toggle_auto_2d_wide_case():
    """The same with the signal from carrier 0, the lowest there is, to 400 carriers past
    the upper window border."""
    case = hold_toggle_auto_2d_case()
    cfg = dict(case["cfg"], kmin=0, kmax=case["cfg"]["kmax"] + 400)
    return dict(case, name="dc_hold_toggle_auto_2d_wide", seed=3816, cfg=cfg)


def hold_toggle_auto_2d_frames_case():
    """The same with frames of nine data symbols, so that every preamble breaks the timeline
    and its last symbols leave as flushed symbols on the arrivals of the next frame."""
    return dict(hold_toggle_auto_2d_case(), name="dc_hold_toggle_auto_2d_frames", seed=3818,
                kinds="DD" + "P" + ("D" * 9 + "P") * 3 + "D" * 6)


def hold_toggle_edge_auto_2d_case():
    """Window 312 with the signal 0.99976 carrier low, so that the word moves between -2048,
    which puts 0 Hz on carrier 2017 off the grid and gives no carrier, and -2047, which gives
    continual pilot 2016 just under a carrier away."""
    return dict(hold_toggle_auto_2d_case(), name="dc_hold_toggle_edge_auto_2d", seed=3819,
                chan={"cfo": -0.99976})


def hold_toggle_auto_2d_stop_case():
    """The same with the input cut after the window of the last sent symbol, so that its
    next boundary never comes and the idle flush emits it without hold terms."""
    return dict(hold_toggle_auto_2d_case(), name="dc_hold_toggle_auto_2d_stop", seed=3817,
                cut_after_tx=38)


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


def agc_manual_2d_preamble_case():
    """Manual two-dimensional mode at 256 LSBs with the frame, and the gears, on a preamble."""
    window_start = 4 * c2.KL1 + 1000
    return {"name": "reset_agc_manual_2d_preamble", "seed": 3715, "kinds": "P" + "D" * 15,
            "lead_in": 2.0, "cfg": cases_reset._cfg(window_start, est_2d=True), "release": 2,
            "at_reset": True, "chan": {"level": 256 / np.sqrt(2.0) / 2048, "cfo": 2.7}}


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
    return (dc_pilot_cases() + half_carrier_cases() + half_carrier_dc_cases()
            + quarter_carrier_dc_cases()
            + held_2d_cases()
            + [held_echo_case(), held_fourth_case(), held_sp_case(), held_auto_case()]
            + held_restart_cases()
            + held_notch_cases()
            + [held_2d_preamble_case(), held_auto_restart_case(), hold_toggle_auto_case(),
               hold_toggle_auto_2d_case(), hold_toggle_auto_2d_wide_case(),
               hold_toggle_auto_2d_frames_case(), hold_toggle_auto_2d_stop_case(),
               hold_toggle_edge_auto_2d_case()]
            + agc_level_cases() + agc_manual_cases() + [agc_manual_2d_preamble_case()]
            + [agc_restart_case()])
