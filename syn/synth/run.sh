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

yosys -q -l "$dir/elab.log" -c syn/synth/elab.tcl || { echo "synth $SYNTH_BUILD: elaboration failed, see $dir/elab.log"; exit 1; }
yosys -q -l "$dir/top.log" -c syn/synth/top.tcl || { echo "synth $SYNTH_BUILD: top level failed, see $dir/top.log"; exit 1; }

# The datapath units first, so the long ones start early
failed=0
{ grep -x -E 'fft[0-9]|rcmc|phgen|spmul' "$dir/units.txt"; grep -v -x -E 'fft[0-9]|rcmc|phgen|spmul' "$dir/units.txt"; } > "$dir/order.txt"
xargs -a "$dir/order.txt" -P "$SYNTH_JOBS" -I{} env SYNTH_UNIT={} \
  timeout "${SYNTH_UNIT_TIMEOUT:-2h}" yosys -q -l "$dir/unit_{}.log" -c syn/synth/unit.tcl || failed=1
echo "synth $SYNTH_BUILD: yosys took $(( $(date +%s) - start )) s"
[ $failed -eq 0 ] || { echo "synth $SYNTH_BUILD: a unit failed or timed out, see $dir/unit_*.log"; exit 1; }

rm -f "$dir/summary.txt"
for unit in $(cat "$dir/units.txt"); do
  SYNTH_UNIT=$unit timeout 1h sta -no_init -exit syn/synth/sta_unit.tcl > "$dir/sta_$unit.log" 2>&1
  grep "^synth" "$dir/sta_$unit.log" | tee -a "$dir/summary.txt"
done
timeout 2h sta -no_init -exit syn/synth/sta_top.tcl > "$dir/sta_top.log" 2>&1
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
