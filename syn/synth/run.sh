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
[ "${SYNTH_TIMING:-1}" = 1 ] || exit 0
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

cp "$dir/netlists.txt" "$dir/summary.txt"
for unit in $(cat "$dir/units.txt"); do
  SYNTH_UNIT=$unit measure sta_$unit timeout 1h sta -no_init -exit syn/synth/sta_unit.tcl > "$dir/sta_$unit.log" 2>&1
  grep "^synth" "$dir/sta_$unit.log" | tee -a "$dir/summary.txt"
done
measure sta_top timeout 2h sta -no_init -exit syn/synth/sta_top.tcl > "$dir/sta_top.log" 2>&1
grep "^synth" "$dir/sta_top.log" | tee -a "$dir/summary.txt"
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
