#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the SIMT unit proofs
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh. The
# order faults run against the order proof, the others against the thread
# proof, each on its own copy.
# Usage: faults.sh <build folder> [name ...]

set -u

# name @ file @ sed expression @ task
order_faults=(
  "event_busy@ttc_simt_intake.sv@s/assign event_ok     = event_state == WarpRunning;/assign event_ok     = event_state != WarpFree;/@bmc"
  "launch_running@ttc_simt_intake.sv@s/assign launch_ok    = launch_state == WarpFree;/assign launch_ok    = launch_state != WarpBusy;/@bmc"
  "both_taken@ttc_simt_intake.sv@s/assign event_ready_o  = room \&\& !(launch_valid_i \&\& !last_launch_q);/assign event_ready_o  = room;/@bmc"
  "queue_full@ttc_simt_intake.sv@s/assign room           = rst_ni \&\& (credit_q != CreditMax);/assign room           = rst_ni;/@bmc"
  "queue_pop@ttc_fifo.sv@s/read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + ptr_t'(1);/read_ptr_q <= read_ptr_q;/@bmc"
  "retire_done@ttc_simt_intake.sv@s/warp_state_q\[w\] <= retire_free_i ? WarpFree : WarpRunning;/warp_state_q[w] <= WarpRunning;/@bmc"
)

thread_faults=(
  "group_pc@ttc_simt_select.sv@s/              \&\& stage5_q.threads.pc\[t\] == stage5_q.leader_pc;/              ;/@bmc"
  "launch_exited@ttc_simt_update.sv@s/pass_i.mask\[t\] ? ThreadReady : ThreadExited;/ThreadReady;/@bmc"
  "old_group_runs@ttc_simt_update.sv@s/applied.threads.state\[t\].kind    = ThreadReady;/applied.threads.state[t].kind    = ThreadRunning;/@bmc"
  "conv_rule@ttc_simt_update.sv@s/conv_release\[b\] = (waiting_at\[b\] != '0) \&\& (missing == '0);/conv_release[b] = (waiting_at[b] != '0);/@bmc"
  "sync_rule@ttc_simt_update.sv@s/sync_release\[t\] = sync_wait\[t\] \&\& (missing == '0);/sync_release[t] = sync_wait[t];/@bmc"
  "early_barrier@ttc_simt_select.sv@s/                         \&\& stage4_q.threads.state\[t\].barrier == stage4_q.early_wait;/                         ;/@prove"
  "pointer_stuck@ttc_simt_select.sv@s/stage4.pointer = thread_index(rotate_pick);/stage4.pointer = pointer;/@bmc"
  "yield_only@ttc_simt_select.sv@s/       \&\& (rel_i.op == OpYield || (due_t'(counter) + due_t'(1) >= due_t'(rel_i.limit)));/       \&\& rel_i.op == OpYield;/@bmc"
  "fault_kind@ttc_simt_select.sv@s/resp.kind = RespFault;/resp.kind = RespDone;/@prove"
  "all_exited@ttc_simt_select.sv@s/all_exited = (stage5_q.ready | stage5_q.waiting) == '0;/all_exited = stage5_q.ready == '0;/@prove"
)

status=0

(
  proof=simt_order
  faults=("${order_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

(
  proof=simt_threads
  faults=("${thread_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

exit $status
