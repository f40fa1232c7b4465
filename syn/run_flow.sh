#!/usr/bin/env bash
# Run the OpenROAD flow on a snapshot of rtl/ and syn/ taken outside the repository.
set -euo pipefail

# Bash reads a script while it runs, so the body is one group that is read in full before it
# starts, and an edit to this file cannot reach a run in progress.
{
root=$(cd "$(dirname "$0")/.." && pwd)
stage=${1:-synth}
design=${DESIGN:-eu_uam_rx}
base=${FLOW_WORK:-/tmp/eu_uam_rx_flow}
cores=${NUM_CORES:-3}
jobs=${SYNTH_JOBS:-2}

units=(eu_omp eu_detector eu_cfo eu_combiner eu_resampler eu_dop_refine eu_capture eu_fft
  eu_job_seq eu_dma eu_regs eu_ring_wr eu_axi_mgr)

case "$base" in
  "$root"/*)
    echo "FLOW_WORK must lie outside $root" >&2
    exit 1
    ;;
esac

block=0
if [[ "$stage" == synth && "$design" == eu_uam_rx ]]; then
  block=1
fi

# SNAPSHOT
# The flow reads sources at every stage, so it works on a copy to stay immune to edits in the tree.
# Timestamps are kept, so a rerun on unchanged sources reuses the netlists already made.
if ((block)); then
  src=$base/src
else
  src=$base/$design/src
fi
mkdir -p "$base" "$base/logs"
rm -rf "$src"
mkdir -p "$src"
cp -rp "$root/rtl" "$root/syn" "$src/"
git -C "$root" describe --always --dirty >"$src/revision" 2>/dev/null || true

flow() {
  local name=$1
  shift
  mkdir -p "$base/$name"
  make -C "$base/$name" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$src/syn/config.mk" \
    REPO_ROOT="$src" DESIGN="$name" NUM_CORES="$cores" "$@"
}

# A timing report newer than its design is not made again.
timing() {
  local name=$1
  local report_stage=$2
  shift 2
  local results=$base/$name/results/asap7/$name/base
  local report=$base/$name/reports/asap7/$name/base/${report_stage}_timing.rpt
  if [[ "$report_stage" == synth && "$report" -nt "$results/1_synth.odb" ]]; then
    return 0
  fi
  flow "$name" run RUN_SCRIPT="$src/syn/report_timing.tcl" RUN_LOG_NAME_STEM="${report_stage}_timing" \
    REPORT_STAGE="$report_stage" "$@"
}

unit_synth() {
  local unit=$1
  local log=$base/logs/$unit.log
  local start=$SECONDS
  if flow "$unit" synth >"$log" 2>&1 && timing "$unit" synth >>"$log" 2>&1; then
    echo "$unit synthesized in $((SECONDS - start)) s"
  else
    echo "$unit failed, see $log" >&2
    return 1
  fi
}

# STAGES
# The whole block is synthesized by parts, because one Yosys run over all of it did not finish in
# 48 minutes. Every unit is synthesized on its own, the top with the units as empty boxes, and the
# netlists are linked and timed as one design. Any other design or stage runs the stock flow.
if ((block)); then
  export -f flow timing unit_synth
  export base src cores
  start=$SECONDS

  # Units
  printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'unit_synth "$1"' _ {}

  # Glue
  # The empty unit boxes carry no gate count, so the size rule for keeping submodules is off here.
  # The glue stops at its netlist, because the boxes have no LEF view.
  flow eu_uam_rx results/asap7/eu_uam_rx/glue/1_2_yosys.v FLOW_VARIANT=glue \
    SYNTH_CANONICALIZE_TCL="$src/syn/block_glue.tcl" BLOCK_UNITS="${units[*]}" \
    SYNTH_MINIMUM_KEEP_SIZE= >"$base/logs/glue.log" 2>&1

  # Block
  netlists=$base/eu_uam_rx/results/asap7/eu_uam_rx/glue/1_2_yosys.v
  for unit in "${units[@]}"; do
    netlists="$netlists $base/$unit/results/asap7/$unit/base/1_2_yosys.v"
  done
  flow eu_uam_rx synth SYNTH_NETLIST_FILES="$netlists" >"$base/logs/block.log" 2>&1
  timing eu_uam_rx synth >>"$base/logs/block.log" 2>&1

  echo "block assembled and timed in $((SECONDS - start)) s"
  python3 "$src/syn/synth_summary.py" "$base" "${units[@]}" | tee "$base/summary.txt"
else
  case "$stage" in
    synth)
      flow "$design" synth
      timing "$design" synth
      ;;
    route)
      # The summary line is written whether or not the verdict passes.
      flow "$design" route
      status=0
      timing "$design" route || status=$?
      python3 "$src/syn/pnr_summary.py" "$base" "$design" | tee -a "$base/pnr_summary.txt"
      exit "$status"
      ;;
    *)
      flow "$design" "$stage"
      ;;
  esac
fi

exit
}
