# =============================================================================
# cases_reset.py : top-level cases run at the register reset values
# =============================================================================

import numpy as np

from . import bt_fe
from . import c2
from . import regmap
from . import regs
from . import tx

STEP_FRAC = 28
TS64 = c2.FFT_N + 64

# Model fields of each register, as (register, header field, model field)
RESET_FIELDS = (
    ("ACQ_THRESH",  "PREAMBLE",     "preamble_threshold"),
    ("ACQ_THRESH",  "GUARD",        "guard_threshold"),
    ("FE_CTRL",     "DC_FREEZE",    "dc_freeze"),
    ("FE_CTRL",     "DC_OVERRIDE",  "dc_override"),
    ("FE_CTRL",     "IQ_FREEZE",    "iq_freeze"),
    ("FE_CTRL",     "IQ_OVERRIDE",  "iq_override"),
    ("FE_CTRL",     "AGC_FREEZE",   "agc_freeze"),
    ("FE_CTRL",     "AGC_OVERRIDE", "agc_override"),
    ("FE_CTRL",     "DC_SHIFT",     "dc_shift"),
    ("FE_CTRL",     "IQ_SHIFT",     "iq_shift"),
    ("FE_CTRL",     "AGC_SHIFT",    "agc_shift"),
    ("FE_DC",       "DC_I",         "dc_i_value"),
    ("FE_DC",       "DC_Q",         "dc_q_value"),
    ("FE_IQ",       "IQ_GAIN",      "iq_gain_value"),
    ("FE_IQ",       "IQ_PHASE",     "iq_phase_value"),
    ("FE_AGC",      "AGC_GAIN",     "agc_gain_value"),
    ("FE_AGC",      "AGC_TARGET",   "agc_target"),
    ("LOOP_SHIFT",  "CL_KP_SHIFT",  "cl_kp_shift"),
    ("LOOP_SHIFT",  "CL_KI_SHIFT",  "cl_ki_shift"),
    ("LOOP_SHIFT",  "SL_KP_SHIFT",  "sl_kp_shift"),
    ("LOOP_SHIFT",  "SL_KI_SHIFT",  "sl_ki_shift"),
    ("LOCK_THRESH", "LOCK",         "lock_threshold"),
    ("LOCK_THRESH", "LOCK_COUNT",   "lock_count"),
    ("LOCK_THRESH", "LOSS_COUNT",   "loss_count"),
    ("TIMEOUT_A",   "AGC",          "timeout_agc"),
    ("TIMEOUT_A",   "TIMING",       "timeout_timing"),
    ("TIMEOUT_A",   "CFO",          "timeout_cfo"),
    ("TIMEOUT_A",   "PULLIN",       "timeout_pullin"),
    ("TIMEOUT_B",   "FILL",         "timeout_fill"),
    ("TIMEOUT_B",   "FRAME",        "timeout_frame"),
    ("TIMEOUT_B",   "HOLD",         "release_hold"),
    ("MAN_CTRL",    "MAN_LMOD",     "man_lmod"),
    ("MAN_CTRL",    "MAN_FCLASS",   "man_fclass"),
    ("MAN_CTRL",    "FCLASS_FORCE", "fclass_force"),
    ("MAN_NCO",     "MAN_NCO",      "man_nco"),
    ("MAN_STEP",    "MAN_STEP",     "man_step"),
    ("MAN_TIMING",  "MAN_TIMING",   "man_timing"),
)
SIGNED_FIELDS = ("dc_i_value", "dc_q_value", "iq_gain_value", "iq_phase_value")
MANUAL_REGISTERS = {"MAN_TIMING", "MAN_CTRL", "MAN_NCO", "MAN_STEP"}


# -----------------------------------------------------------------------------
# Register values
# -----------------------------------------------------------------------------
def reset_value(rmap, reg, name):
    mask = rmap.get("CPD_%s_%s_MASK" % (reg, name))
    shift = rmap.get("CPD_%s_%s_SHIFT" % (reg, name))
    return (rmap.get("CPD_%s_RESET" % reg) & mask) >> shift


def reset_fields(rmap):
    fields = {}
    for reg, name, key in RESET_FIELDS:
        value = reset_value(rmap, reg, name)
        if key in SIGNED_FIELDS and value & 0x8000:
            value -= 0x10000
        fields[key] = value
    return fields


def fields(case, man_timing, man_nco=0, man_step=None):
    """Model fields: register reset values, then what the case writes."""
    cfg = case["cfg"]
    auto = bool(case.get("auto"))
    out = reset_fields(regs.RegisterMap())
    if not auto and man_step not in (None, out["man_step"]):
        raise ValueError("%s: manual step away from its reset value" % case["name"])
    out.update({
        "manual": int(not auto), "guard_auto": int(auto), "gi128": int(cfg["gi128"] and not auto),
        "bw6": int(cfg["bw6"]), "est_2d": int(cfg.get("est_2d", False)),
        "rc_enable": int(cfg["rc_enable"]), "window_start": cfg["window_start"],
        "kmin": cfg["kmin"], "kmax": cfg["kmax"], "notches": [],
    })
    if not auto:
        out["man_timing"] = man_timing
        out["man_nco"] = man_nco
        out["man_lmod"] = cfg["man_lmod"]
    out.update(case.get("registers", {}))
    return out


# The script writes only the registers a reset value cannot serve, so that a wrong
# reset value in the design shows in the test.
def script(rmap, fields):
    out = regs.Script()

    def write(reg, name, key):
        out.write(rmap.get("CPD_%s_OFFSET" % reg), regmap.pack(rmap, reg, {name: fields[key]}))

    out.comment("datapath held in reset, every other register at its reset value")
    out.write(rmap.get("CPD_CTRL_OFFSET"), regmap.ctrl_word(rmap, fields, 0, 0))
    write("WINDOW_START", "WINDOW_START", "window_start")
    write("KMIN", "KMIN", "kmin")
    write("KMAX", "KMAX", "kmax")
    reset = reset_fields(rmap)
    if fields["manual"] and fields["man_timing"] != reset["man_timing"]:
        write("MAN_TIMING", "MAN_TIMING", "man_timing")
    if fields["manual"] and fields["man_lmod"] != reset["man_lmod"]:
        write("MAN_CTRL", "MAN_LMOD", "man_lmod")
    if fields["manual"] and fields["man_nco"] != reset["man_nco"]:
        out.write(rmap.get("CPD_MAN_NCO_OFFSET"),
                  regmap.pack(rmap, "MAN_NCO", {"MAN_NCO": fields["man_nco"] & 0xFFFFFF}))

    # whole register wherever a field of the case differs from its reset value
    for reg in sorted({row[0] for row in RESET_FIELDS} - MANUAL_REGISTERS):
        rows = [(name, key) for name_reg, name, key in RESET_FIELDS if name_reg == reg]
        if all(fields[key] == reset[key] for _, key in rows):
            continue
        out.comment("%s away from its reset value" % reg)
        out.write(rmap.get("CPD_%s_OFFSET" % reg), regmap.pack(rmap, reg, {
            name: fields[key] & 0xFFFF if key in SIGNED_FIELDS else fields[key]
            for name, key in rows}))

    out.comment("enable last")
    out.write(rmap.get("CPD_CTRL_OFFSET"), regmap.ctrl_word(rmap, fields, 1, fields["rc_enable"]))
    return out


def final_dc(st, fields):
    """DC estimate of the front end once the whole stimulus has passed, I and Q."""
    given = bt_fe.held_carrier(fields["man_nco"], fields["bw6"], fields["window_start"],
                               bool(fields["gi128"])) is not None
    held = bt_fe.dc_hold(fields["man_nco"], fields["bw6"], fields["window_start"],
                         bool(fields["gi128"]))
    estimate = []
    for part, value in ((st["i"], fields["dc_i_value"]), (st["q"], fields["dc_q_value"])):
        loop = bt_fe.DcLoop(fields, value)
        loop.run(8 * np.asarray(part, dtype=np.int64), held, given=given)
        estimate.append(loop.estimate())
    return estimate


def final_script(rmap, case, st=None, fields=None, status=None):
    """Reads after the stream: the detected guard, the AGC gear flag, and the DC estimate when
    the input has one.

    The estimate is compared with the manual chain's, or with a standalone loop when no
    chain ran, and with the applied DC within the case's dc_bound when it has one.
    """
    out = regs.Script()
    dc = case.get("chan", {}).get("dc")
    address = rmap.get("CPD_FE_DC_STAT_OFFSET")
    if (dc or case.get("read_dc")) and st is not None and not case.get("auto"):
        dc_i, dc_q = status["dc"] if status and "dc" in status else final_dc(st, fields)
        out.comment("DC estimate after the stream, input DC %s LSBs" % (dc or [0, 0]))
        out.read(address,
                 regmap.pack(rmap, "FE_DC_STAT", {"DC_I": dc_i & 0xFFFF, "DC_Q": dc_q & 0xFFFF}))
    if case.get("dc_bound") is not None:
        applied = [8 * value for value in (dc or [0, 0])]
        out.comment("DC estimate within %d front-end LSBs of the input DC %s LSBs" % (
            case["dc_bound"], dc or [0, 0]))
        out.read_near(address, regmap.pack(rmap, "FE_DC_STAT", {
            "DC_I": applied[0] & 0xFFFF, "DC_Q": applied[1] & 0xFFFF}), case["dc_bound"])
    geared = rmap.get("CPD_FE_AGC_STAT_AGC_GEARED_MASK")
    if case.get("auto"):
        out.comment("AGC gears not flagged in automatic mode")
        out.read(rmap.get("CPD_FE_AGC_STAT_OFFSET"), 0, geared)
    elif status and "agc_geared" in status:
        out.comment("AGC gears %s in the manual run" % ("flagged" if status["agc_geared"]
                                                        else "not flagged"))
        out.read(rmap.get("CPD_FE_AGC_STAT_OFFSET"), geared if status["agc_geared"] else 0,
                 geared)
    if case.get("auto"):
        found = rmap.get("CPD_TS_STAT_GUARD_FOUND_MASK")
        gi128 = rmap.get("CPD_TS_STAT_GI128_MASK")
        out.comment("guard found and of the sent length")
        out.read(rmap.get("CPD_TS_STAT_OFFSET"), found | (gi128 if case["cfg"]["gi128"] else 0),
                 found | gi128)
    return out


# -----------------------------------------------------------------------------
# Cell edits
# -----------------------------------------------------------------------------
def _sent_classes(cfg, kinds, symbol):
    """Carriers and classes of framed symbol 'symbol', as the transmitter plans them."""
    plan = tx.plan_symbols("D" + kinds + "D", (cfg["man_lmod"] - 1) % c2.DY)[symbol + 1]
    k = np.arange(cfg["kmin"], cfg["kmax"] + 1, dtype=np.int64)
    return k, c2.signal_classes(k, plan["lmod"] or 0, cfg, preamble=plan["preamble"])


def _window_cps(cfg):
    ws = cfg["window_start"]
    return [ws + (cp - ws) % c2.KL1 for cp in c2.CP_INDEX]


def strong_neighbours(cfg, kinds, symbol, count, seed):
    """Both data cells beside 'count' continual pilots set to 4096-QAM (+-47, +-47)."""
    rng = np.random.default_rng(seed)
    k, cls = _sent_classes(cfg, kinds, symbol)
    data = set(k[cls == c2.CLS_DATA].tolist())
    usable = [cp for cp in sorted(_window_cps(cfg)) if cp - 1 in data and cp + 1 in data]
    if len(usable) < count:
        raise ValueError("only %d continual pilots with data on both sides" % len(usable))
    level = 47 / np.sqrt(2.0 * 4095 / 3.0)
    cells = {}
    for cp in usable[:count]:
        for kk in (cp - 1, cp + 1):
            signs = rng.integers(0, 2, 2) * 2 - 1
            cells[kk] = level * complex(signs[0], signs[1])
    return [(symbol, cells)]


def spoiled_pilots(cfg, kinds, symbol, seed):
    """Every continual pilot of the window replaced by a 4096-QAM cell of data power."""
    rng = np.random.default_rng(seed)
    cps = _window_cps(cfg)
    values = c2.qam_random(rng, 4096, len(cps))
    return [(symbol, {cp: complex(value) for cp, value in zip(cps, values)})]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _cfg(window_start, gi128=False, margin=0, est_2d=False):
    return {"bw6": False, "gi128": gi128, "window_start": window_start,
            "kmin": window_start - margin, "kmax": window_start + c2.KL1 - 1 + margin,
            "notches": [], "rc_enable": False, "qam": 4096, "man_lmod": 0, "est_2d": est_2d}


# Offset in carriers, lead-in in elementary samples and seed of each run. The first
# lead-ins of the whole-sample sweep put the end of symbol 0 on the first summed samples,
# where a sum of few terms reads near 1.
GUARD_RUNS = [(0.82, 4127.0, 705), (-0.37, 0.0, 706), (1.46, 4126.0, 710), (-1.71, 4127.0, 707),
              (0.27, 1733.0, 701), (-2.38, 2950.0, 702), (0.5, 612.0, 703), (3.19, 3702.0, 704),
              (-0.93, 96.0, 708), (2.64, 2201.0, 709)]
GUARD_PHASE_RUNS = [(1.46, 4126.4, 710), (0.27, 1733.2, 701), (-2.38, 2950.5, 702),
                    (0.5, 611.8, 703), (3.19, 3702.1, 704), (-0.61, 0.7, 706)]


def guard_sweep(runs):
    """GI 1/128 acquisitions from reset at the window of 535171, one per offset and delay."""
    cfg = _cfg(535171, gi128=True, margin=400)
    cases = []
    for index, (cfo, lead_in, seed) in enumerate(runs):
        cases.append({"name": "run_%d" % index, "seed": seed, "kinds": "D" * 26,
                      "lead_in": lead_in, "cfg": cfg, "auto": True, "release": 2,
                      "at_reset": True, "chan": {"cfo": cfo}})
    return cases


def case_list():
    # centre carrier on continual pilot 96 of block 2 and on the scattered-pilot grid
    ws_cp = 2 * c2.KL1 + 96 - c2.KL1 // 2
    # centre carrier a multiple of 192, a scattered pilot every fourth symbol
    ws_sp = 37 * 192 - c2.KL1 // 2
    # a signal 3 carriers high puts continual pilot 96 of block 2 at tuner 0 Hz
    ws_offset = ws_cp + 3
    ws_a = 4 * c2.KL1 + 1000
    cfg_vote = _cfg(ws_a)
    vote_kinds = "P" + "D" * 7
    frame = "DD" + "P" + "D" * 40
    spoil = frame.index("P") + 1 + 22
    manual = {"lead_in": 2.0, "at_reset": True, "release": 2}
    cases = [
        dict(manual, name="reset_dc_cp96_gi64", seed=711, kinds="D" * 32, cfg=_cfg(ws_cp),
             chan={}),
        dict(manual, name="reset_dc_sp_gi64", seed=712, kinds="D" * 32, cfg=_cfg(ws_sp),
             chan={}),
        dict(manual, name="reset_dc_cp96_offset_gi64", seed=717, kinds="D" * 32,
             cfg=_cfg(ws_offset), chan={"cfo": 3.0}),
        dict(manual, name="reset_dc_input_gi64", seed=713, kinds="D" * 96, cfg=_cfg(ws_a),
             chan={"dc": [2, -1]}),
        dict(manual, name="reset_vote_neighbours_gi64", seed=714, kinds=vote_kinds,
             cfg=cfg_vote, chan={}, vote_free=True,
             edits=strong_neighbours(cfg_vote, vote_kinds, 2, 17, 714)),
        {"name": "reset_auto_spoiled_cps", "seed": 715, "kinds": frame, "lead_in": 1500.0,
         "cfg": _cfg(ws_a, margin=400), "auto": True, "release": 2, "at_reset": True,
         "chan": {},
         "edits": spoiled_pilots(_cfg(ws_a, margin=400), frame, spoil, 715)},
        {"name": "reset_auto_spoiled_cps_2d", "seed": 716, "kinds": frame, "lead_in": 1500.0,
         "cfg": _cfg(ws_a, margin=400, est_2d=True), "auto": True, "release": 2,
         "at_reset": True, "chan": {},
         "edits": spoiled_pilots(_cfg(ws_a, margin=400), frame, spoil, 716)},
        {"name": "reset_guard_sweep", "sweep": guard_sweep(GUARD_RUNS)},
        {"name": "reset_guard_phase", "sweep": guard_sweep(GUARD_PHASE_RUNS)},
    ]
    return cases
