#!/bin/bash
# ============================================================================
# faults.sh
# Planted faults for the credit proof
# ============================================================================

# Every fault here is a deliberate test bug. It is applied with sed to a copy
# of the RTL under the build folder, never to rtl/, and the proof task named
# with it must then fail. Usage: faults.sh <build folder>

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "${1:?build folder}"
out=$(cd "$1" && pwd)/credit_faults
mkdir -p "$out"

# name @ file @ sed expression @ task
faults=(
  "drop_credit@ttc_wb.sv@s/credit_q <= take\[NumWbPorts+:NumSpipes\] | drop\[NumWbPorts+:NumSpipes\];/credit_q <= take[NumWbPorts+:NumSpipes];/@bmc"
  "merge_credit@ttc_wb.sv@s/credit_q <= take\[NumWbPorts+:NumSpipes\] | drop\[NumWbPorts+:NumSpipes\];/credit_q <= take[NumWbPorts+:NumSpipes] | drop[NumWbPorts+:NumSpipes] | merge[NumWbPorts+:NumSpipes];/@bmc"
  "late_take@ttc_wb_lane.sv@s/assign free         = (state_q == LANE_IDLE) || last_grant;/assign free         = (state_q == LANE_IDLE);/@bmc"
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
      -e "s#^ttc_credit_formal.sv#$here/ttc_credit_formal.sv#" \
      "$here/credit.sby" > "$dir/credit.sby"
  (cd "$dir" && sby -f credit.sby "$task" > sby.log 2>&1)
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
