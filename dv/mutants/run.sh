#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the repository and run its test there
#
#   run.sh [ID ...]        all rows, or the rows named
#   run.sh --check [ID ...] only check that the rows apply to the working tree, and run nothing
#   UNITS="olv_cfg olv_pk" only rows whose file belongs to these units
#   MUTANT_TABLE=FILE      another block's table; its waivers and proofs sit beside it
#
# A fault is killed when its test fails in the copy: a check, an assertion or the testbench's
# cycle watchdog. A copy that does not build or a wall-clock time-out is reported as such and is
# never a kill.
#
# Every row must apply at exactly its recorded line, which must still hold the old text, and must
# name a test or have a proof. A row that does not is an error of the table: it is never run and
# the run fails, naming the row, until the table is followed (follow.py) or the row redrawn.
#
# A row with a job in equivalent/ (ID.eqy or ID.sby) is not simulated. The job compares the
# original sources (gold/) with the faulty copy (gate/), and the row counts as equivalent only
# when the proof passes; a failed, undecided or timed-out proof leaves it survived.
set -uo pipefail
top=$(git rev-parse --show-toplevel)
cd "$top"
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
work=${MUTANT_BUILD:-build/mutants}
waivers=$(dirname "$table")/waivers.tsv
proofs=$(dirname "$table")/equivalent
proof_limit=${PROOF_TIMEOUT:-3600}
mkdir -p "$work"

check_only=0
if [ "${1:-}" = --check ]; then
  check_only=1
  shift
fi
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

# Every row applies at its own line, and has a test or a proof
table_errors=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test <<< "$row"
  problem=
  if ! problem=$(python3 dv/mutants/apply.py --check "$file" "$line" "$old" "$new"); then
    :
  elif [ "$test" = - ] && ! ls "$proofs/$id".eqy "$proofs/$id".sby > /dev/null 2>&1; then
    problem="no test and no proof"
  else
    continue
  fi
  echo "table error: $table row $id: $problem"
  table_errors=$((table_errors + 1))
done
if [ $table_errors -gt 0 ]; then
  echo "mutants: $table_errors of ${#rows[@]} rows are errors of the table; follow the table" \
    "with dv/mutants/follow.py or redraw those rows"
  exit 1
fi
if [ $check_only -eq 1 ]; then
  echo "table: all ${#rows[@]} rows of $table apply at their recorded lines"
  [ ${#rows[@]} -gt 0 ]
  exit
fi

prove_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 job=$6 copy=$7 log=$8
  mkdir -p "$copy/gold"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy/gold"
  cp -a "$copy/gold" "$copy/gate"
  if ! python3 dv/mutants/apply.py "$copy/gate/$file" "$line" "$old" "$new" > "$log" 2>&1; then
    echo "TABLE-ERROR" > "$work/$id.result"
    return
  fi
  # The shared miter top serves every block; a block's own harnesses sit beside its table
  cp dv/mutants/equivalent/miter_top.v "$job" "$copy/"
  cp "$proofs"/*.v "$proofs"/*.sv "$copy/" 2> /dev/null
  local passed=0
  case $job in
    *.eqy)
      (cd "$copy" && timeout "$proof_limit" eqy -f -j 1 -d proof "$id.eqy" > "../$id.run" 2>&1) &&
        [ -f "$copy/proof/PASS" ] && passed=1
      ;;
    *.sby)
      # Every task of the job must pass
      if (cd "$copy" && timeout "$proof_limit" sby -f --prefix proof "$id.sby" > "../$id.run" 2>&1); then
        local status tasks=0 failed=0
        for status in "$copy"/proof/status "$copy"/proof_*/status; do
          [ -f "$status" ] || continue
          tasks=$((tasks + 1))
          grep -q '^PASS' "$status" || failed=1
        done
        [ $tasks -gt 0 ] && [ $failed -eq 0 ] && passed=1
      fi
      ;;
  esac
  if [ $passed -eq 1 ]; then
    echo "EQUIVALENT" > "$work/$id.result"
  else
    echo "SURVIVED" > "$work/$id.result"
  fi
}

run_row() {
  local id file line old new test copy log job
  IFS=$'\t' read -r id file line old new test <<< "$1"
  copy=$work/$id
  log=$work/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"
  job=$(ls "$proofs/$id".eqy "$proofs/$id".sby 2> /dev/null | head -1)
  if [ -n "$job" ]; then
    prove_row "$id" "$file" "$line" "$old" "$new" "$job" "$copy" "$log"
    return
  fi
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" > "$log" 2>&1; then
    echo "TABLE-ERROR" > "$work/$id.result"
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
equivalent=0
waived=0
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
    EQUIVALENT) equivalent=$((equivalent + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    WAIVED) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $equivalent equivalent, $waived waived, $survived survived," \
  "$other not run or not applied"
[ ${#rows[@]} -gt 0 ] && [ $survived -eq 0 ] && [ $other -eq 0 ]
