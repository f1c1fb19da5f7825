# =============================================================================
# bt_chain.py : bit-true receiver chain at manual timing
# =============================================================================

import numpy as np

from . import bt_acq
from . import bt_eq
from . import bt_est
from . import bt_fe
from . import bt_fft
from . import bt_fmt
from . import bt_loop
from . import bt_pilot
from . import bt_ts
from . import c2


def run(in_i, in_q, cfg, n_symbols, equalize=True):
    """Output beats of the first n_symbols framed symbols.

    cfg: case configuration plus the register values (man_*, preamble_threshold,
    front-end fields, fclass_force, man_fclass). With equalize False the chain
    stops after the FFT and returns beats for preamble symbols only.
    """
    o_i, o_q, clips = bt_fe.front_end(in_i, in_q, cfg)
    framed = bt_ts.frame_manual(o_i, o_q, cfg["man_timing"], cfg["gi128"], n_symbols)
    if len(framed) < n_symbols:
        raise RuntimeError("stimulus holds %d symbols, %d asked" % (len(framed), n_symbols))
    cps, cp_signs = bt_pilot.cp_list(cfg)
    descs = bt_acq.Descriptors(True, cfg["man_lmod"])
    estimator = bt_est.Estimator(cfg)
    symbols = []
    for seq, sym_i, sym_q in framed:
        mant_r, mant_i, exponent, _ = bt_fft.transform(sym_i, sym_q)
        pre, _, _ = bt_acq.preamble_vote(mant_r, mant_i, cps, cfg["preamble_threshold"])
        comb = None if pre else bt_acq.comb_check(mant_r, mant_i, cfg, cfg["gi128"])[0]
        cpe = bt_loop.cpe(bt_loop.pass_beats(mant_r, mant_i, cps, cp_signs))
        desc = descs.release(seq, pre, cfg["rc_enable"], cfg["gi128"], exponent,
                             cpe=cpe or 0, comb=comb)
        entry = {"seq": seq, "preamble": pre, "desc": desc, "exponent": exponent,
                 "mant": (mant_r, mant_i), "comb": comb}
        if pre:
            cls = sign = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
        else:
            cls, sign = bt_pilot.class_stream(cfg, desc["lidx"] % c2.DY, cfg["gi128"],
                                              cfg["rc_enable"])
        if equalize or pre:
            span_r, span_i = bt_fft.span(mant_r, mant_i)
            est = estimator.symbol(desc, span_r, span_i, cls, sign)
            entry["est"] = est
            entry["cls"] = est["cls"]
            entry["i"], entry["q"], entry["weight"] = bt_eq.symbol(est, desc)
        symbols.append(entry)
    ready = [sym for sym in symbols if "i" in sym]
    return symbols, bt_fmt.beats(ready, cfg["window_start"]), clips
