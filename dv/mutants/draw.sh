#!/usr/bin/env bash
# Draw mutant lines once; a later draw appends rows and never replaces them
#
#   MUTANT_TABLE=FILE MUTANT_FILES="a.sv b.sv" SEED=word draw.sh   another block's table and units
#   CONTROL=n DATA=n draw.sh                                       rows of each kind, COUNT/2 each
set -euo pipefail
top=$(git rev-parse --show-toplevel)
cd "$top"
count=${COUNT:-30}
seed=${SEED:-olivet-dba}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
units=${MUTANT_FILES:-$(ls rtl/olv_*.sv | grep -v -e olv_pkg.sv -e olv_dba.sv)}
declare -A wanted=([control]=${CONTROL:-$((count / 2))} [data]=${DATA:-$((count / 2))})
mkdir -p build/mutants "$(dirname "$table")"
python3 dv/mutants/candidates.py $units > build/mutants/candidates.tsv
if [ -f "$table" ]; then
  grep -v '^#' "$table" | cut -f2,3 > build/mutants/taken.tsv || true
else
  {
    printf '# Deliberate test bugs: each row is one planted fault, applied only to a copy of the RTL.\n'
    printf '# A row applies only at exactly its line and only while that line holds the old text. After an\n'
    printf '# edit, dv/mutants/follow.py moves the rows to their new lines and drops those whose line changed.\n'
    printf '# Ids are never reused, and a new row takes the number after the highest one used.\n'
    printf '# highest id used: M00\n'
    printf '# id\tfile\tline\tkind\told\tnew\ttest\n'
  } > "$table"
  : > build/mutants/taken.tsv
fi

# Highest id ever used: the recorded one, or a higher row
last_id() {
  {
    sed -n 's/^# highest id used: M\([0-9]*\)$/\1/p' "$table"
    { grep -v '^#' "$table" || true; } | cut -f1 | sed 's/^M//'
  } | sort -n | tail -1
}

# Test of a new row: that of a row on the same file, else the first whose testbench compiles the
# file, else none yet ("-"), which the runner reports until one is chosen
test_of() {
  local file=$1 test list
  test=$({ grep -v '^#' "$table" || true; } | awk -F'\t' -v file="$file" '$2 == file { print $7; exit }')
  if [ -z "$test" ]; then
    while IFS= read -r candidate; do
      list=${candidate%% *}
      case $list in
        unit:*) list=${list#unit:} ;;
        *) list=dv/tb/tb_$list.f ;;
      esac
      if [ -f "$list" ] && awk -f scripts/flist.awk "$list" 2> /dev/null | grep -qxF "$file"; then
        test=$candidate
        break
      fi
    done < <({ grep -v '^#' "$table" || true; } | cut -f7 | awk '!seen[$0]++')
  fi
  echo "${test:--}"
}

# A table from before the id record gets one, above the column names
if ! grep -q '^# highest id used: M' "$table"; then
  recorded=$({ grep -v '^#' "$table" || true; } | cut -f1 | sed 's/^M//' | sort -n | tail -1)
  awk -v line="# highest id used: M$(printf '%02d' $((10#${recorded:-0})))" '
    !done && /^# id\t/ { print line; done = 1 } { print } END { if (!done) print line }' \
    "$table" > build/mutants/table.tsv.new
  mv build/mutants/table.tsv.new "$table"
fi

top_id=$(last_id)
next=$((10#${top_id:-0} + 1))
for kind in control data; do
  [ "${wanted[$kind]}" -gt 0 ] || continue
  awk -F'\t' -v kind="$kind" '$3 == kind' build/mutants/candidates.tsv \
    | grep -v -F -f <(awk -F'\t' '{print $1"\t"$2"\t"}' build/mutants/taken.tsv) \
    | shuf -n "${wanted[$kind]}" --random-source=<(yes "$seed") \
    > build/mutants/drawn.tsv || true
  while IFS=$'\t' read -r file line kind old new; do
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$kind" "$old" "$new" \
      "$(test_of "$file")" >> "$table"
    echo "drawn M$(printf '%02d' "$next") $file:$line $old"
    next=$((next + 1))
  done < build/mutants/drawn.tsv
done
sed -i "s/^# highest id used: M[0-9]*$/# highest id used: M$(printf '%02d' $((next - 1)))/" "$table"
echo "table: $table ($(grep -vc '^#' "$table") rows)"
