#!/usr/bin/env bash
# Yosys elaboration check of one build: no latch, loop, undriven or multiply driven net
set -euo pipefail
build=${1:-rd}
case "$build" in
  rd) param=0 ;;
  cs) param=1 ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac
out=${BUILD_DIR:-build}/elab-$build
mkdir -p "$out"
yosys -l "$out/yosys.log" -q -p "
  read_slang -f rtl/$build.f --top lip_top -G BUILD=$param;
  hierarchy -check -top lip_top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert
"
echo "elab $build: 1 passed, 0 failed"
