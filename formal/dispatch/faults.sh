#!/bin/bash
# ============================================================================
# faults.sh
# Planted faults for the dispatch proofs
# ============================================================================

# Every fault here is a deliberate test bug. It is applied with sed to a copy
# of the RTL under the build folder, never to rtl/, and the proof task named
# with it must then fail. Usage: faults.sh <build folder>

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:?build folder}/dispatch_faults
mkdir -p "$out"

# name @ file @ sed expression @ task
faults=(
  "simd1_cand@ttc_collect.sv@s/assign simd1_cand = simd0_cand \& ~simd0_sel;/assign simd1_cand = simd0_cand;/@bmc"
  "port_hs@ttc_collect.sv@s/assign port_hs\[p\]    = port_valid\[p\] \&\& port_ready\[p\];/assign port_hs[p]    = port_valid[p];/@bmc"
  "scu_go@ttc_collect.sv@s/assign scu_go = pipe_pick\[0\] | pipe_pick\[1\];/assign scu_go = pipe_pick[0];/@bmc"
  "release_ptr@ttc_collect_rr.sv@s/high_q <= high_d;/high_q <= high_q;/@bound"
  "release_share@ttc_collect.sv@s/release_vcu\[1\] = vcu_release_first;/release_vcu[1] = '0;/@bound"
)

status=0
for entry in "${faults[@]}"; do
  IFS='@' read -r name file expr task <<< "$entry"
  dir="$out/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  sed -i -e "$expr" "$dir/rtl/$file"
  if cmp -s "$root/rtl/$file" "$dir/rtl/$file"; then
    echo "FAULT $name: sed left $file unchanged"
    status=1
    continue
  fi
  sed -e "s#^rtl ../../rtl#rtl $dir/rtl#" -e "s#^common ../common#common $root/formal/common#" \
      -e "s#^ttc_collect_proof.sv#$here/ttc_collect_proof.sv#" \
      -e "s#^ttc_dispatch_formal.sv#$here/ttc_dispatch_formal.sv#" \
      "$here/dispatch.sby" > "$dir/dispatch.sby"
  (cd "$dir" && sby -f dispatch.sby "$task" > sby.log 2>&1)
  failed=$(grep -m1 -o 'Assert failed in [^ ]*: [^ ]*' "$dir/sby.log" | sed 's/.*: //')
  step=$(awk '/Checking assertions in step/ { s = "at step " $NF } \
              /BMC failed/ { print s; exit } \
              /Temporal induction failed/ { print "in the induction step"; exit }' \
              "$dir/sby.log" | tr -d '.')
  if [ -n "$failed" ]; then
    echo "FAULT $name ($task): $failed fails $step"
  else
    echo "FAULT $name ($task): NOT CAUGHT"
    status=1
  fi
done
exit $status
