#!/usr/bin/env bash
# Layout of one unit with the OpenROAD flow, then its sign-off report.
set -euo pipefail

unit=$1
work=$PWD/build/pnr
mkdir -p "$work"
# The flow's makefile names some files only as by-products of other steps, so it
# runs serially even when make pnr runs two units side by side.
flow=(env -u MAKEFLAGS -u MFLAGS make -C syn -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")

echo "pnr: $unit started $(date -u +%H:%M)"
if ! "${flow[@]}" finish >"$work/$unit.log" 2>&1; then
  echo "pnr: $unit flow failed, see $work/$unit.log"
  exit 1
fi
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/report_route.tcl" RUN_LOG_NAME_STEM=7_signoff \
  >"$work/$unit.signoff.log" 2>&1
echo "pnr: $unit done $(date -u +%H:%M)"
