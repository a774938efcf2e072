#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the uniform proof
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh.
# Usage: faults.sh <build folder> [name ...]

proof=uniform

# A failing step is found, and its trace written, much sooner by yices than
# by the solver that proves the design
sby_edit="s#^prove: smtbmc bitwuzla\$#prove: smtbmc yices#"

# name @ file @ sed expression @ task
faults=(
  "expansion@ttc_wb_lane.sv@s/uniform_q <= head_uniform;/uniform_q <= head_uniform || head_expand;/@prove"
  "capture@ttc_vcu.sv@s/data = rdata_i\[s\]\[0+:QuadLanes\];/data = rdata_i[s][q*QuadLanes+:QuadLanes];/@prove"
  "merge_word@ttc_wb.sv@s/assign exp_word\[b\] = sub_rdata_i\[b\]\[0\]\[0\];/assign exp_word[b] = sub_rdata_i[b][1][0];/@prove"
  "detector@ttc_uniform_detect.sv@s/assign equal_o = enable_i \&\& !(|lane_differs);/assign equal_o = enable_i;/@prove"
)

source "$(dirname "$0")/../common/plant_faults.sh"
