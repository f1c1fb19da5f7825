#!/usr/bin/env bash
# =============================================================================
# unit_timing.sh : standalone synthesis and timing of one module
# =============================================================================
# Usage: scripts/unit_timing.sh MODULE [SOURCE_ROOT]
set -euo pipefail

if [[ $# -lt 1 || $# -gt 2 ]]; then
  echo "usage: $0 MODULE [SOURCE_ROOT]" >&2
  exit 2
fi

: "${FLOW_HOME:?FLOW_HOME is not set}"
: "${PDK_ROOT:?PDK_ROOT is not set}"

module=$1
repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
source_root=$(cd "${2:-$repo}" && pwd)
work=$repo/build/timing/$(basename "$source_root")/$module

mkdir -p "$work"
cp "$repo/syn/constraint.sdc" "$work/constraint.sdc"

# -----------------------------------------------------------------------------
# Synthesis and timing in the flow
# -----------------------------------------------------------------------------
orfs=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$repo/scripts/unit_timing.mk" WORK_HOME="$work"
      PDK_ROOT="$PDK_ROOT" UNIT_TOP="$module" UNIT_SOURCE="$source_root"
      UNIT_SDC="$work/constraint.sdc" NUM_CORES=1)

# TIMING_ONLY=1 times the netlist of the last run again
if [[ ${TIMING_ONLY:-0} != 1 ]]; then
  "${orfs[@]}" clean_synth > /dev/null
  "${orfs[@]}" synth > "$work/synth.log" 2>&1 || {
    tail -n 30 "$work/synth.log" >&2
    exit 1
  }
fi
"${orfs[@]}" run RUN_SCRIPT="$repo/scripts/unit_timing.tcl" \
  RUN_LOG_NAME_STEM=1_3_unit_timing > "$work/timing.log" 2>&1 || {
  tail -n 30 "$work/timing.log" >&2
  exit 1
}

summary=$work/reports/ihp-sg13g2/$module/base/unit_timing.txt
if [[ ! -s $summary ]]; then
  echo "no timing summary in $summary" >&2
  exit 1
fi
cat "$summary"
