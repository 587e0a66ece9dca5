#!/usr/bin/env bash
# Draw mutant lines once; a later draw appends rows and never replaces them
#
#   MUTANT_TABLE=FILE MUTANT_FILES="a.sv b.sv" SEED=word draw.sh   another block's table and units
set -euo pipefail
top=$(git rev-parse --show-toplevel)
cd "$top"
count=${COUNT:-30}
seed=${SEED:-olivet-dba}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
units=${MUTANT_FILES:-$(ls rtl/olv_*.sv | grep -v -e olv_pkg.sv -e olv_dba.sv)}
mkdir -p build/mutants "$(dirname "$table")"
python3 dv/mutants/candidates.py $units > build/mutants/candidates.tsv
if [ -f "$table" ]; then
  grep -v '^#' "$table" | cut -f2,3 > build/mutants/taken.tsv || true
else
  printf '# Deliberate test bugs: each row is one planted fault, applied only to a copy of the RTL.\n' > "$table"
  printf '# id\tfile\tline\tkind\told\tnew\ttest\n' >> "$table"
  : > build/mutants/taken.tsv
fi
last_id() { { grep -v '^#' "$table" || true; } | cut -f1 | sed 's/^M//' | sort -n | tail -1; }
top_id=$(last_id)
next=$(( 10#${top_id:-0} + 1 ))
for kind in control data; do
  awk -F'\t' -v kind="$kind" '$3 == kind' build/mutants/candidates.tsv \
    | grep -v -F -f <(awk -F'\t' '{print $1"\t"$2"\t"}' build/mutants/taken.tsv) \
    | shuf -n $((count / 2)) --random-source=<(yes "$seed") \
    | while IFS=$'\t' read -r file line kind old new; do
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t-\n' "$next" "$file" "$line" "$kind" "$old" "$new" >> "$table"
        next=$((next + 1))
      done
  top_id=$(last_id)
  next=$(( 10#${top_id:-0} + 1 ))
done
echo "table: $table ($(grep -vc '^#' "$table") rows)"
