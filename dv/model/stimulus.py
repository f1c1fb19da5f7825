# =============================================================================
# stimulus.py : transmitter, channel and tuner chain for one case
# =============================================================================

import numpy as np

from . import c2
from . import channel
from . import tx

LEAD_IN = 96        # elementary samples of the previous symbol before symbol 0
TAIL = 64           # elementary samples after the last framed symbol


def make(cfg, kinds, chan=None, seed=1, wideband=True, lead_in=LEAD_IN, tail=TAIL, edits=()):
    """Stimulus for the framed symbols described by 'kinds' (e.g. 'DDPDD').

    cfg keys: bw6, gi128, window_start, kmin, kmax, notches, rc_enable, s0,
    qam, man_lmod. chan keys (all optional): echoes, echo_from, cfo, cfo_steps
    ((framed symbol, carriers) pairs), snr_db, tones (carrier, dB, and optionally the phase
    in turns and the framed symbol at whose guard start the tone starts), ppm, slips,
    jumps, gaps, gap_noise_db, level (RMS of I against full scale),
    level_db (input level against the usual RMS of 1/8 full scale), dc (input LSBs, I and
    Q). edits lists (framed symbol, {carrier: cell}) pairs that replace sent cells before
    the modulation. A data symbol before and after the framed ones keeps the signal
    continuous. Framed symbol i has its guard at elementary
    sample lead_in + i*Ts of the stimulus. lead_in may be fractional and up
    to one symbol, so the stimulus can start anywhere in the symbol before.
    """
    chan = chan or {}
    rng = np.random.default_rng(seed)
    bw6 = cfg["bw6"]
    over = tx.OVERSAMPLE[bw6]
    ng = c2.guard_len(cfg["gi128"])
    ts = c2.FFT_N + ng
    kc = cfg["window_start"] + c2.KL1 // 2
    if not 0 <= lead_in <= ts:
        raise ValueError("lead_in %s outside 0 to %d" % (lead_in, ts))

    plan = tx.plan_symbols("D" + kinds + "D", (cfg.get("man_lmod", 0) - 1) % c2.DY)
    symbols = [tx.build_cells(cfg, entry, rng) for entry in plan]
    for index, cells in edits:
        sym = symbols[index + 1]
        where = {int(kk): n for n, kk in enumerate(sym["k"].tolist())}
        for kk, cell in cells.items():
            sym["cells"][where[int(kk)]] = cell
    x = tx.modulate(cfg, symbols, wideband=wideband)

    # sampling instants
    n_elem = lead_in + len(kinds) * ts + tail
    count = int(np.ceil(n_elem * tx.input_per_elementary(bw6)))
    start = (ts - lead_in) * over
    pos = channel.sample_times(bw6, count, ppm=chan.get("ppm", 0.0),
                               slips=chan.get("slips", ()), jumps=chan.get("jumps", ()),
                               start=start)

    # channel at the generation rate
    if chan.get("echoes"):
        echoed = channel.apply_echoes(x, chan["echoes"], over)
        if chan.get("echo_from") is None:
            x = echoed
        else:
            # echoes switch on at the guard start of framed symbol echo_from
            switch = int(round(ts * (1 + chan["echo_from"]) * over))
            x = np.concatenate([x[:switch], echoed[switch:]])
    if chan.get("cfo"):
        x = channel.apply_cfo(x, chan["cfo"], over)
    for symbol, carriers in chan.get("cfo_steps", ()):
        # the offset steps at the guard start of framed symbol 'symbol', phase continuous
        switch = int(round(ts * (1 + symbol) * over))
        x = np.concatenate([x[:switch], channel.apply_cfo(x[switch:], carriers, over)])
    x = channel.gate(x, pos, chan.get("gaps", ()))
    if chan.get("snr_db") is not None:
        x = channel.add_noise(x, chan["snr_db"], over, rng)
    if chan.get("gap_noise_db") is not None:
        x = channel.gap_noise(x, pos, chan.get("gaps", ()), chan["gap_noise_db"], over, rng)
    if chan.get("tones"):
        # a fourth field starts the tone at the guard start of that framed symbol
        tones = [list(tone[:3]) + [int(round(ts * (1 + tone[3]) * over))] if len(tone) > 3
                 else tone for tone in chan["tones"]]
        x = channel.add_tones(x, tones, kc, over)

    # tuner
    x = channel.filter_centred(x, channel.tuner_filter(bw6))
    y = channel.sample(x, bw6, count, pos=pos)
    live = np.ones(count, dtype=bool)
    for first, length in chan.get("gaps", ()):
        live[first:first + length] = False
    scale = chan.get("scale") or channel.rms_scale(y, live) * 10.0 ** (
        chan.get("level_db", 0.0) / 20.0)
    if chan.get("level"):
        scale *= chan["level"] / channel.RMS_FRACTION
    i, q, clipped = channel.quantize(y, scale)

    # tuner DC after the converter
    if chan.get("dc"):
        i = np.clip(i + int(chan["dc"][0]), -channel.FULL_SCALE, channel.FULL_SCALE - 1)
        q = np.clip(q + int(chan["dc"][1]), -channel.FULL_SCALE, channel.FULL_SCALE - 1)

    framed = symbols[1:-1]
    for seq, sym in enumerate(framed):
        sym["seq"] = seq
        sym["guard_start"] = lead_in + seq * ts
    return {"i": i, "q": q, "symbols": framed, "scale": scale, "clipped": clipped,
            "lead_in": lead_in, "ng": ng, "ts": ts, "count": count, "pos": pos,
            "over": over}


def symbol_at(st, input_position):
    """Framed symbol whose guard starts nearest the given input position.

    The position may be fractional. It is mapped through the sampling
    instants, so clock offset, slips and jumps are followed. Returns the
    index into st["symbols"], or None outside them.
    """
    pos = st["pos"]
    base = int(np.clip(np.floor(input_position), 0, len(pos) - 2))
    frac = input_position - base
    when = pos[base] + frac * (pos[base + 1] - pos[base])
    index = int(np.round(when / (st["over"] * st["ts"]) - 1.0))
    return index if 0 <= index < len(st["symbols"]) else None


def write_hex(path, i, q):
    with open(path, "w") as fh:
        for a, b in zip(i, q):
            fh.write("%03x %03x\n" % (int(a) & 0xFFF, int(b) & 0xFFF))


def read_hex(path):
    raw = np.loadtxt(path, dtype=str)
    i = np.array([int(v, 16) for v in raw[:, 0]])
    q = np.array([int(v, 16) for v in raw[:, 1]])
    i = np.where(i >= 2048, i - 4096, i)
    q = np.where(q >= 2048, q - 4096, q)
    return i, q
