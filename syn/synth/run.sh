#!/usr/bin/env bash
# One build of make synth: elaboration, the top level and the units in
# parallel, then unit and block timing
set -uo pipefail
dir=$SYNTH_DIR
mkdir -p "$dir"
case $SYNTH_BUILD in
  rd) build=0 ;;
  cs) build=1 ;;
  *) echo "synth: unknown build $SYNTH_BUILD"; exit 1 ;;
esac
export SYNTH_FLIST=rtl/$SYNTH_BUILD.f SYNTH_PARAMS="BUILD $build LOG2_N $SYNTH_LOG2_N"
start=$(date +%s)

# Every step records its wall time and peak memory beside its log
measure() {
  local name=$1
  shift
  /usr/bin/time -f "%e s %M kB" -o "$dir/$name.time" "$@"
}
export -f measure
export dir

measure elab yosys -q -l "$dir/elab.log" -c syn/synth/elab.tcl || { echo "synth $SYNTH_BUILD: elaboration failed, see $dir/elab.log"; exit 1; }
measure top yosys -q -l "$dir/top.log" -c syn/synth/top.tcl || { echo "synth $SYNTH_BUILD: top level failed, see $dir/top.log"; exit 1; }

# Unit keys. A unit netlist is linked only if the key stored beside it
# matches the key of this elaboration, so a unit whose RTL, parameters or
# synthesis script changed is never linked from an older run.
measure keys yosys -q -l "$dir/keys.log" -c syn/synth/keys.tcl || { echo "synth $SYNTH_BUILD: unit keys failed, see $dir/keys.log"; exit 1; }
recipe=$( { cat syn/synth/unit.tcl; echo "$SYNTH_LIBS $SYNTH_MACRO_LIBS $SYNTH_PERIOD"; yosys -V; } | sha256sum)
for unit in $(cat "$dir/units.txt"); do
  { python3 syn/synth/unit_key.py "$dir/unit_$unit.il"; echo "$recipe"; } | sha256sum | cut -d' ' -f1 > "$dir/unit_$unit.key"
done

# Units to synthesize, all of them unless SYNTH_UNITS names some
if [ -z "${SYNTH_UNITS:-}" ]; then
  cp "$dir/units.txt" "$dir/run_units.txt"
else
  tr ' ' '\n' <<< "$SYNTH_UNITS" | sed '/^$/d' > "$dir/run_units.txt"
  for unit in $(cat "$dir/run_units.txt"); do
    grep -qx "$unit" "$dir/units.txt" || { echo "synth $SYNTH_BUILD: no unit $unit in this build"; exit 1; }
  done
fi
# With SYNTH_REUSE=1 a named unit whose netlist is current is not run again
if [ "${SYNTH_REUSE:-0}" = 1 ]; then
  for unit in $(cat "$dir/run_units.txt"); do
    [ -f "$dir/unit_$unit.v" ] && cmp -s "$dir/unit_$unit.key" "$dir/unit_$unit.v.key" || echo "$unit"
  done > "$dir/stale_units.txt"
  mv "$dir/stale_units.txt" "$dir/run_units.txt"
fi
echo "synth $SYNTH_BUILD: synthesizing $(tr '\n' ' ' < "$dir/run_units.txt")" | tee "$dir/netlists.txt"
for unit in $(cat "$dir/run_units.txt"); do
  rm -f "$dir/unit_$unit.v.key"
done

# The datapath units first, so the long ones start early
failed=0
{ grep -x -E 'fft[0-9]|rcmc|phgen|spmul' "$dir/run_units.txt"; grep -v -x -E 'fft[0-9]|rcmc|phgen|spmul' "$dir/run_units.txt"; } > "$dir/order.txt"
export SYNTH_UNIT_TIMEOUT=${SYNTH_UNIT_TIMEOUT:-2h}
xargs -a "$dir/order.txt" -P "$SYNTH_JOBS" -I{} env SYNTH_UNIT={} bash -c \
  'measure unit_{} timeout "$SYNTH_UNIT_TIMEOUT" yosys -q -l "$dir/unit_{}.log" -c syn/synth/unit.tcl && cp "$dir/unit_{}.key" "$dir/unit_{}.v.key"' || failed=1
echo "synth $SYNTH_BUILD: yosys took $(( $(date +%s) - start )) s"
[ $failed -eq 0 ] || { echo "synth $SYNTH_BUILD: a unit failed or timed out, see $dir/unit_*.log"; exit 1; }

# SYNTH_TIMING=units times the named units alone, without linking the block
if [ "${SYNTH_TIMING:-1}" = units ]; then
  [ -n "${SYNTH_UNITS:-}" ] || { echo "synth $SYNTH_BUILD: SYNTH_TIMING=units needs SYNTH_UNITS"; exit 1; }
  for unit in $SYNTH_UNITS; do
    cmp -s "$dir/unit_$unit.key" "$dir/unit_$unit.v.key" && [ -f "$dir/unit_$unit.v" ] \
      || { echo "synth $SYNTH_BUILD: unit $unit has no netlist from this elaboration"; exit 1; }
    SYNTH_UNIT=$unit measure sta_$unit timeout 1h sta -no_init -exit syn/synth/sta_unit.tcl > "$dir/sta_$unit.log" 2>&1
    grep "^synth" "$dir/sta_$unit.log"
    grep -q "^synth unit_$unit: worst setup slack" "$dir/sta_$unit.log" \
      || { echo "synth $SYNTH_BUILD: no timing for unit $unit, see $dir/sta_$unit.log"; exit 1; }
  done
  exit 0
fi

# Every netlist must come from this elaboration before anything is linked
case ${SYNTH_TIMING:-1} in
  1 | hold) ;;
  *) exit 0 ;;
esac
stale=0
for unit in $(cat "$dir/units.txt"); do
  if cmp -s "$dir/unit_$unit.key" "$dir/unit_$unit.v.key" && [ -f "$dir/unit_$unit.v" ]; then
    grep -qx "$unit" "$dir/run_units.txt" || echo "synth $SYNTH_BUILD: unit $unit kept, its elaboration is unchanged" | tee -a "$dir/netlists.txt"
  else
    echo "synth $SYNTH_BUILD: unit $unit has no netlist from this elaboration, name it in SYNTH_UNITS"
    stale=1
  fi
done
[ $stale -eq 0 ] || exit 1

# Hold timing of the linked block at the fast corner. The report passes only
# if every line of it is read, it counts at least one endpoint and no slack
# is negative.
hold() {
  measure sta_hold timeout 2h sta -no_init -no_splash -exit syn/synth/sta_hold.tcl > "$dir/sta_hold.log" 2>&1
  local status=$?
  grep "^synth" "$dir/sta_hold.log" | tee -a "$dir/$1"
  [ $status -eq 0 ] || { echo "synth $SYNTH_BUILD: hold timing failed, see $dir/sta_hold.log"; return 1; }
  awk -v number='-?[0-9]+[.][0-9]' -v name='[^ ]+' '
    function fail(text) { print "synth lip_top: hold " text; failed = 1 }
    $0 ~ "^synth lip_top: hold into " name " " name " worst slack " number " ps, earliest arrival " number \
          " ps, [0-9]+ inputs, from [a-z0-9_,]+$" {
      if ($9 < 0) fail("negative slack into " $5 " " $6)
      groups++
      next
    }
    $0 ~ "^synth lip_top: hold earliest arrival at a unit input " number " ps [(]" name "[)], [0-9]+ of [0-9]+ inputs before 40 ps$" { next }
    $0 ~ "^synth lip_top: hold inputs [0-9]+ from units, [0-9]+ of them reach no hold check, [0-9]+ from block ports or constants only, [0-9]+ unused$" { next }
    $0 ~ "^synth lip_top: hold worst slack " number " ps at " name " over [0-9]+ boundary endpoints$" {
      summaries++
      if ($6 < 0) fail("negative worst slack")
      if ($11 + 0 == 0) fail("no boundary endpoint")
      next
    }
    { fail("report line not read: " $0) }
    END {
      if (summaries != 1 || groups == 0) fail("summary or unit inputs missing")
      exit failed
    }' "$dir/sta_hold.log" || { echo "synth $SYNTH_BUILD: hold check failed, see $dir/sta_hold.log"; return 1; }
}

if [ "${SYNTH_TIMING:-1}" = hold ]; then
  cp "$dir/netlists.txt" "$dir/hold_summary.txt"
  hold hold_summary.txt || exit 1
  echo "synth $SYNTH_BUILD: took $(( $(date +%s) - start )) s in all" | tee -a "$dir/hold_summary.txt"
  exit 0
fi

cp "$dir/netlists.txt" "$dir/summary.txt"
for unit in $(cat "$dir/units.txt"); do
  SYNTH_UNIT=$unit measure sta_$unit timeout 1h sta -no_init -exit syn/synth/sta_unit.tcl > "$dir/sta_$unit.log" 2>&1
  grep "^synth" "$dir/sta_$unit.log" | tee -a "$dir/summary.txt"
done
measure sta_top timeout 2h sta -no_init -exit syn/synth/sta_top.tcl > "$dir/sta_top.log" 2>&1
grep "^synth" "$dir/sta_top.log" | tee -a "$dir/summary.txt"
hold summary.txt
hold_status=$?
echo "synth $SYNTH_BUILD: took $(( $(date +%s) - start )) s in all" | tee -a "$dir/summary.txt"

# Every unit and the block must have reported
for unit in $(cat "$dir/units.txt"); do
  grep -q "^synth unit_$unit: worst setup slack" "$dir/summary.txt" \
    || { echo "synth $SYNTH_BUILD: no timing for unit $unit, see $dir/sta_$unit.log"; exit 1; }
done
for item in cells macros "worst setup slack" into; do
  grep -q "^synth lip_top: $item" "$dir/summary.txt" \
    || { echo "synth $SYNTH_BUILD: no $item in the block report, see $dir/sta_top.log"; exit 1; }
done
[ $hold_status -eq 0 ] || exit 1
