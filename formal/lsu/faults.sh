#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the load-store unit proofs
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh, each
# against the proof that owns its property.
# Usage: faults.sh <build folder> [name ...]

set -u

# name @ file @ sed expression @ task
order_faults=(
  "id_busy@ttc_lsu_track.sv@s/assign free     = ~busy_q;/assign free     = '1;/@bmc"
  "free_other@ttc_lsu_track.sv@s/      released\[r_i.id\] = 1'b1;/      released[0] = 1'b1;/@bmc"
  "b_kept@ttc_lsu_track.sv@s/assign b_hit   = b_valid_i \&\& busy_q\[b_i.id\] \&\& b_write;/assign b_hit   = 1'b0;/@bmc"
  "ar_twice@ttc_lsu_axi.sv@s/assign ar_pop = ar_valid \&\& m_axi_arready_i;/assign ar_pop = 1'b0;/@bmc"
  "wb_repeat@ttc_lsu_wb.sv@s/      wb_valid_q <= request != '0;/      wb_valid_q <= request != '0 || wb_valid_q;/@bmc"
  "slot_kept@ttc_lsu_gather.sv@s/      free_hit\[s\] = take \&\& offered\[s\];/      free_hit[s] = 1'b0;/@bmc"
  "store_result@ttc_lsu_smem_bank.sv@s/      read_valid_q <= bank_valid_q \&\& !bank_q.op.store;/      read_valid_q <= bank_valid_q;/@bmc"
  "fence_kept@ttc_lsu_intake.sv@s/          pending_q\[w\] <= 1'b0;/          pending_q[w] <= 1'b1;/@bmc"
  "size_illegal@ttc_lsu_intake.sv@s/  assign illegal   = (op == OpIllegal) || (access_op \&\& (size == SizeIllegal));/  assign illegal   = (op == OpIllegal);/@bmc"
)

hazard_faults=(
  "read_after_write@ttc_lsu_track.sv@s/(sreq_i.write || entry_q\[e\].write);/sreq_i.write;/@bmc"
  "write_after_read@ttc_lsu_track.sv@s/(sreq_i.write || entry_q\[e\].write);/entry_q[e].write;/@bmc"
  "fence_open@ttc_lsu_intake.sv@s/  assign fence_ok    = pending_q \& closed_clear;/  assign fence_ok    = pending_q;/@bmc"
  "epoch_swap@ttc_lsu_intake.sv@s/  assign stage_epoch   = current_q\[warp\];/  assign stage_epoch   = !current_q[warp];/@bmc"
  "store_fin_early@ttc_lsu_coalesce.sv@s/  assign finishes  = m_valid_q \&\& m_last_q \&\& m_moves;/  assign finishes  = m_valid_q \&\& m_moves;/@bmc"
  "shared_done_each@ttc_lsu_smem_bank.sv@s/bank_q.op.store \&\& bank_q.last$/bank_q.op.store/@bmc"
  "load_done_epoch@ttc_lsu_wb.sv@s/  assign done_o.epoch = epoch_q;/  assign done_o.epoch = !epoch_q;/@bmc"
)

smem_faults=(
  "leader_any@ttc_lsu_smem_select.sv@s/        blocked |= pending_q\[j\] \&\& same_bank_q\[pair(i, j)\];/        blocked |= 1'b0;/@bmc"
  "serve_bank@ttc_lsu_smem_select.sv@s/        on_leader |= leader\[j\] \&\& same_word_q\[pair(i, j)\];/        on_leader |= leader[j] \&\& same_bank_q[pair(i, j)];/@bmc"
  "word_relation@ttc_lsu_smem_select.sv@s/        same_word\[pair(i, j)\] = head_word\[i\] == head_word\[j\];/        same_word[pair(i, j)] = head_bank[i] == head_bank[j];/@bmc"
  "extra_pass@ttc_lsu_smem_select.sv@s/    last      = remaining == '0;/    last      = remaining == '0 \&\& !first_q;/@bmc"
  "bank_all@ttc_lsu_smem_bank.sv@s/      bank_ce\[b\] = bank_valid_q \&\& bank_hit\[b\];/      bank_ce[b] = bank_valid_q;/@bmc"
)

progress_faults=(
  "offer_skip@ttc_lsu_gather.sv@s/(read_count_q\[s\] == '0) \&\& !offered\[s\];/(read_count_q[s] == '0) \&\& offer_slot_q != slot_t'(s);/@faults"
  "wb_fixed@ttc_lsu_wb.sv@s/  assign after_last = ~((last_q << 1) - source_mask_t'(1));/  assign after_last = '1;/@faults"
  "fence_later@ttc_lsu_intake.sv@s/      closed_count    = count_q\[w\]\[closed\];/      closed_count    = count_q[w][closed] | count_q[w][!closed];/@faults"
  "fence_hold_lost@ttc_lsu_intake.sv@s/        priority_q <= fence_warp_o;/        priority_q <= '0;/@faults"
)

status=0

(
  proof=lsu_order
  faults=("${order_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

(
  proof=lsu_hazard
  faults=("${hazard_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

(
  proof=lsu_smem
  faults=("${smem_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

(
  proof=lsu_progress
  faults=("${progress_faults[@]}")
  source "$(dirname "$0")/../common/plant_faults.sh"
) || status=1

exit $status
