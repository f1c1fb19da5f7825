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

NCO_LEAD = 16


# -----------------------------------------------------------------------------
# One framed symbol through the FFT and the probe pass
# -----------------------------------------------------------------------------
def loop_pilots(cps, cp_signs, cell):
    """CP list of the loop's pass: the held cell is left out unless it opens or closes it."""
    keep = [n for n, span in enumerate(cps)
            if cell is None or int(span) != cell or n in (0, len(cps) - 1)]
    return [int(cps[n]) for n in keep], [int(cp_signs[n]) for n in keep]


def probe(sym_i, sym_q, cfg, cps, cp_signs, gi128, held=None, previous=None):
    mant_r, mant_i, exponent, _ = bt_fft.transform(sym_i, sym_q)
    pre, _, _ = bt_acq.preamble_vote(mant_r, mant_i, cps, cfg["preamble_threshold"])
    comb = None if pre else bt_acq.comb_check(mant_r, mant_i, cfg, gi128)[0]
    spans, signs = loop_pilots(cps, cp_signs, held)
    beats = bt_loop.pass_beats(mant_r, mant_i, spans, signs)
    cpe = bt_loop.manual_pass(beats, spans, previous)
    return {"mant": (mant_r, mant_i), "exponent": exponent, "preamble": pre, "comb": comb,
            "cp_beats": beats, "cpe": cpe["cpe"], "cp_state": cpe["state"]}


# -----------------------------------------------------------------------------
# Released symbols through estimator, equalizer and formatter
# -----------------------------------------------------------------------------
def held_cell(cfg, carrier):
    """Span cell s_h of a held carrier, None when there is none in the span."""
    if carrier is None:
        return None
    cell = carrier - (cfg["window_start"] - c2.SPAN_MARGIN)
    return cell if 0 <= cell < c2.SPAN_CELLS else None


class BackEnd:
    """Estimator, equalizer and formatter, fed one released symbol at a time.

    Every symbol is estimated as soon as the estimator can take it, so the DC
    reports of its held pilot reach the front end in time.
    """

    def __init__(self, cfg, equalize=True):
        self.cfg = cfg
        self.equalize = equalize
        self.two_d = bool(cfg.get("est_2d")) and equalize
        self.estimator = bt_est.Estimator(cfg)
        self.timeline = bt_est2d.Timeline(cfg) if self.two_d else None
        self.order = []

    @staticmethod
    def _report(sym):
        """(seq, (T_I, T_Q, V_I, V_Q, continual, distance, turn), run) of a symbol's held
        pilot; run is None in manual mode. An edge pilot is reported as continual."""
        continual = int(sym["cls"][sym["held_cell"]]) in (c2.CLS_CP, c2.CLS_EDGE)
        report = (continual, bt_est.held_distance(sym), bt_est.held_turn(sym))
        return sym["seq"], sym["est"]["dc_report"] + report, sym.get("run")

    def symbol(self, entry):
        """Takes one released symbol entry; returns the DC reports (seq, report, run) sent
        now."""
        if self.two_d:
            out = self.timeline.arrive(entry)
            self.order.extend(out)
            return [self._report(sym) for sym in out if sym["est"].get("dc_report") is not None]
        desc = entry["desc"]
        pre = desc["preamble"]
        if pre:
            cls = sign = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
        else:
            cls, sign = bt_pilot.class_stream(self.cfg, desc["lidx"] % c2.DY, desc["gi128"],
                                              desc["rc_enable"])
        if not (self.equalize or pre):
            return []
        span_r, span_i = bt_fft.span(*entry["mant"])
        est = self.estimator.symbol(desc, span_r, span_i, cls, sign,
                                    held=entry.get("held_cell"),
                                    held_distance=bt_est.held_distance(entry),
                                    held_turn=bt_est.held_turn(entry),
                                    zone=entry.get("zone"))
        entry["est"] = est
        entry["cls"] = est["cls"]
        entry["i"], entry["q"], entry["weight"] = bt_eq.symbol(est, desc)
        entry["erased"] = bt_eq.erased(est, desc)
        return [] if est.get("dc_report") is None else [self._report(entry)]

    def finish(self, released):
        if self.two_d:
            return bt_est2d.close(released, self.order, self.timeline, self.cfg)
        ready = [sym for sym in released if "i" in sym]
        return bt_fmt.beats(ready, self.cfg["window_start"])


def back_end(released, cfg, equalize=True):
    """Fill est, cls, i, q and weight of released symbol entries; return the beats."""
    back = BackEnd(cfg, equalize)
    for entry in released:
        back.symbol(entry)
    return back.finish(released)


# -----------------------------------------------------------------------------
# Manual mode
# -----------------------------------------------------------------------------
def boundary_input(fe, e):
    """J of the boundary at output e, None when output e is never formed."""
    if fe.produce(e + 1) < e + 1:
        return None
    return fe.base(e) + NCO_LEAD


def run_manual(in_i, in_q, cfg, n_symbols, equalize=True, status=None):
    ng = c2.guard_len(cfg["gi128"])
    fe = bt_fe.Stream(in_i, in_q, cfg, cfg.get("man_nco", 0), cfg["man_step"])
    framer = bt_ts.Framer(ng, cfg["man_timing"])
    cps, cp_signs = bt_pilot.cp_list(cfg)
    descs = bt_acq.Descriptors(True, cfg["man_lmod"])
    back = BackEnd(cfg, equalize)
    symbols = []

    # the reports of a symbol reach the front end after the boundary of the next one
    reports = []
    previous = None
    while len(symbols) < n_symbols:
        place = framer.take()
        if place["boundary"] is not None:
            first_input = boundary_input(fe, place["boundary"])
            if first_input is not None:
                fe.dc_boundary(place["seq"], first_input, cfg["gi128"])
        for seq, report in reports:
            fe.dc_report(seq, *report)
        reports = []
        end = place["useful"] + c2.FFT_N
        if fe.produce(end) < end:
            break
        sym_i = fe.o_i[place["useful"]:end]
        sym_q = fe.o_q[place["useful"]:end]
        terms = fe.hold_terms_at(end - 1)
        zone = fe.zone_at(end - 1)
        held = held_cell(cfg, terms[0])
        result = probe(sym_i, sym_q, cfg, cps, cp_signs, cfg["gi128"], held, previous)
        pre = result["preamble"]
        if not pre:
            previous = result["cp_state"]
        desc = descs.release(place["seq"], pre, cfg["rc_enable"], cfg["gi128"],
                             result["exponent"], cpe=result["cpe"] or 0, woff=place["woff"],
                             comb=result["comb"])
        dropped = agc_drop(fe, cfg, place["seq"], ng, len(symbols))
        entry = {"seq": place["seq"], "preamble": pre, "desc": desc,
                 "exponent": result["exponent"], "mant": result["mant"],
                 "comb": result["comb"],
                 "held_cell": held, "held_terms": terms, "zone": zone,
                 "dropped": dropped}
        symbols.append(entry)
        if not dropped:
            reports = [(seq, report) for seq, report, _ in back.symbol(entry)]
    if len(symbols) < n_symbols:
        raise RuntimeError("stimulus holds %d symbols, %d asked" % (len(symbols), n_symbols))

    # boundaries framed after the last symbol, to the end of the input
    while True:
        place = framer.take()
        first_input = boundary_input(fe, place["boundary"])
        if first_input is None:
            break
        fe.dc_boundary(place["seq"], first_input, cfg["gi128"])
        for seq, report in reports:
            fe.dc_report(seq, *report)
        reports = []
    fe.finish()
    if status is not None:
        status["dc"] = fe.dc_status()
        status["dc_dropped"] = list(fe.dc_dropped)
        status["agc_geared"] = int(fe.agc.geared)
    beats = back.finish([sym for sym in symbols if not sym["dropped"]])
    return symbols, beats, fe.clips


def agc_drop(fe, cfg, seq, ng, decided):
    """A symbol framed while the manual AGC gears run is judged and counted, not drained.

    The test stops once a symbol with a count of 2 or more is decided, so a wrapped count
    never drops a symbol.
    """
    if not fe.agc.geared or decided > 2:
        return False
    return cfg["man_timing"] + seq * (c2.FFT_N + ng) < bt_fe.AGC_GEARS_END


# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------
def run(in_i, in_q, cfg, n_symbols, equalize=True, events=None, drop_seqs=(), status=None):
    """(symbols, beats, clips) of the first n_symbols framed symbols (manual mode).

    cfg: case configuration plus the register values (man_*, preamble_threshold,
    front-end fields, fclass_force, man_fclass). With equalize False the chain
    stops after the FFT and returns beats for preamble symbols only. With
    cfg["manual"] = 0 the automatic receiver of bt_seq.run runs instead: it
    returns the drained symbols, appends its event log to events and loses
    the symbols of drop_seqs to FFT overruns, as its docstring describes. When
    status is a dict, the manual chain runs the front end to the end of the input
    and leaves there dc, the DC estimate (I, Q) that FE_DC_STAT then shows, and
    agc_geared, the flag that FE_AGC_STAT.AGC_GEARED shows.
    """
    if not cfg.get("manual", 1):
        from . import bt_seq
        return bt_seq.run(in_i, in_q, cfg, n_symbols, equalize, events, drop_seqs)
    return run_manual(in_i, in_q, cfg, n_symbols, equalize, status)
