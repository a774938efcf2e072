#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the traversal unit proofs
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh, each
# against the task that checks its property.
# Usage: faults.sh <build folder> [name ...]

set -u

# name @ file @ sed expression @ task
faults=(
  "resp_repeat@ttc_rt_resp.sv@s/      out_valid_q <= out_load;/      out_valid_q <= out_load || out_valid_q;/@faults"
  "end_every_step@ttc_rt_trav.sv@s/    end_valid_o = stage2_valid_q \&\& !s2_fetch;/    end_valid_o = stage2_valid_q;/@prove"
  "release_early@ttc_rt_resp.sv@s/  assign release_o = done \& quiet_i;/  assign release_o = done;/@prove"
  "arid_fixed@ttc_rt_fetch.sv@s/  assign m_axi_arid_o    = head.slot;/  assign m_axi_arid_o    = '0;/@faults"
  "ar_kept@ttc_rt_fetch.sv@s/  assign ar_fire = m_axi_arvalid_o \&\& m_axi_arready_i;/  assign ar_fire = 1'b0;/@faults"
  "beat_index@ttc_rt_fetch.sv@s/rt_index_t'(received >> 1) : rt_index_t'(received);/rt_index_t'(received >> 1) : rt_index_t'(received_next);/@faults"
  "unknown_used@ttc_rt_fetch.sv@s/  assign known         = r_valid_q \&\& id_known \&\& outstanding_q\[r_id_q\];/  assign known         = r_valid_q \&\& id_known;/@faults"
  "rlast_ignored@ttc_rt_fetch.sv@s/  assign complete    = r_last_q || expected_last;/  assign complete    = expected_last;/@faults"
  "push_first@ttc_rt_trav.sv@s/? s1_found_q\[p+1\] : '0;/? s1_found_q[p] : '0;/@prove"
  "pop_last@ttc_rt_trav.sv@s/      place\[p\] = !seen \&\& !ref_empty/      place[p] = !ref_empty/@prove"
  "stack_over@ttc_rt_trav.sv@s/int'(s1_held) >= StackRecords/int'(s1_held) > StackRecords/@prove"
  "step_over@ttc_rt_trav.sv@s/(steps_q\[s\] >= step_limit_i)/(steps_q[s] > step_limit_i)/@prove"
)

proof=rt
source "$(dirname "$0")/../common/plant_faults.sh"
