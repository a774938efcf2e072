#!/bin/bash
# ============================================================================
# faults.sh
# Planted faults for the order proof
# ============================================================================

# Every fault here is a deliberate test bug. It is applied with sed to a copy
# of the RTL under the build folder, never to rtl/, and the bounded task of
# the order proof must then fail. Usage: faults.sh <build folder> [name ...]

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "${1:?build folder}/hazard_faults"
out=$(cd "$1/hazard_faults" && pwd)
shift

# name @ file @ sed expression
faults=(
  "raw_array@ttc_scoreboard.sv@s/raw                = raw | (src_reg\[s\] \&\& |(write_q\[w\] \& hot));/raw                = raw;/"
  "raw_bypass@ttc_scoreboard.sv@s/raw = raw | (rec_q\[k\].dst_valid \&\& src_reg\[s\] \&\& head_i\[w\].src\[s\] == rec_q\[k\].dst);/raw = raw;/"
  "war_array@ttc_scoreboard.sv@s/war = dst_valid \&\& |(reads_nz\[w\] \& dst_hot);/war = 1'b0;/"
  "waw_array@ttc_scoreboard.sv@s/waw = dst_valid \&\& |(write_q\[w\] \& dst_hot);/waw = 1'b0;/"
  "last_grant@ttc_wb_lane.sv@s/assign last_grant   = (state_q == LANE_WRITE) \&\& ((quads_q \& ~wgnt_i) == '0);/assign last_grant   = (state_q == LANE_WRITE) \&\& (wgnt_i != '0);/"
)

status=0
for entry in "${faults[@]}"; do
  IFS='@' read -r name file expr <<< "$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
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
      -e "s#^ttc_hazard_formal.sv#$here/ttc_hazard_formal.sv#" \
      "$here/hazard.sby" > "$dir/hazard.sby"
  (cd "$dir" && sby -f hazard.sby bmc > sby.log 2>&1)
  failed=$(grep -m1 -o 'Assert failed in [^ ]*: [^ ]*' "$dir/sby.log" | sed 's/.*: //')
  step=$(awk '/Checking assertions in step/ { s = $NF } /BMC failed/ { print s; exit }' \
              "$dir/sby.log" | tr -d '.')
  if [ -n "$failed" ]; then
    echo "FAULT $name: $failed fails at step $step"
  else
    echo "FAULT $name: NOT CAUGHT"
    status=1
  fi
done
exit $status
