#!/usr/bin/env bash
# Run the OpenROAD flow on a snapshot of rtl/ and syn/ taken outside the repository.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
stage=${1:-synth}
design=${DESIGN:-eu_uam_rx}
work=${FLOW_WORK:-/tmp/eu_uam_rx_flow}/$design
cores=${NUM_CORES:-3}

case "$work" in
  "$root"/*)
    echo "FLOW_WORK must lie outside $root" >&2
    exit 1
    ;;
esac

# SNAPSHOT
# The flow reads sources at every stage, so it works on a copy to stay immune to edits in the tree.
mkdir -p "$work"
rm -rf "$work/src"
mkdir -p "$work/src"
cp -r "$root/rtl" "$root/syn" "$work/src/"
git -C "$root" describe --always --dirty >"$work/src/revision" 2>/dev/null || true

flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/src/syn/config.mk" \
    REPO_ROOT="$work/src" DESIGN="$design" NUM_CORES="$cores" "$@"
}

# STAGES
case "$stage" in
  synth)
    flow synth
    flow run RUN_SCRIPT="$work/src/syn/report_timing.tcl" RUN_LOG_NAME_STEM=synth_timing REPORT_STAGE=synth
    ;;
  route)
    flow route
    flow run RUN_SCRIPT="$work/src/syn/report_timing.tcl" RUN_LOG_NAME_STEM=route_timing REPORT_STAGE=route
    ;;
  *)
    flow "$stage"
    ;;
esac
