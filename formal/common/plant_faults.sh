# ============================================================================
# plant_faults.sh
# Proof runs on RTL copies with planted faults
# ============================================================================

# Sourced by the faults.sh of a proof folder, which sets proof (the .sby name),
# faults and, where needed, sby_edit. Each fault is a deliberate test bug. It
# is applied with sed to a copy of the RTL under the build folder, never to
# rtl/, and must change exactly one line. Only a failed assertion counts as a
# catch: a build error or a time-out is no kill. FAULT_TASK, when set, runs
# every fault against that task in place of its own.
#
# Usage: faults.sh <build folder> [name ...]
#
# faults entries: name @ file @ sed expression @ task

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "${1:?build folder}/${proof}_faults"
out=$(cd "$1/${proof}_faults" && pwd)
shift
sby_edit=${sby_edit:-}

status=0
for entry in "${faults[@]}"; do
  IFS='@' read -r name file expr task <<< "$entry"
  task=${FAULT_TASK:-$task}
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  dir="$out/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  # Plant the fault
  sed -i -e "$expr" "$dir/rtl/$file"
  changed=$(diff "$root/rtl/$file" "$dir/rtl/$file" | grep -c '^<')
  if [ "$changed" != 1 ]; then
    echo "FAULT $name: sed changed $changed lines of $file, not one"
    status=1
    continue
  fi

  # Same proof, reading the copy
  sed -e "s#^rtl ../../rtl\$#rtl $dir/rtl#" \
      -e "s#^common ../common\$#common $root/formal/common#" \
      -e "s#^\([a-z_]*\.sv\)\$#$here/\1#" \
      ${sby_edit:+-e "$sby_edit"} \
      "$here/$proof.sby" > "$dir/$proof.sby"
  (cd "$dir" && ${SBY:-sby} -f "$proof.sby" "$task" > sby.log 2>&1)
  failed=$(grep -o 'Assert failed in [^ ]*: [^ ]*' "$dir/sby.log" | sed 's/.*: //' | sort -u \
           | paste -sd ' ')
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
