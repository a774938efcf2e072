#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the order proof
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh.
# Usage: faults.sh <build folder> [name ...]

proof=hazard

# name @ file @ sed expression @ task
faults=(
  "raw_array@ttc_scoreboard.sv@s/raw                = raw | (src_reg\[s\] \&\& |(write_q\[w\] \& hot));/raw                = raw;/@bmc"
  "raw_bypass@ttc_scoreboard.sv@s/raw = raw | (rec_q\[k\].dst_valid \&\& src_reg\[s\] \&\& head_i\[w\].src\[s\] == rec_q\[k\].dst);/raw = raw;/@bmc"
  "war_array@ttc_scoreboard.sv@s/war = dst_valid \&\& |(reads_nz\[w\] \& dst_hot);/war = 1'b0;/@bmc"
  "waw_array@ttc_scoreboard.sv@s/waw = dst_valid \&\& |(write_q\[w\] \& dst_hot);/waw = 1'b0;/@bmc"
  "last_grant@ttc_wb_lane.sv@s/assign last_grant   = (state_q == LANE_WRITE) \&\& ((quads_q \& ~wgnt_i) == '0);/assign last_grant   = (state_q == LANE_WRITE) \&\& (wgnt_i != '0);/@bmc"
)

source "$(dirname "$0")/../common/plant_faults.sh"
