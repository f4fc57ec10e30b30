#!/usr/bin/env bash
# Draw mutant lines and write the table
set -euo pipefail

table=$(pwd)/dv/mutants/table.rst
helper=$(pwd)/dv/mutants/mutate.py
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Draw from the committed tree, which is what run.sh mutates
git archive HEAD | tar -x -C "$work" --one-top-level=tree
cd "$work/tree"

# Units' own RTL, without the package, the constant table or the common wrappers
unit_files() {
  local unit
  for unit in "$@"; do
    ls rtl/"$unit"/*.sv 2>/dev/null | grep -v '_pkg\.sv$' || true
  done
}

if [ $# -eq 0 ]; then
  if [ -f "$table" ]; then
    echo "draw: $table exists, and a later draw only adds rows (draw.sh UNIT COUNT)" >&2
    exit 1
  fi
  units=()
  for dir in rtl/*/; do
    unit=$(basename "$dir")
    [ "$unit" = common ] && continue
    if [ -z "$(unit_files "$unit")" ]; then
      echo "draw: rtl/$unit has no RTL yet, so its rows wait for a later draw"
      continue
    fi
    units+=("$unit")
  done
  count=30
  next=1
else
  # A later draw adds COUNT rows from one unit, or from every unit with "all"
  [ $# -eq 2 ] || { echo "usage: $0 [UNIT|all COUNT]" >&2; exit 2; }
  [ -f "$table" ] || { echo "draw: no table to add to" >&2; exit 1; }
  if [ "$1" = all ]; then
    units=()
    for dir in rtl/*/; do
      unit=$(basename "$dir")
      [ "$unit" != common ] && [ -n "$(unit_files "$unit")" ] && units+=("$unit")
    done
  else
    units=("$1")
  fi
  count=$2
  next=$(($(sed -n 's/^   \* - \([0-9][0-9]*\)$/\1/p' "$table" | sort -n | tail -n 1) + 1))
fi
echo "draw: $count rows from ${units[*]}"

# List candidate lines with their class and operators
mapfile -t files < <(unit_files "${units[@]}")
[ ${#files[@]} -gt 0 ] || { echo "draw: no RTL files for ${units[*]}" >&2; exit 1; }
python3 "$helper" candidates "${files[@]}" >"$work/candidates"

# Draw so that the whole table stays half control and half datapath
rows_before=0
control_before=0
if [ -f "$table" ]; then
  rows_before=$(grep -c '^   \* - [0-9]' "$table" || true)
  control_before=$(grep -c '^     - control$' "$table" || true)
fi
control=$(((rows_before + count) / 2 - control_before))
[ "$control" -lt 0 ] && control=0
[ "$control" -gt "$count" ] && control=$count
datapath=$((count - control))
: >"$work/drawn"
for kind in control datapath; do
  wanted=$control
  [ "$kind" = datapath ] && wanted=$datapath
  [ "$wanted" -eq 0 ] && continue
  grep -P "\t$kind\t" "$work/candidates" >"$work/$kind"
  shuf -n "$wanted" "$work/$kind" >>"$work/drawn"
done
drawn=$(wc -l <"$work/drawn")
[ "$drawn" -eq "$count" ] || { echo "draw: only $drawn candidate lines for $count rows" >&2; exit 1; }

# Pick each line's fault and the test that should catch it
rows=$work/rows
: >"$rows"
number=$next
while IFS=$'\t' read -r file line kind operators; do
  operator=$(tr ',' '\n' <<<"$operators" | shuf -n 1)
  mapfile -t texts < <(python3 "$helper" mutate "$file" "$line" "$operator")
  test_name=$(python3 "$helper" test "$file")
  unit=$(cut -d/ -f2 <<<"$file")
  {
    echo "   * - $number"
    echo "     - $unit"
    echo "     - ${file#rtl/}"
    echo "     - $line"
    echo "     - $kind"
    echo "     - $operator"
    echo "     - \`\`${texts[0]}\`\`"
    echo "     - \`\`${texts[1]}\`\`"
    echo "     - $test_name"
  } >>"$rows"
  echo "row $number: $file:$line $kind $operator, test $test_name"
  number=$((number + 1))
done <"$work/drawn"

# Write the table, or append to it
if [ "$next" -eq 1 ]; then
  cat >"$table" <<'HEADER'
Mutant table
============

Every row is a deliberate test bug. ``dv/mutants/run.sh`` applies one row at
a time to a copy of the tree under ``build/`` and never to the product RTL.
The lines were drawn with ``shuf`` by ``dv/mutants/draw.sh``, which also wrote
this table. A row leaves the table only when its mutant does not build or its
line is gone, and later draws only add rows.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - File
     - Line
     - Class
     - Operator
     - Old text
     - New text
     - Test
HEADER
fi
cat "$rows" >>"$table"
echo "draw: wrote $count rows to $table"
