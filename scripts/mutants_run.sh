#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : apply each mutant of a unit to a copy and run its test
# =============================================================================
# usage: mutants_run.sh UNIT BUILD_DIR [ID]
# With ID, only that row runs, whatever UNIT says.
# A mutant is killed when its test fails, including by the testbench's cycle
# watchdog. A build error or a missing line is reported and is no kill.
set -uo pipefail

unit=$1
build=$2
only_id=${3:-}
table=dv/mutants/table.tsv
root=$(pwd)
mkdir -p "$build"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id row_unit file line class old new test; do
  if [ -n "$only_id" ]; then
    [ "$id" = "$only_id" ] || continue
  else
    [ "$row_unit" = "$unit" ] || continue
  fi
  copy="$build/mutant-$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"

  # apply on the recorded line, else on the one line that still holds the text
  target=$(awk -v n="$line" -v old="$old" 'NR == n && index($0, old) { print NR }' "$copy/$file")
  if [ -z "$target" ]; then
    matches=$(grep -nF -- "$old" "$copy/$file" | cut -d: -f1)
    [ "$(echo "$matches" | grep -c .)" -eq 1 ] && target=$matches
  fi
  if [ -z "$target" ]; then
    echo "MUTANT $id line gone"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$copy/$file" "$target" "$old" "$new" << 'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
stripped = text[line - 1].lstrip()
indent = text[line - 1][:len(text[line - 1]) - len(stripped)]
assert stripped == old, (stripped, old)
text[line - 1] = indent + new
open(path, 'w').write('\n'.join(text))
PY

  # stdin is the table being read, so the run must not inherit it
  if make -C "$copy" BUILD="$copy/build" "$test" > "$copy/run.log" 2>&1 < /dev/null; then
    echo "MUTANT $id SURVIVED $test"
    survived=$((survived + 1))
  elif grep -qx "BUILD FAILED" "$copy/run.log"; then
    echo "MUTANT $id does not build"
    broken=$((broken + 1))
  else
    echo "MUTANT $id killed by $test"
    killed=$((killed + 1))
  fi

  # keep the logs, drop the objects and precompiled headers
  find "$copy/build" \( -name '*.o' -o -name '*.gch' -o -name '*.a' \) -delete 2> /dev/null
done < <(grep -v '^#' "$table")

echo "unit $unit${only_id:+ row $only_id}: $killed killed, $survived survived, $broken not built"
[ "$killed" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
