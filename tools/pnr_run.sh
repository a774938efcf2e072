#!/usr/bin/env bash
# ============================================================================
# pnr_run.sh
# Synthesis and layout of one place and route run
# ============================================================================
#
# Usage: tools/pnr_run.sh RUN BUILD_DIR CORES
# The run's top, sizes and floorplan come from syn/config.mk. The netlist is
# made by gatesyn from the flow's own variables, and the flow then runs every
# later step with laypnr in place of openroad.

set -euo pipefail

run=$1
work=$(realpath -m "$2/pnr/$run")
cores=${3:-3}
root=$(pwd)
results=$work/results/asap7/$run/base
logs=$work/logs/asap7/$run/base

# The flow's makefile is run on its own, one step at a time: under the
# jobserver of make -j2 pnr it asks for an SDC before the step that writes it.
flow() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make -j1 --no-print-directory -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$root/syn/config.mk" PNR_RUN="$run" WORK_HOME="$work" \
      NUM_CORES="$cores" OPENROAD_EXE="$(command -v laypnr)" PNR_TOOL=laypnr \
      POST_FLOORPLAN_TCL="$root/tools/pnr_align.tcl" \
      PRE_CTS_TCL="$root/tools/pnr_hold.tcl" PRE_GLOBAL_ROUTE_TCL="$root/tools/pnr_hold.tcl" "$@"
}

# A new run starts from empty folders. The last finished netlist stays in
# final/ until this run replaces it.
rm -rf "$work/logs" "$work/objects" "$work/reports" "$work/results"
mkdir -p "$work"
flow vars > /dev/null
mkdir -p "$results" "$logs" "$work/reports/asap7/$run/base"

# Synthesis
(
  set +u
  # shellcheck disable=SC1091
  source "$work/objects/asap7/$run/base/vars.sh"
  export NUM_CORES=$cores PNR_TOOL=laypnr SYNTH_GATESYN_TCL=$root/tools/pnr_synth.tcl
  cd "$root"
  gatesyn --orfs
) > "$logs/1_2_gatesyn.log" 2>&1 || { tail -n 20 "$logs/1_2_gatesyn.log"; exit 1; }
if [ -f "$results/1_synth.sdc" ]; then
  cp "$results/1_synth.sdc" "$results/1_2_yosys.sdc"
else
  cp "$root/syn/ttc_top.sdc" "$results/1_2_yosys.sdc"
fi

# Floorplan to final reports, the netlist kept as it is
flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  -o "$results/1_1_yosys_canonicalize.rtlil" finish

# Routed netlist and its constraints at a fixed place
top=$(sed -n 's/^export DESIGN_NAME="\(.*\)"$/\1/p' "$work/objects/asap7/$run/base/vars.sh")
rm -rf "$work/final"
mkdir -p "$work/final"
cp "$results/6_final.v" "$work/final/$top.v"
cp "$results/6_1_fill.sdc" "$work/final/$top.sdc"
