#!/usr/bin/env bash
# =============================================================================
# run_flow.sh : run the ASAP7 flow on a Crewel-HN top
# =============================================================================

set -euo pipefail

usage="usage: run_flow.sh synth|sta|floorplan|gpl|pnr|all BUILD_DIR"
stage=${1:?$usage}
build=${2:?$usage}

syn_dir=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$syn_dir/.." && pwd)

case $stage in
  synth | floorplan) target=$stage ;;
  sta) target=synth ;;
  gpl) target=3_3_place_gp ;;
  pnr) target=finish ;;
  all) target=all ;;
  *)
    echo "$usage" >&2
    exit 2
    ;;
esac

build=$(realpath -m "$build")
case $build/ in
  "$root"/*)
    echo "run_flow.sh: build folder must be outside $root" >&2
    exit 2
    ;;
esac

# Yosys abc can hang with a long TMPDIR
export TMPDIR=/tmp
export CRW_ROOT=${CRW_ROOT:-$root}

# The flow runs serially and threads its tools by NUM_CORES. Under the job server of the
# top Makefile, two flow targets start the same Yosys run, which then races on its outputs.
unset MAKEFLAGS MFLAGS

flow() {
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn_dir/config.mk" \
    WORK_HOME="$build" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" \
    "$@"
}

mkdir -p "$build"
cd "$build"
flow "$target"

# Setup timing of the netlist before placement
if [ "$stage" = sta ]; then
  flow run RUN_SCRIPT="$syn_dir/sta_synth.tcl" RUN_LOG_NAME_STEM=1_3_sta
fi

# Routed nets, router DRC, port delays, and setup, hold, recovery and removal
# slack at every corner. The verdict line is required, so a check that stops
# early fails.
if [ "$stage" = pnr ]; then
  flow run RUN_SCRIPT="$syn_dir/pnr_check.tcl" RUN_LOG_NAME_STEM=6_pnr_check
  grep -q "^pnr_check: PASS" "$build/logs/asap7/crw_${PNR_UNIT:?}_layout/base/6_pnr_check.log"
fi
