# =============================================================================
# bt_chain.py : bit-true receiver chain, manual and automatic
# =============================================================================

import numpy as np

from . import bt_acq
from . import bt_eq
from . import bt_est
from . import bt_est2d
from . import bt_fe
from . import bt_fft
from . import bt_fmt
from . import bt_loop
from . import bt_pilot
from . import bt_ts
from . import c2


# -----------------------------------------------------------------------------
# One framed symbol through the FFT and the probe pass
# -----------------------------------------------------------------------------
def probe(sym_i, sym_q, cfg, cps, cp_signs, gi128):
    mant_r, mant_i, exponent, _ = bt_fft.transform(sym_i, sym_q)
    pre, _, _ = bt_acq.preamble_vote(mant_r, mant_i, cps, cfg["preamble_threshold"])
    comb = None if pre else bt_acq.comb_check(mant_r, mant_i, cfg, gi128)[0]
    beats = bt_loop.pass_beats(mant_r, mant_i, cps, cp_signs)
    return {"mant": (mant_r, mant_i), "exponent": exponent, "preamble": pre, "comb": comb,
            "cp_beats": beats, "cpe": bt_loop.cpe(beats)}


# -----------------------------------------------------------------------------
# Released symbols through estimator, equalizer and formatter
# -----------------------------------------------------------------------------
def back_end(released, cfg, equalize=True):
    """Fill est, cls, i, q and weight of released symbol entries; return the beats."""
    if cfg.get("est_2d") and equalize:
        return bt_est2d.back_end(released, cfg)
    estimator = bt_est.Estimator(cfg)
    for entry in released:
        desc = entry["desc"]
        pre = desc["preamble"]
        if pre:
            cls = sign = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
        else:
            cls, sign = bt_pilot.class_stream(cfg, desc["lidx"] % c2.DY, desc["gi128"],
                                              desc["rc_enable"])
        if equalize or pre:
            span_r, span_i = bt_fft.span(*entry["mant"])
            est = estimator.symbol(desc, span_r, span_i, cls, sign)
            entry["est"] = est
            entry["cls"] = est["cls"]
            entry["i"], entry["q"], entry["weight"] = bt_eq.symbol(est, desc)
    ready = [sym for sym in released if "i" in sym]
    return bt_fmt.beats(ready, cfg["window_start"])


# -----------------------------------------------------------------------------
# Manual mode
# -----------------------------------------------------------------------------
def run_manual(in_i, in_q, cfg, n_symbols, equalize=True):
    ng = c2.guard_len(cfg["gi128"])
    fe = bt_fe.Stream(in_i, in_q, cfg, cfg.get("man_nco", 0), cfg["man_step"])
    framer = bt_ts.Framer(ng, cfg["man_timing"])
    cps, cp_signs = bt_pilot.cp_list(cfg)
    descs = bt_acq.Descriptors(True, cfg["man_lmod"])
    symbols = []
    while len(symbols) < n_symbols:
        place = framer.take()
        end = place["useful"] + c2.FFT_N
        if fe.produce(end) < end:
            break
        sym_i = fe.o_i[place["useful"]:end]
        sym_q = fe.o_q[place["useful"]:end]
        result = probe(sym_i, sym_q, cfg, cps, cp_signs, cfg["gi128"])
        pre = result["preamble"]
        desc = descs.release(place["seq"], pre, cfg["rc_enable"], cfg["gi128"],
                             result["exponent"], cpe=result["cpe"] or 0, woff=place["woff"],
                             comb=result["comb"])
        dropped = agc_drop(fe, cfg, place["seq"], ng, len(symbols))
        symbols.append({"seq": place["seq"], "preamble": pre, "desc": desc,
                        "exponent": result["exponent"], "mant": result["mant"],
                        "comb": result["comb"], "dropped": dropped})
    if len(symbols) < n_symbols:
        raise RuntimeError("stimulus holds %d symbols, %d asked" % (len(symbols), n_symbols))
    beats = back_end([sym for sym in symbols if not sym["dropped"]], cfg, equalize)
    return symbols, beats, fe.clips


def agc_drop(fe, cfg, seq, ng, decided):
    """A symbol framed while the manual AGC gears run is judged and counted, not drained.

    The test stops once a symbol with a count of 2 or more is decided, so a wrapped
    count never drops a symbol.
    """
    if not fe.agc.geared or decided > 2:
        return False
    return cfg["man_timing"] + seq * (c2.FFT_N + ng) < bt_fe.AGC_GEARS_END


# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------
def run(in_i, in_q, cfg, n_symbols, equalize=True, events=None, drop_seqs=()):
    """(symbols, beats, clips) of the first n_symbols framed symbols (manual mode).

    cfg: case configuration plus the register values (man_*, preamble_threshold,
    front-end fields, fclass_force, man_fclass). With equalize False the chain
    stops after the FFT and returns beats for preamble symbols only. With
    cfg["manual"] = 0 the automatic receiver of bt_seq.run runs instead: it
    returns the drained symbols, appends its event log to events and loses
    the symbols of drop_seqs to FFT overruns, as its docstring describes.
    """
    if not cfg.get("manual", 1):
        from . import bt_seq
        return bt_seq.run(in_i, in_q, cfg, n_symbols, equalize, events, drop_seqs)
    return run_manual(in_i, in_q, cfg, n_symbols, equalize)
