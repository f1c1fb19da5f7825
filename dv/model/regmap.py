# =============================================================================
# regmap.py : register script of a case from the register header
# =============================================================================

import re

from . import c2
from . import regs

_SUFFIX = re.compile(r"(?<=[0-9a-fA-F])[uU]\b")


def macro(rmap, name, *args):
    """Value of a function-like macro of the header (e.g. CPD_S0_OFFSET(w))."""
    if name not in rmap.macros:
        raise KeyError("%s missing in %s" % (name, rmap.path))
    params, body = rmap.macros[name]
    body = _SUFFIX.sub("", body)
    for param, value in zip(params, args):
        body = re.sub(r"\b%s\b" % param, str(int(value)), body)
    return int(eval(body, {"__builtins__": {}}, {}))


# Carrier fields are unsigned, so a negative value would reach the design wrapped near
# 2^20 while the model kept it.
CARRIER_FIELDS = {("WINDOW_START", "WINDOW_START"), ("KMIN", "KMIN"), ("KMAX", "KMAX"),
                  ("NOTCH_START", "START"), ("NOTCH_STOP", "STOP")}


def field(rmap, reg, name, value):
    """value placed in field reg.name, checked against the field's width."""
    mask = rmap.get("CPD_%s_%s_MASK" % (reg, name))
    shift = rmap.get("CPD_%s_%s_SHIFT" % (reg, name))
    width_mask = mask >> shift
    if (reg, name) in CARRIER_FIELDS and int(value) < 0:
        raise ValueError("%s.%s = %d is not a carrier number" % (reg, name, value))
    if int(value) & ~width_mask and int(value) >= 0:
        raise ValueError("%s.%s = %d does not fit" % (reg, name, value))
    return (int(value) & width_mask) << shift


def pack(rmap, reg, values):
    word = 0
    for name, value in values.items():
        word |= field(rmap, reg, name, value)
    return word


def ctrl_word(rmap, fields, enable, rc_enable):
    return pack(rmap, "CTRL", {
        "ENABLE": enable, "MANUAL": fields["manual"], "GUARD_AUTO": fields["guard_auto"],
        "GI128": fields["gi128"], "BW6": fields["bw6"], "EST_2D": fields["est_2d"],
        "RC_ENABLE": rc_enable,
    })


def script(rmap, fields, s0_bits=None):
    """Register script: configuration with the datapath held, S0, then enable."""
    out = regs.Script()

    def write(reg, word, offset=None):
        addr = rmap.get("CPD_%s_OFFSET" % reg) if offset is None else offset
        out.write(addr, word)
        return addr

    out.comment("datapath held in reset, static fields")
    write("CTRL", ctrl_word(rmap, fields, 0, 0))
    write("WINDOW_START", pack(rmap, "WINDOW_START", {"WINDOW_START": fields["window_start"]}))
    write("KMIN", pack(rmap, "KMIN", {"KMIN": fields["kmin"]}))
    write("KMAX", pack(rmap, "KMAX", {"KMAX": fields["kmax"]}))
    notches = fields["notches"]
    if len(notches) > c2.NUM_NOTCH:
        raise ValueError("more than %d notches" % c2.NUM_NOTCH)
    for n, (start, stop) in enumerate(notches):
        write("NOTCH_START", pack(rmap, "NOTCH_START", {"START": start}),
              macro(rmap, "CPD_NOTCH_START_OFFSET", n))
        write("NOTCH_STOP", pack(rmap, "NOTCH_STOP", {"STOP": stop}),
              macro(rmap, "CPD_NOTCH_STOP_OFFSET", n))
    write("NOTCH_ENABLE", pack(rmap, "NOTCH_ENABLE", {"ENABLE": (1 << len(notches)) - 1}))
    write("MAN_TIMING", pack(rmap, "MAN_TIMING", {"MAN_TIMING": fields["man_timing"]}))

    out.comment("manual loop values")
    write("MAN_NCO", pack(rmap, "MAN_NCO", {"MAN_NCO": fields["man_nco"] & 0xFFFFFF}))
    write("MAN_STEP", pack(rmap, "MAN_STEP", {"MAN_STEP": fields["man_step"]}))
    write("MAN_CTRL", pack(rmap, "MAN_CTRL", {
        "MAN_LMOD": fields["man_lmod"], "MAN_FCLASS": fields["man_fclass"],
        "FCLASS_FORCE": fields["fclass_force"]}))

    out.comment("front end")
    write("FE_CTRL", pack(rmap, "FE_CTRL", {
        "DC_FREEZE": fields["dc_freeze"], "DC_OVERRIDE": fields["dc_override"],
        "IQ_FREEZE": fields["iq_freeze"], "IQ_OVERRIDE": fields["iq_override"],
        "AGC_FREEZE": fields["agc_freeze"], "AGC_OVERRIDE": fields["agc_override"],
        "DC_SHIFT": fields["dc_shift"], "IQ_SHIFT": fields["iq_shift"],
        "AGC_SHIFT": fields["agc_shift"]}))
    write("FE_DC", pack(rmap, "FE_DC", {"DC_I": fields["dc_i_value"] & 0xFFFF,
                                        "DC_Q": fields["dc_q_value"] & 0xFFFF}))
    write("FE_IQ", pack(rmap, "FE_IQ", {"IQ_GAIN": fields["iq_gain_value"] & 0xFFFF,
                                        "IQ_PHASE": fields["iq_phase_value"] & 0xFFFF}))
    write("FE_AGC", pack(rmap, "FE_AGC", {"AGC_GAIN": fields["agc_gain_value"],
                                          "AGC_TARGET": fields["agc_target"]}))
    guard = fields.get("guard_threshold")
    if guard is None:
        guard = (rmap.get("CPD_ACQ_THRESH_RESET") & rmap.get("CPD_ACQ_THRESH_GUARD_MASK")) >> \
            rmap.get("CPD_ACQ_THRESH_GUARD_SHIFT")
    write("ACQ_THRESH", pack(rmap, "ACQ_THRESH", {"PREAMBLE": fields["preamble_threshold"],
                                                  "GUARD": guard}))

    if "release_hold" in fields:
        out.comment("release hold, timeouts at reset")
        reset = rmap.get("CPD_TIMEOUT_B_RESET") & ~rmap.get("CPD_TIMEOUT_B_HOLD_MASK")
        write("TIMEOUT_B", reset | field(rmap, "TIMEOUT_B", "HOLD", fields["release_hold"]))

    if s0_bits is not None:
        out.comment("S0 table, written while the reserved-cell enable is clear")
        for w, word in enumerate(c2.s0_words(s0_bits)):
            out.write(macro(rmap, "CPD_S0_OFFSET", w), word)
        for w in (0, 425, c2.S0_WORDS - 1):
            out.read(macro(rmap, "CPD_S0_OFFSET", w), c2.s0_words(s0_bits)[w])

    out.comment("read back")
    for reg, name, key in (("WINDOW_START", "WINDOW_START", "window_start"),
                           ("KMIN", "KMIN", "kmin"), ("KMAX", "KMAX", "kmax"),
                           ("MAN_TIMING", "MAN_TIMING", "man_timing")):
        out.read(rmap.get("CPD_%s_OFFSET" % reg), pack(rmap, reg, {name: fields[key]}),
                 rmap.get("CPD_%s_%s_MASK" % (reg, name)))

    if fields.get("rc_enable_first"):
        out.comment("reserved-cell enable ahead of the datapath enable")
        write("CTRL", ctrl_word(rmap, fields, 0, fields["rc_enable"]))

    out.comment("enable last")
    write("CTRL", ctrl_word(rmap, fields, 1, fields["rc_enable"]))
    return out
