#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the dispatch proofs
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh.
# Usage: faults.sh <build folder> [name ...]

proof=dispatch

# name @ file @ sed expression @ task
faults=(
  "simd1_cand@ttc_collect.sv@s/assign simd1_cand = simd0_cand \& ~simd0_sel;/assign simd1_cand = simd0_cand;/@bmc"
  "port_hs@ttc_collect.sv@s/assign port_hs\[p\]    = port_valid\[p\] \&\& port_ready\[p\];/assign port_hs[p]    = port_valid[p];/@bmc"
  "scu_go@ttc_collect.sv@s/assign scu_go = pipe_pick\[0\] | pipe_pick\[1\];/assign scu_go = pipe_pick[0];/@bmc"
  "release_ptr@ttc_collect_rr.sv@s/high_q <= high_d;/high_q <= high_q;/@bound"
  "release_share@ttc_collect.sv@s/release_vcu\[1\] = vcu_release_first;/release_vcu[1] = '0;/@bound"
)

source "$(dirname "$0")/../common/plant_faults.sh"
