#!/usr/bin/env python3
# =============================================================================
# check_symbols.py : MER of every data symbol and sweeps of cases
# =============================================================================
"""Checks out_cells.txt symbol by symbol against the sent cells.

Every sent data symbol that the case requires must leave as a data symbol
with its own MER at or above --mer-min. A sweep case folder holds one case per
hard reset (runs.txt), and each run is checked against its own case in full,
with --mer-min applied to the MER of the whole run unless --each is given.
"""
import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_cells  # noqa: E402

KL1 = 3408


# -----------------------------------------------------------------------------
# Symbols of one run
# -----------------------------------------------------------------------------
def sent_data_symbols(tx):
    sent = {}
    for (index, k), cell in tx.items():
        sent.setdefault(index, {})[k] = cell
    return sent


def valid(cells, only_valid):
    """The cells that carry a nonzero weight when only_valid is set, else all of them.

    A symbol whose every weight is 0 keeps all its cells, so it is judged and not skipped.
    """
    kept = [beat for beat in cells if beat.weight] if only_valid else cells
    return kept or cells


def manual_symbols(run, tx, only_valid=False):
    """MER of each output data symbol of a manual case, by symbol count."""
    sent = sent_data_symbols(tx)
    found = {}
    for seq, cells in sorted(check_cells.by_symbol(run).items()):
        if seq in sent:
            kept = valid(cells, only_valid)
            if len(kept) < len(cells):
                print("symbol %d: %d cells of weight 0 left out of the MER" % (
                    seq, len(cells) - len(kept)))
            found[seq] = check_cells.symbol_mer(kept, sent[seq])
    return found, sorted(sent)


def cell_weights(checker, run, expected, carrier, label):
    """Weight of one carrier in every output data symbol against the model's."""
    model = {seq: {beat.k: beat.weight for beat in cells}
             for seq, cells in check_cells.by_symbol(expected).items()}
    seen = {seq: {beat.k: beat.weight for beat in cells}
            for seq, cells in check_cells.by_symbol(run).items()}
    erased = []
    for seq in sorted(model):
        want = model[seq].get(carrier)
        got = seen.get(seq, {}).get(carrier)
        if want is None and got is None:
            continue
        print("symbol %d: carrier %d weight %s, model %s" % (seq, carrier, got, want))
        if got != want:
            checker.fail("symbol %d: carrier %d weight %s, model %s" % (seq, carrier, got, want))
        if want == 0:
            erased.append(seq)
    print("FIGURE top_%s_carrier_%d_erased_symbols %d" % (label, carrier, len(erased)))


def carrier_mer(checker, symbols, sent, carrier, mer_min, label):
    """MER of one carrier's cell of nonzero weight in every data symbol.

    symbols lists (sent symbol, beats). The signal is the mean power of the symbol's sent
    cells, so the figure reads as the MER of a symbol whose every cell had this error.
    """
    worst = None
    for index, cells in symbols:
        if index not in sent:
            continue
        beats = [beat for beat in cells if beat.k == carrier]
        if not beats:
            continue
        if not beats[0].weight:
            print("sent symbol %d: carrier %d erased" % (index, carrier))
            continue
        signal, _ = check_cells.symbol_mer(cells, sent[index])
        _, error = check_cells.symbol_mer(beats, sent[index])
        value = check_cells.db(signal / len(cells), error)
        print("sent symbol %d: carrier %d MER %.2f dB" % (index, carrier, value))
        worst = value if worst is None else min(worst, value)
        if value < mer_min:
            checker.fail("sent symbol %d: carrier %d MER %.2f dB below %.1f dB" % (
                index, carrier, value, mer_min))
    if worst is None:
        checker.fail("carrier %d has no valid data cell" % carrier)
        return
    print("FIGURE top_%s_carrier_%d_mer_min_db %.2f" % (label, carrier, worst))


def near_dc_mer(checker, symbols, sent, meta, carriers, mer_min, label):
    """MER of the valid data cells within carriers of tuner 0 Hz in every data symbol.

    Tuner 0 Hz lies at carrier window_start + 1704 - cfo. The signal is the mean power of the
    symbol's sent cells, as in carrier_mer.
    """
    zero = meta["window_start"] + KL1 // 2 - meta.get("channel", {}).get("cfo", 0.0)
    worst = None
    for index, cells in symbols:
        if index not in sent:
            continue
        near = [beat for beat in cells if abs(beat.k - zero) <= carriers and beat.k in sent[index]]
        kept = [beat for beat in near if beat.weight]
        if not kept:
            print("sent symbol %d: no valid data cell within %d carriers of 0 Hz" % (
                index, carriers))
            continue
        signal, _ = check_cells.symbol_mer(cells, sent[index])
        _, error = check_cells.symbol_mer(kept, sent[index])
        value = check_cells.db(signal * len(kept) / len(cells), error)
        print("sent symbol %d: %d of %d data cells within %d carriers of 0 Hz valid, MER "
              "%.2f dB" % (index, len(kept), len(near), carriers, value))
        worst = value if worst is None else min(worst, value)
        if value < mer_min:
            checker.fail("sent symbol %d: MER %.2f dB within %d carriers of 0 Hz, below "
                         "%.1f dB" % (index, value, carriers, mer_min))
    if worst is None:
        checker.fail("no valid data cell within %d carriers of 0 Hz" % carriers)
        return
    print("FIGURE top_%s_near_dc_mer_min_db %.2f" % (label, worst))


def auto_symbols(checker, run, name, tx, meta, spoiled, only_valid=False):
    """MER of each output data symbol of an automatic case, by sent symbol."""
    checker.symbols(run, True, name)
    outputs = check_cells.output_symbols(checker, run, name)
    mapping = check_cells.match_sent(outputs, tx)
    sent = sent_data_symbols(tx)
    found = {}
    for seq, cells, _ in outputs:
        index = mapping.get(seq)
        if index is None or index not in sent or index in spoiled:
            continue
        wrong = [beat.k for beat in cells if beat.k not in sent[index]]
        if wrong:
            checker.fail("output symbol %s: %d carriers are not data cells of sent symbol %d"
                         % (seq, len(wrong), index))
            found[index] = None
            continue
        if found.get(index, ()) is None:
            continue
        part = check_cells.symbol_mer(valid(cells, only_valid), sent[index])
        if index in found:
            part = (found[index][0] + part[0], found[index][1] + part[1])
        found[index] = part

    # Required: every sent data symbol from the first one out to the last one the model
    # releases, the spoiled ones aside
    released = [index for index in meta.get("release_tx", []) if index is not None]
    kinds = meta.get("tx_symbols", "")
    if not found or not released:
        return found, []
    first = min(found)
    last = max(released)
    wanted = [index for index in range(first, last + 1)
              if index < len(kinds) and kinds[index] == "D" and index not in spoiled]
    return found, wanted


def judge(checker, found, wanted, mer_min, label, each=True):
    """MER of each wanted symbol, and of them all together when each is False."""
    worst = None
    signal = error = 0.0
    for index in wanted:
        if index not in found:
            checker.fail("sent data symbol %d never left as a data symbol" % index)
            continue
        if found[index] is None:
            continue
        value = check_cells.db(*found[index])
        print("sent symbol %d: MER %.2f dB" % (index, value))
        worst = value if worst is None else min(worst, value)
        signal += found[index][0]
        error += found[index][1]
        if each and value < mer_min:
            checker.fail("sent symbol %d: MER %.2f dB below %.1f dB" % (index, value, mer_min))
    if worst is None:
        checker.fail("no data symbol to judge")
        return None
    print("FIGURE top_%s_symbol_mer_min_db %.2f" % (label, worst))
    if not each:
        total = check_cells.db(signal, error)
        print("FIGURE top_%s_mer_db %.2f" % (label, total))
        if total < mer_min:
            checker.fail("MER %.2f dB below %.1f dB" % (total, mer_min))
    return worst


# -----------------------------------------------------------------------------
# Sweep of cases
# -----------------------------------------------------------------------------
def check_sweep(opts, folder, label):
    names = open(os.path.join(folder, "runs.txt")).read().split()
    runs = check_cells.read_runs(opts.log)
    errors = 0
    if len(runs) != len(names):
        print("FAIL %d runs in %s, the sweep has %d cases" % (len(runs), opts.log, len(names)))
        errors += 1
    worst = None
    for name, run in zip(names, runs):
        case_dir = os.path.join(folder, name)
        meta = json.load(open(os.path.join(case_dir, "meta.json")))
        checker = check_cells.Checker(meta)
        tx = check_cells.read_tx(os.path.join(case_dir, "tx_cells.txt"))
        where = "%s %s" % (label, name)
        print("%s: %d beats" % (where, len(run)))
        symbols = checker.symbols(run, True, name)
        checker.no_dropped(symbols, name)
        expected_path = os.path.join(case_dir, "expected.txt")
        if os.path.exists(expected_path):
            checker.bit_exact(run, check_cells.read_expected(expected_path), True, name)
        else:
            checker.fail("%s: case has no expected cells" % name)
        checker.complete_set(symbols, name)
        found, wanted = auto_symbols(checker, run, name, tx, meta, set(), opts.valid_cells)
        value = judge(checker, found, wanted, opts.mer_min, "%s_%s" % (label, name),
                      each=opts.each)
        if value is not None:
            worst = value if worst is None else min(worst, value)
        if checker.errors:
            print("FAIL %s: %d errors" % (where, checker.errors))
        errors += checker.errors
    if worst is not None:
        print("FIGURE top_%s_sweep_symbol_mer_min_db %.2f" % (label, worst))
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="case folder, absolute or from CPD_ROOT")
    parser.add_argument("--label", help="figure label, the case name by default")
    parser.add_argument("--mer-min", type=float, default=45.0,
                        help="MER every required data symbol must reach, dB")
    parser.add_argument("--spoiled", type=int, nargs="*", default=[],
                        help="sent symbols that may be lost or leave as preambles")
    parser.add_argument("--each", action="store_true",
                        help="every required symbol of a sweep run must reach --mer-min")
    parser.add_argument("--from-symbol", type=int, default=0,
                        help="first sent data symbol of a manual case held to --mer-min")
    parser.add_argument("--valid-cells", action="store_true",
                        help="the MER of a symbol over its cells of nonzero weight only")
    parser.add_argument("--cell-weights", type=int, metavar="CARRIER",
                        help="weight of this carrier in every data symbol against the model "
                        "(manual cases)")
    parser.add_argument("--carrier-mer", type=int, metavar="CARRIER",
                        help="the valid cell of this carrier in every data symbol must reach "
                        "--mer-min")
    parser.add_argument("--near-dc", type=int, metavar="CARRIERS",
                        help="the valid data cells within CARRIERS of tuner 0 Hz in every data "
                        "symbol must reach --mer-min")
    parser.add_argument("--log", default="out_cells.txt")
    opts = parser.parse_args()

    root = os.environ.get("CPD_ROOT", ".")
    case_dir = opts.case if os.path.isabs(opts.case) else os.path.join(root, opts.case)
    label = opts.label or os.path.basename(os.path.normpath(case_dir))
    if os.path.exists(os.path.join(case_dir, "runs.txt")):
        errors = check_sweep(opts, case_dir, label)
    else:
        meta = json.load(open(os.path.join(case_dir, "meta.json")))
        checker = check_cells.Checker(meta)
        tx = check_cells.read_tx(os.path.join(case_dir, "tx_cells.txt"))
        run = check_cells.read_runs(opts.log)[-1]
        if meta.get("auto"):
            found, wanted = auto_symbols(checker, run, "run", tx, meta, set(opts.spoiled),
                                         opts.valid_cells)
        else:
            found, wanted = manual_symbols(run, tx, opts.valid_cells)
            kinds = meta.get("symbols", "")
            dropped = set(meta.get("agc_dropped", []))
            wanted = [seq for seq, kind in enumerate(kinds)
                      if kind == "D" and seq not in dropped and seq >= opts.from_symbol]
        judge(checker, found, wanted, opts.mer_min, label)
        if opts.carrier_mer is not None or opts.near_dc is not None:
            if meta.get("auto"):
                outputs = check_cells.output_symbols(checker, run, "run")
                mapping = check_cells.match_sent(outputs, tx)
                symbols = [(mapping.get(seq), cells) for seq, cells, _ in outputs]
            else:
                symbols = sorted(check_cells.by_symbol(run).items())
        if opts.carrier_mer is not None:
            carrier_mer(checker, symbols, sent_data_symbols(tx), opts.carrier_mer,
                        opts.mer_min, label)
        if opts.near_dc is not None:
            near_dc_mer(checker, symbols, sent_data_symbols(tx), meta, opts.near_dc,
                        opts.mer_min, label)
        if opts.cell_weights is not None:
            if meta.get("auto"):
                checker.fail("--cell-weights takes a manual case")
            else:
                expected = check_cells.read_expected(os.path.join(case_dir, "expected.txt"))
                cell_weights(checker, run, expected, opts.cell_weights, label)
        errors = checker.errors
    if errors:
        print("FAIL check_symbols: %d errors" % errors)
        return 1
    print("check_symbols: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
