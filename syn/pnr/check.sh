#!/usr/bin/env bash
# Pass or fail a finished unit layout on the flow's reports
set -uo pipefail
name=lip_$PNR_UNIT
logs=$PNR_DIR/logs/asap7/$name/base
failed=0

metric() {
  grep -o "\"$1\": *[-0-9.e+]*" "$2" 2>/dev/null | tail -1 | sed 's/.*: *//'
}

need() {
  local label=$1 value=$2 rule=$3
  if [ -z "$value" ]; then
    echo "pnr $PNR_UNIT: $label not found"
    failed=1
  elif ! awk -v v="$value" "BEGIN { exit !(v $rule) }"; then
    echo "pnr $PNR_UNIT: $label $value, must be $rule"
    failed=1
  else
    echo "pnr $PNR_UNIT: $label $value"
  fi
}

# Every repair_timing call reports its hold buffers. A run whose clock tree
# step left no log has no count at all.
hold_buffers() {
  [ -f "$logs/4_1_cts.log" ] || return
  cat "$logs"/*.log | grep -o 'Inserted [0-9]* hold buffers' | awk '{n += $2} END {print n + 0}'
}

# Synthesis run earlier by make pnr-synth counts as well
wall_time() {
  [ -f "$PNR_DIR/wall_seconds" ] || return
  cat "$PNR_DIR/wall_seconds" "$PNR_DIR/synth_seconds" 2>/dev/null | awk '{s += $1} END {print s}'
}

# Largest resident set of any step
peak_memory() {
  grep -ho 'Peak memory: [0-9]*KB' "$logs"/*.log 2>/dev/null \
    | awk '{kb = $3 + 0; if (kb > m) m = kb} END {if (m) printf "%d\n", m / 1024}'
}

finish=$logs/6_report.json
route=$logs/5_2_route.json
signoff=$logs/7_signoff.log

need "cells" "$(metric finish__design__instance__count__stdcell "$finish")" "> 0"
need "macros" "$(metric finish__design__instance__count__macros "$finish")" ">= 0"
need "area (um2)" "$(metric finish__design__instance__area "$finish")" "> 0"
need "hold buffers" "$(hold_buffers)" ">= 0"
need "wall time (s)" "$(wall_time)" "> 0"
need "peak memory (MB)" "$(peak_memory)" "> 0"
need "router DRC violations" "$(metric detailedroute__route__drc_errors "$route")" "== 0"
need "unrouted nets" "$(awk '/^signoff .* unrouted /{print $4}' "$signoff" 2>/dev/null)" "== 0"
for corner in WC BC; do
  for check in setup hold; do
    line=$(grep "^signoff $name $corner $check " "$signoff" 2>/dev/null)
    need "$corner $check worst slack (ps)" "$(echo "$line" | awk '{print $6}')" ">= 0"
    need "$corner $check total negative slack (ps)" "$(echo "$line" | awk '{print $8}')" ">= 0"
  done
done

if [ $failed -ne 0 ]; then
  echo "pnr $PNR_UNIT: FAILED"
  exit 1
fi
echo "pnr $PNR_UNIT: passed"
