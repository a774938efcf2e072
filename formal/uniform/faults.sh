#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Uniform proof on RTL copies with planted faults
# ============================================================================

# Each fault is a deliberate test bug. It is applied to a copy of the RTL
# under the build folder, never to rtl/, and the proof must fail on it. The
# script stops with an error when a fault no longer applies or when the proof
# passes with the fault in place.
#
# Usage: faults.sh BUILD_FOLDER [TASK [FAULT...]]

set -euo pipefail

build=$(realpath -m "$1")
task=${2:-prove}
shift $(( $# < 2 ? $# : 2 ))
only=("$@")
root=$(cd "$(dirname "$0")/../.." && pwd)
sby=${SBY:-sby}

# name@file@text in the RTL@text of the fault
faults=(
  "expansion@ttc_wb_lane.sv@uniform_q <= head_uniform;@uniform_q <= head_uniform || head_expand;"
  "capture@ttc_vcu.sv@data = rdata_i[s][0+:QuadLanes];@data = rdata_i[s][q*QuadLanes+:QuadLanes];"
  "merge_word@ttc_wb.sv@assign exp_word[b] = sub_rdata_i[b][0][0];@assign exp_word[b] = sub_rdata_i[b][1][0];"
  "detector@ttc_uniform_detect.sv@assign equal_o = enable_i && !(|lane_differs);@assign equal_o = enable_i;"
)

status=0

for entry in "${faults[@]}"; do
  IFS='@' read -r name file text fault <<< "$entry"
  if [ ${#only[@]} -gt 0 ] && [[ " ${only[*]} " != *" $name "* ]]; then
    continue
  fi
  dir=$build/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  # Plant the fault
  if [ "$(grep -cF -- "$text" "$dir/rtl/$file")" != 1 ]; then
    echo "FAIL fault $name: the text is not found once in $file"
    status=1
    continue
  fi
  python3 - "$dir/rtl/$file" "$text" "$fault" <<'EOF'
import sys
path, text, fault = sys.argv[1:4]
with open(path) as handle:
    source = handle.read()
with open(path, "w") as handle:
    handle.write(source.replace(text, fault))
EOF

  # Same proof, reading the copy. A failing step is found, and its trace
  # written, much sooner by yices than by the solver that proves the design.
  sed -e "s#^rtl ../../rtl\$#rtl $dir/rtl#" \
      -e "s#^prove: smtbmc bitwuzla\$#prove: smtbmc yices#" \
      -e "s#^common ../common\$#common $root/formal/common#" \
      -e "s#^ttc_uniform_formal.sv\$#$root/formal/uniform/ttc_uniform_formal.sv#" \
      -e "s#^ttc_uniform_units.sv\$#$root/formal/uniform/ttc_uniform_units.sv#" \
      "$root/formal/uniform/uniform.sby" > "$dir/uniform.sby"

  # Only a failed assertion counts. A build error or a time-out is no kill.
  echo "fault $name ($file, $task)"
  (cd "$dir" && "$sby" -f --prefix "$dir/run" uniform.sby "$task" > "$dir/sby.log" 2>&1) || true
  failed=$(grep -m1 -oE 'failed assertion [^ ]+' "$dir/sby.log" | sed -e 's/.*\.//' || true)
  step=$(grep -m1 -oE 'failed assertion .* step [0-9]+' "$dir/sby.log" | sed -e 's/.* step //' || true)
  if [ -z "$failed" ]; then
    grep -E 'DONE' "$dir/sby.log" | sed -e 's/^SBY [0-9:]* //'
    echo "FAIL fault $name: no assertion failed"
    status=1
  elif [ -n "$step" ]; then
    echo "fault $name: $failed fails at step $step"
  else
    echo "fault $name: $failed fails the induction step"
  fi
done

exit $status
