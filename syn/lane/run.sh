#!/bin/bash
# Synthesize a lane unit with the stock flow and time it at the slow corner: run.sh [top] [work dir]
# LANE_ANTENNAS=16 synthesizes the unit at 16 antennas.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
top=${1:-ldg_lane}
work=${2:-$root/build/lane/syn}
export TMPDIR=/tmp
nick=$top${LANE_ANTENNAS:+_$LANE_ANTENNAS}
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/lane/config.mk" DESIGN_NAME="$top" \
  WORK_HOME="$work" ${LANE_FILE_LIST:+LANE_FILE_LIST=$LANE_FILE_LIST} synth
results=$work/results/asap7/$nick/base
libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/lane/config.mk" DESIGN_NAME="$top" \
  WORK_HOME="$work" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
LIB_FILES="$libs" NETLIST=$results/1_2_yosys.v DESIGN_NAME=$top SDC_FILE="$root/syn/lane/constraint.sdc" \
  REPORT=$work/$nick.timing.rpt sta -no_init -exit "$root/syn/lane/sta.tcl"
grep -E "^worst|^tns" "$work/$nick.timing.rpt"
