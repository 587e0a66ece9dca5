#!/usr/bin/env bash
# Regression runner: poppy by default, Verilator with --sim verilator
#
#   run_tests.sh [--build DIR] [--jobs N] [--sim poppy|verilator] [--stubs DIR] --list FILE
#   run_tests.sh [...] --one KIND TEST SEED [PLUSARGS]
#
# A list line is "<kind> <test> <seed> [plusargs]", kind sr, co, sr_small, co_small, usrx or
# unit:<file list>, optionally behind "known:". The plusarg +random_init starts the design from
# random register and memory contents. A test passes when the simulator exits 0 and its log holds a line "PASS".

set -u

build=build/test
jobs=$(nproc)
sim=poppy
stubs=
list=
one=()

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --sim) sim=$2; shift 2 ;;
    --stubs) stubs=$2; shift 2 ;;
    --list) list=$2; shift 2 ;;
    --one)
      one=("${2:-}" "${3:-}" "${4:-}" "${5:-}")
      shift $(($# < 5 ? $# : 5))
      ;;
    *) echo "run_tests: unknown option $1" >&2; exit 2 ;;
  esac
done

case "$sim" in
  poppy | verilator) ;;
  *) echo "run_tests: unknown simulator $sim" >&2; exit 2 ;;
esac

timeout_s=${TEST_TIMEOUT:-1800}
mkdir -p "$build"
results=$build/results
rm -rf "$results"
mkdir -p "$results"

# Test entries, one a line
entries=()
if [ ${#one[@]} -gt 0 ]; then
  if [ -z "${one[0]}" ] || [ -z "${one[1]}" ]; then
    echo "run_tests: one test needs VARIANT and TEST" >&2
    exit 2
  fi
  entries+=("${one[0]} ${one[1]} ${one[2]:-1} ${one[3]}")
else
  if [ ! -f "$list" ]; then
    echo "run_tests: no list $list" >&2
    exit 1
  fi
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=$(echo "$line" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
    [ -n "$line" ] && entries+=("$line")
  done < "$list"
fi

run_one() {
  local index=$1 entry=$2
  local known=0 kind test seed plusargs flist top label id log status note= design=olv_dba
  if [[ $entry == known:* ]]; then
    known=1
    entry=${entry#known:}
  fi
  read -r kind test seed plusargs <<< "$entry"
  seed=${seed:-1}

  case "$kind" in
    sr | co | sr_small | co_small)
      flist=dv/tb/tb_$kind.f
      top=tb
      label=$kind
      plusargs="+TEST=$test $plusargs"
      ;;
    usrx)
      flist=dv/usrx/tb/tb.f
      top=tb
      label=usrx
      design=olv_usrx
      plusargs="+TEST=$test $plusargs"
      ;;
    unit:*)
      flist=${kind#unit:}
      top=tb
      # The whole list path names the log, so that two lists in one folder, or two folders of
      # the same name, never share one
      label=unit_$(echo "${flist%.f}" | tr '/' '_')
      ;;
    *)
      flist=
      ;;
  esac

  id=${label:-bad}_${test:-none}_s${seed}
  log=$build/$id.log
  : > "$log"

  if [ -z "$flist" ] || [ -z "$test" ]; then
    status=FAIL
    note="malformed line"
  elif [ ! -f "$flist" ]; then
    status=FAIL
    note="missing $flist"
  elif ! awk -v stubs="$stubs" -f scripts/flist.awk "$flist" > "$build/$id.f" 2>> "$log"; then
    status=FAIL
    note="bad file list"
  else
    # +random_init starts the design from random register and memory contents
    local init_poppy= init_verilator=
    if [[ " $plusargs " == *" +random_init "* ]]; then
      plusargs=$(echo " $plusargs " | sed 's/ +random_init / /')
      init_poppy="--two-state=random:$seed --two-state-module $design"
      init_verilator="+verilator+rand+reset+2"
    fi
    if [ "$sim" = poppy ]; then
      # A planted fault can fail an assertion every cycle up to the watchdog, which wrote logs of
      # several gigabytes, so the run ends at the 100th error. The testbench's own checks stop
      # well before that.
      # shellcheck disable=SC2086
      timeout "$timeout_s" poppy sim -f "$build/$id.f" --top "$top" --seed "$seed" \
        --stop-after-errors 100 $init_poppy $plusargs >> "$log" 2>&1
    else
      local obj=$build/$id.obj
      rm -rf "$obj"
      # shellcheck disable=SC2086
      verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module "$top" \
        -Mdir "$obj" -o sim -f "$build/$id.f" >> "$log" 2>&1 \
        && timeout "$timeout_s" "$obj/sim" +verilator+seed+"$seed" $init_verilator $plusargs \
          >> "$log" 2>&1
    fi
    local rc=$?
    if [ $rc -ne 0 ]; then
      status=FAIL
      note="exit $rc"
    elif ! grep -qx 'PASS' "$log"; then
      status=FAIL
      note="no PASS line"
    else
      status=PASS
    fi
  fi

  # A missing file fails the run even on a known-issue line
  if [ $known -eq 1 ] && [ "${note#missing}" = "$note" ]; then
    status=KNOWN-$status
  fi
  echo "$status" > "$results/$index"
  printf '%-10s %s %s seed %s  %s%s\n' "$status" "$kind" "$test" "$seed" "$log" \
    "${note:+  ($note)}"
}

if [ ${#entries[@]} -eq 0 ]; then
  echo "run_tests: no tests to run" >&2
  echo "0 passed, 0 failed"
  exit 1
fi

index=0
for entry in "${entries[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$index" "$entry" &
  index=$((index + 1))
done
wait

passed=0
failed=0
known_pass=0
known_fail=0
for ((i = 0; i < index; i++)); do
  case "$(cat "$results/$i" 2>/dev/null)" in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-PASS) known_pass=$((known_pass + 1)) ;;
    KNOWN-FAIL) known_fail=$((known_fail + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if [ $((known_pass + known_fail)) -gt 0 ]; then
  echo "known issues: $known_fail still failing, $known_pass now passing"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_pass + known_fail)) -gt 0 ]
