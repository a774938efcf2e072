#!/usr/bin/env bash
# ============================================================================
# faults.sh
# Planted faults for the credit proof
# ============================================================================

# Deliberate test bugs, applied to copies of the RTL by plant_faults.sh.
# Usage: faults.sh <build folder> [name ...]

proof=credit

# name @ file @ sed expression @ task
faults=(
  "drop_credit@ttc_wb.sv@s/credit_q <= take\[NumWbPorts+:NumSpipes\] | drop\[NumWbPorts+:NumSpipes\];/credit_q <= take[NumWbPorts+:NumSpipes];/@bmc"
  "merge_credit@ttc_wb.sv@s/credit_q <= take\[NumWbPorts+:NumSpipes\] | drop\[NumWbPorts+:NumSpipes\];/credit_q <= take[NumWbPorts+:NumSpipes] | drop[NumWbPorts+:NumSpipes] | merge[NumWbPorts+:NumSpipes];/@bmc"
  "late_take@ttc_wb_lane.sv@s/assign free         = (state_q == LANE_IDLE) || last_grant;/assign free         = (state_q == LANE_IDLE);/@bmc"
)

source "$(dirname "$0")/../common/plant_faults.sh"
