#!/usr/bin/env bash
# Runs every SymbiYosys job under dv/formal/, or under another block's proof folder, one line of
# result per job
#
#   run.sh [--build DIR] [--jobs N] [--root DIR]

set -u

build=build/formal
jobs=$(nproc)
root=$(cd "$(dirname "$0")" && pwd)

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd) || exit 2; shift 2 ;;
    *) echo "formal: unknown option $1" >&2; exit 2 ;;
  esac
done

command -v sby > /dev/null || { echo "formal: required tool 'sby' is not installed" >&2; exit 1; }

# Every job gets its own time limit, so one slow proof cannot hold up the others
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -rf "$build/results"
mkdir -p "$build/results"

mapfile -t files < <(cd "$root" && find . -name '*.sby' | sed 's|^\./||' | sort)
if [ ${#files[@]} -eq 0 ]; then
  echo "formal: no .sby file under $root" >&2
  exit 1
fi

# Jobs: one per task, or the file itself when it has no tasks
jobs_list=()
for file in "${files[@]}"; do
  if ! tasks=$(cd "$root/$(dirname "$file")" && sby --dumptasks "$(basename "$file")" 2>&1); then
    jobs_list+=("$file !")
    continue
  fi
  if [ -z "$tasks" ]; then
    jobs_list+=("$file -")
  else
    for task in $tasks; do jobs_list+=("$file $task"); done
  fi
done

run_job() {
  local index=$1 file=$2 task=$3
  local name=${file%.sby} dir=$root/$(dirname "$file") workdir status mode depth detail seconds
  local prefix=$build/$name log=
  mkdir -p "$(dirname "$prefix")"
  if [ "$task" = "!" ]; then
    status=ERROR
    detail="tasks could not be read"
    task=-
  else
    # Each job gets its own work folder and status database: tasks that share a prefix also
    # share one database, and concurrent tasks can then fail on its lock
    if [ "$task" = - ]; then
      workdir=$prefix
      log=$prefix.log
      (cd "$dir" && timeout "$limit" sby -f -d "$workdir" "$(basename "$file")") > "$log" 2>&1
    else
      workdir=${prefix}_$task
      log=${prefix}_$task.log
      (cd "$dir" && timeout "$limit" sby -f -d "$workdir" "$(basename "$file")" "$task") \
        > "$log" 2>&1
    fi
    local rc=$?
    if [ $rc -eq 124 ]; then
      status=TIMEOUT
      detail="no answer within $limit s"
    elif [ ! -f "$workdir/status" ]; then
      status=ERROR
      detail="no status, sby exit $rc"
    else
      read -r status _ seconds < "$workdir/status"
      mode=$(awk '$1 == "mode" { print $2; exit }' "$workdir/config.sby")
      depth=$(awk '$1 == "depth" { print $2; exit }' "$workdir/config.sby")
      case "$mode" in
        bmc) detail="bounded, depth ${depth:-20}" ;;
        cover) detail="cover, depth ${depth:-20}" ;;
        prove) detail="unbounded proof" ;;
        *) detail="mode ${mode:-unknown}" ;;
      esac
      detail="$detail, $seconds s"
      [ "$status" = PASS ] && [ $rc -ne 0 ] && { status=ERROR; detail="$detail, sby exit $rc"; }
    fi
  fi
  echo "$status" > "$build/results/$index"
  printf '%-8s %-24s %-12s %s\n' "$status" "$file" "$task" "$detail"
  if [ "$status" != PASS ] && [ -n "$log" ] && [ -f "$log" ]; then
    tail -n 20 "$log" | sed 's/^/    /'
  fi
}

index=0
for job in "${jobs_list[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  read -r file task <<< "$job"
  run_job "$index" "$file" "$task" &
  index=$((index + 1))
done
wait

passed=0
failed=0
for ((i = 0; i < index; i++)); do
  if [ "$(cat "$build/results/$i" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
