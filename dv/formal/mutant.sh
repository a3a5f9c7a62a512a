#!/bin/bash
# Runs one proof against a copy of the RTL with one line changed
# usage: dv/formal/mutant.sh FOLDER SBY TASK RTL_FILE OLD_TEXT NEW_TEXT
set -euo pipefail

folder=$1
sby_file=$2
task=$3
target=$4
old_text=$5
new_text=$6

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
mkdir -p "$work/dv"
cp -r rtl "$work/"
cp -r dv/formal "$work/dv/"

# The old text must sit on exactly one line, so the fault is one line
count=$(grep -cF -- "$old_text" "$work/$target" || true)
if [ "$count" -ne 1 ]; then
  echo "ERROR $target holds the old text on $count lines"
  exit 1
fi
OLD="$old_text" NEW="$new_text" python3 -c '
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
' "$work/$target"

cd "$work/dv/formal/$folder"
sby -f -d "$work/run" "$sby_file" "$task" > "$work/sby.log" 2>&1 || true
status=$(cut -d' ' -f1 "$work/run/status" 2>/dev/null || echo ERROR)
grep -E "failed assertion|Assert failed" "$work/sby.log" | head -3 || true
echo "$status $folder/$sby_file $task with $target changed"
