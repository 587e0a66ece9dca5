#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the repository and run its test there
#
#   run.sh [ID ...]        all rows, or the rows named
#   UNITS="olv_cfg olv_pk" only rows whose file belongs to these units
#
# A fault is killed when its test fails in the copy: a check, an assertion or the testbench's
# cycle watchdog. A copy that does not build, a wall-clock time-out or a line that is gone from
# the file is reported as such and is never a kill.
set -uo pipefail
top=$(git rev-parse --show-toplevel)
cd "$top"
table=dv/mutants/table.tsv
work=${MUTANT_BUILD:-build/mutants}
waivers=dv/mutants/waivers.tsv
mkdir -p "$work"

wanted=" $* "
units=" ${UNITS:-} "
rows=()
while IFS=$'\t' read -r id file line kind old new test; do
  [[ $id == \#* || -z $id ]] && continue
  if [ $# -gt 0 ] && [[ $wanted != *" $id "* ]]; then continue; fi
  if [ -n "${UNITS:-}" ]; then
    unit=$(basename "$file" .sv)
    match=0
    for name in ${UNITS}; do [[ $unit == "$name" || $unit == "${name}_"* ]] && match=1; done
    [ $match -eq 1 ] || continue
  fi
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done < "$table"

run_row() {
  local id file line old new test copy log
  IFS=$'\t' read -r id file line old new test <<< "$1"
  copy=$work/$id
  log=$work/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" > "$log" 2>&1; then
    echo "GONE" > "$work/$id.result"
    return
  fi
  read -r kind name seed plusargs <<< "$test"
  (cd "$copy" && make test BUILD=build VARIANT="$kind" TEST="$name" SEED="$seed" \
    ARGS="$plusargs" > "../$id.run" 2>&1)
  local rc=$?
  local tlog
  tlog=$(ls "$copy"/build/test/*.log 2> /dev/null | head -1)
  if [ $rc -eq 0 ]; then
    echo "SURVIVED" > "$work/$id.result"
  elif [ -z "$tlog" ] || grep -q "exit 124" "$work/$id.run"; then
    echo "NO-RUN" > "$work/$id.result"
  elif grep -qE '^[^ :]+:[0-9]+:([0-9]+:)? error:' "$tlog"; then
    echo "NO-BUILD" > "$work/$id.result"
  else
    echo "KILLED" > "$work/$id.result"
  fi
}

jobs=${JOBS:-$(nproc)}
for row in "${rows[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_row "$row" &
done
wait

killed=0
survived=0
other=0
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  result=$(cat "$work/$id.result" 2> /dev/null || echo NO-RUN)
  if [ "$result" = SURVIVED ] && [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    result=WAIVED
  fi
  printf '%-4s %s\n' "$id" "$result"
  case $result in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    WAIVED) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $other not run"
[ ${#rows[@]} -gt 0 ] && [ $survived -eq 0 ] && [ $other -eq 0 ]
