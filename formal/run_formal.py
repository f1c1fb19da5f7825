#!/usr/bin/env python3
# =============================================================================
# run_formal.py : runs every SymbiYosys proof and reports each
# =============================================================================

import argparse
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
BUILD = ROOT / "build" / "formal"


def sby_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line.strip():
            sections[name].append(line.strip())
    return sections


def proof_depth(sections):
    options = dict(line.split(None, 1) for line in sections.get("options", []))
    engine = sections["engines"][0]
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded (pdr)"
    if mode == "prove":
        return f"unbounded (k-induction, k={depth})"
    return f"bounded, {depth} clocks"


def run_proof(path, timeout):
    work = BUILD / path.stem
    start = time.monotonic()
    # The solvers run in their own process group so that a time-out ends them too
    try:
        process = subprocess.Popen(
            ["sby", "-f", str(path), "-d", str(work)],
            cwd=FORMAL,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except OSError as error:
        return "ERROR", time.monotonic() - start, str(error)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "TIMEOUT", time.monotonic() - start, ""
    elapsed = time.monotonic() - start
    status_file = work / "status"
    words = status_file.read_text().split() if status_file.exists() else []
    status = words[0] if words else "ERROR"
    (BUILD / f"{path.stem}.log").write_text(output)
    failed = [line.split("failed assertion", 1)[1].strip()
              for line in output.splitlines() if "failed assertion" in line]
    return status, elapsed, "; ".join(failed)


def main():
    parser = argparse.ArgumentParser(description="Run the formal proofs")
    parser.add_argument("pattern", nargs="?", default=".*", help="regex of proof names")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    proofs = [p for p in sorted(FORMAL.glob("*.sby")) if re.search(args.pattern, p.stem)]
    if not proofs:
        print("no proof matches", args.pattern)
        return 1

    passed = 0
    total_start = time.monotonic()
    for path in proofs:
        depth = proof_depth(sby_sections(path))
        status, elapsed, failed = run_proof(path, args.timeout)
        print(f"PROOF {path.stem:<12} {status:<8} {depth:<34} {elapsed:6.0f} s", flush=True)
        if failed:
            print(f"      failed: {failed}")
        passed += status == "PASS"

    failed_count = len(proofs) - passed
    print(f"{passed} passed, {failed_count} failed")
    print(f"total {time.monotonic() - total_start:.0f} s")
    print("formal " + ("PASS" if failed_count == 0 else "FAIL"))
    return 0 if failed_count == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
