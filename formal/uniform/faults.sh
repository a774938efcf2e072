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
# Usage: faults.sh BUILD_FOLDER [TASK]

set -euo pipefail

build=$(realpath -m "$1")
task=${2:-prove}
root=$(cd "$(dirname "$0")/../.." && pwd)
sby=${SBY:-sby}

# name|file|text in the RTL|text of the fault
faults=(
  "expansion|ttc_wb_lane.sv|uniform_q <= head_uniform;|uniform_q <= head_uniform || head_expand;"
  "capture|ttc_vcu.sv|data = rdata_i[s][0+:QuadLanes];|data = rdata_i[s][q*QuadLanes+:QuadLanes];"
  "detector|ttc_uniform_detect.sv|assign equal_o = enable_i && !(|lane_differs);|assign equal_o = enable_i;"
)

status=0

for entry in "${faults[@]}"; do
  IFS='|' read -r name file text fault <<< "$entry"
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

  # Same proof, reading the copy
  sed -e "s#^rtl ../../rtl\$#rtl $dir/rtl#" \
      -e "s#^common ../common\$#common $root/formal/common#" \
      -e "s#^ttc_uniform_formal.sv\$#$root/formal/uniform/ttc_uniform_formal.sv#" \
      -e "s#^ttc_uniform_units.sv\$#$root/formal/uniform/ttc_uniform_units.sv#" \
      "$root/formal/uniform/uniform.sby" > "$dir/uniform.sby"

  echo "fault $name ($file)"
  if (cd "$dir" && "$sby" -f --prefix "$dir/run" uniform.sby "$task" > "$dir/sby.log" 2>&1); then
    echo "FAIL fault $name: the proof passes with the fault"
    status=1
  else
    grep -E 'Assert failed|summary: +failed|DONE' "$dir/sby.log" | sed -e 's/^SBY [0-9:]* //' | head -n 8
  fi
done

exit $status
