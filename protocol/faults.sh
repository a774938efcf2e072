#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the protocol models
# ============================================================================

# Deliberate test bugs. Each is applied with sed to a copy of its model, and
# the copy must give a counterexample.
# Usage: faults.sh <build folder> <rumur command> <cc command> <timeout> [name ...]

set -u
build=$1
rumur=$2
cc=$3
limit=$4
shift 4

# name @ model @ sed expressions, separated by ;
faults=(
  "read_past_write@lsu_messages@s/(write | entries\[id\].write)/write/"
  "read_past_write_pipe@lsu_pipeline@s/(write | entries\[id\].write)/write/"
  "store_last_b@lsu_messages@/^  entry_rec_t : record\$/a\    last   : boolean;
/^    entries\[id\].lanes := served;\$/a\    entries[id].last := forall l : lane_t do !coal.pending[l] | served[l] end;
s/^      CountAdd(coal.instr.warp, coal.instr.epoch);\$/      -- no count per sector/
s/^    CountSub(coal.instr.warp, coal.instr.epoch);\$/    if !coal.instr.live[0] \& !coal.instr.live[1] then CountSub(coal.instr.warp, coal.instr.epoch); endif;/
s/^    CountSub(entries\[id\].warp, entries\[id\].epoch);\$/    if entries[id].last then CountSub(entries[id].warp, entries[id].epoch); endif;/"
  "split_check_alloc@lsu_pipeline@/^  entry_rec_t : record\$/a\    fresh  : boolean;
s/if entries\[id\].sector = sector \& (write/if !entries[id].fresh \& entries[id].sector = sector \& (write/
/^    entries\[alloc_id\].busy := true;\$/a\    entries[alloc_id].fresh := true;
/^  pass_enter := PassEnters(sres_taken);\$/a\  for i : entry_t do if entries[i].busy then entries[i].fresh := false; endif; end;"
  "one_counter@lsu_messages@s/count\[w\]\[e\]/count[w][0]/g
s/count\[w\]\[fence_epoch\[w\]\] = 0/count[w][0] = 0/"
  "one_counter_pipe@lsu_pipeline@s/delta\[w\]\[e\] := delta\[w\]\[e\] + d;/delta[w][0] := delta[w][0] + d;/
s/count\[w\]\[fence_epoch\[w\]\] = 0/count[w][0] = 0/"
  "free_on_handshake@lsu_pipeline@/^    r_reg.id := rsel;\$/a\    undefine entries[rsel]; entries[rsel].busy := false;"
  "rmw_pass_between@lsu_pipeline@s/^  if sbank.valid \& sbank.store then\$/  if false then/"
  "early_slot_fin@lsu_pipeline@/^    next_m.last := last_pass;\$/a\    if last_pass \& !loop.instr.store then fin_slot[loop.slot] := true; endif;"
)

mkdir -p "$build"
status=0
for entry in "${faults[@]}"; do
  name=${entry%%@*}
  rest=${entry#*@}
  model=${rest%%@*}
  script=${rest#*@}
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi

  copy=$build/$name.m
  sed -e "$script" "$(dirname "$0")/$model.m" > "$copy"
  if cmp -s "$copy" "$(dirname "$0")/$model.m"; then
    echo "FAIL $name: the fault changed nothing"
    status=1
    continue
  fi

  # A fault that does not build, or runs out of time, is no kill
  if ! $rumur "$copy" -o "$build/$name.c" > "$build/$name.gen.log" 2>&1 ||
     ! $cc -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: does not build"
    status=1
    continue
  fi
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  property=$(grep -A2 'error trace for the error' "$build/$name.log" | sed -n '3p' | sed 's/^[[:space:]]*//')
  if [ $rc -ne 0 ] && [ $rc -ne 124 ] && grep -q 'error(s) found' "$build/$name.log"; then
    echo "killed $name ($model): $property"
  else
    echo "FAIL $name ($model): no counterexample (exit $rc)"
    status=1
  fi
done
exit $status
