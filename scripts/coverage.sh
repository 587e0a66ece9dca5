#!/usr/bin/env bash
# Coverage regression under Verilator: line and branch coverage of rtl/, less the exclusions
#
#   coverage.sh [--build DIR] [--jobs N] [--list FILE] [--exclusions FILE] [--target PERCENT]
#               [--sources FILE] [--opt LEVEL] [--cover-all] [--plan FILE]
#
# --sources measures the rtl/ files of a file list (macro models left out) instead of rtl/*.sv.
# --opt compiles the testbenches' per-cycle code at that C++ optimization level. --cover-all fails
# the run when a cover point or covergroup bin of the testbenches was never hit, or when there are
# none. --plan fails it when a coverpoint that the test plan names (``cg_name.point``) has no bins
# in the data.

set -u

build=build/coverage
jobs=$(nproc)
list=dv/regress.list
exclusions=dv/coverage/exclusions
target=90
sources=
opt=
cover_all=0
plan=

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --list) list=$2; shift 2 ;;
    --exclusions) exclusions=$2; shift 2 ;;
    --target) target=$2; shift 2 ;;
    --sources) sources=$2; shift 2 ;;
    --opt) opt=$2; shift 2 ;;
    --cover-all) cover_all=1; shift ;;
    --plan) plan=$2; shift 2 ;;
    *) echo "coverage: unknown option $1" >&2; exit 2 ;;
  esac
done

for tool in verilator verilator_coverage awk timeout; do
  if ! command -v $tool > /dev/null; then
    echo "coverage: required tool '$tool' is not installed" >&2
    exit 1
  fi
done
for file in "$list" "$exclusions" ${sources:+"$sources"} ${plan:+"$plan"}; do
  [ -f "$file" ] || { echo "coverage: no file $file" >&2; exit 1; }
done

timeout_s=${TEST_TIMEOUT:-600}
mkdir -p "$build"
rm -rf "$build/data" "$build/logs" "$build/results" "$build/steps.txt"
mkdir -p "$build/data" "$build/logs" "$build/results"
problems=0

# Test entries
entries=()
while IFS= read -r line || [ -n "$line" ]; do
  line=${line%%#*}
  line=$(echo "$line" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  [ -n "$line" ] && entries+=("$line")
done < "$list"
if [ ${#entries[@]} -eq 0 ]; then
  echo "coverage: no tests in $list" >&2
  exit 1
fi

flist_of() {
  case "$1" in
    sr | co | sr_small | co_small) echo "dv/tb/tb_$1.f" ;;
    usrx) echo "dv/usrx/tb/tb.f" ;;
    unit:*) echo "${1#unit:}" ;;
  esac
}

label_of() {
  case "$1" in
    unit:*)
      local flist=${1#unit:}
      echo "unit_$(basename "$(dirname "$flist")")_$(basename "$flist" .f)"
      ;;
    *) echo "$1" ;;
  esac
}

kind_of() {
  local kind
  read -r kind _ <<< "${1#known:}"
  echo "$kind"
}

# Order of work: the full-size testbenches hold the longest tests, then the largest sources
rank_of() {
  local flist
  case "$1" in
    sr | co | usrx) echo 0 ;;
    *)
      flist=$(flist_of "$1")
      if [ -n "$flist" ] && [ -f "$flist" ]; then
        # shellcheck disable=SC2046
        echo $((1000000000 - $(awk -f scripts/flist.awk "$flist" 2> /dev/null \
          | grep -v '^[+-]' | xargs cat 2> /dev/null | wc -c)))
      else
        echo 1000000000
      fi
      ;;
  esac
}

kinds=$(for entry in "${entries[@]}"; do kind_of "$entry"; done | sort -u \
  | while read -r kind; do echo "$(rank_of "$kind") $kind"; done | sort -n -s -k1,1 \
  | awk '{print $2}')
declare -A rank
order=0
for kind in $kinds; do
  rank[$kind]=$order
  order=$((order + 1))
done

threads=$(( jobs > 4 ? 3 : 1 ))

step_time() {
  echo "$1 $2" >> "$build/steps.txt"
}

# Initial blocks hold the test sequences. One of them can make a C++ function of tens of
# thousands of lines that takes many minutes to optimize and then runs through once, so files
# made mostly of initial-block code are compiled without optimization.
initial_objects() {
  local file
  for file in "$1"/*.cpp; do
    case "$file" in *__Slow.cpp | *__main.cpp) continue ;; esac
    awk '
      /^[A-Za-z].*\(.*\) \{$/ { initial = ($0 ~ /eval_initial__/); inside = 1; next }
      /^}/ { inside = 0; next }
      inside { lines++; if (initial) initial_lines++ }
      END { exit !(lines > 0 && initial_lines >= 0.9 * lines) }
    ' "$file" && basename "$file" .cpp | sed 's/$/.o/'
  done
}

build_one() {
  local kind=$1 flist label begin objects status=FAIL
  begin=$SECONDS
  flist=$(flist_of "$kind")
  label=$(label_of "$kind")
  local log=$build/logs/build_$label.log obj=$build/$label.obj
  : > "$log"
  if [ -z "$flist" ] || [ ! -f "$flist" ]; then
    echo "missing file list for $kind" > "$log"
  elif ! awk -f scripts/flist.awk "$flist" > "$build/$label.f" 2> "$log"; then
    :
  elif verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      --coverage-line --coverage-user --top-module tb -Mdir "$obj" -o sim \
      -f "$build/$label.f" >> "$log" 2>&1; then
    objects=$(initial_objects "$obj" | tr '\n' ' ')
    : > "$obj/initial.mk"
    # Code that runs once (OPT_SLOW) keeps the simulator's default of no optimization
    if [ -n "$opt" ]; then
      printf 'OPT_FAST = %s\nOPT_GLOBAL = %s\n' "$opt" "$opt" >> "$obj/initial.mk"
    fi
    if [ -n "$objects" ]; then
      {
        echo "$objects: OPT_FAST = -O0"
        echo "$objects: VK_PCH_I_FAST ="
      } >> "$obj/initial.mk"
    fi
    echo "unoptimized: $objects" >> "$log"
    if make -C "$obj" -f Vtb.mk -f initial.mk -j "$threads" sim >> "$log" 2>&1; then
      status=PASS
    fi
  fi
  echo "$status" > "$build/results/build_$label"
  step_time $((SECONDS - begin)) "build $label"
  printf 'build %-28s %s  %4d s\n' "$label" "$status" $((SECONDS - begin))
}

# Tests, each writing its own data file
run_one() {
  local index=$1 entry=$2 known=0 kind test seed plusargs label id log status note= begin
  begin=$SECONDS
  if [[ $entry == known:* ]]; then
    known=1
    entry=${entry#known:}
  fi
  read -r kind test seed plusargs <<< "$entry"
  seed=${seed:-1}
  label=$(label_of "$kind")
  case "$kind" in
    unit:*) ;;
    *) plusargs="+TEST=$test $plusargs" ;;
  esac
  # A +random_init test starts from random register and memory contents drawn from its seed, as
  # in the regression; every other test starts from zeros
  local init=
  if [[ " $plusargs " == *" +random_init "* ]]; then
    plusargs=$(echo " $plusargs " | sed 's/ +random_init / /; s/^ *//; s/ *$//')
    init=+verilator+rand+reset+2
  fi
  id=${label}_${test}_s$seed
  log=$build/logs/$id.log
  if [ "$(cat "$build/results/build_$label" 2>/dev/null)" != PASS ]; then
    status=FAIL
    note="no build"
  else
    # shellcheck disable=SC2086
    timeout "$timeout_s" "$build/$label.obj/sim" +verilator+seed+"$seed" $init \
      +verilator+coverage+file+"$build/data/$id.dat" $plusargs > "$log" 2>&1
    local rc=$?
    if [ $rc -eq 124 ]; then
      status=FAIL
      note="timed out after $timeout_s s"
    elif [ $rc -ne 0 ]; then
      status=FAIL
      note="exit $rc"
    elif ! grep -qx 'PASS' "$log"; then
      status=FAIL
      note="no PASS line"
    elif [ ! -f "$build/data/$id.dat" ]; then
      status=FAIL
      note="no coverage data"
    else
      status=PASS
    fi
  fi
  # A known issue that cannot be built still fails the run
  [ $known -eq 1 ] && [ "$note" != "no build" ] && status=KNOWN-$status
  echo "$status" > "$build/results/test_$index"
  step_time $((SECONDS - begin)) "test $kind $test seed $seed"
  printf '%-10s %s %s seed %s%s  %d s\n' "$status" "$kind" "$test" "$seed" "${note:+  ($note)}" \
    $((SECONDS - begin))
}

# One queue: every build first, and each test as soon as its own build is done
queue=()
for kind in $kinds; do queue+=("build $kind"); done
count=${#entries[@]}
for ((index = 0; index < count; index++)); do
  queue+=("${rank[$(kind_of "${entries[$index]}")]} $index")
done
tests=$(for ((position = order; position < ${#queue[@]}; position++)); do
  echo "${queue[$position]}"
done | sort -n -s -k1,1 | awk '{print $2}')
queue=("${queue[@]:0:$order}")
for index in $tests; do queue+=("test $index"); done

start=$SECONDS
while [ ${#queue[@]} -gt 0 ]; do
  waiting=()
  for task in "${queue[@]}"; do
    read -r what item <<< "$task"
    if [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; then
      waiting+=("$task")
      continue
    fi
    if [ "$what" = build ]; then
      build_one "$item" &
    else
      label=$(label_of "$(kind_of "${entries[$item]}")")
      if [ -f "$build/results/build_$label" ]; then
        run_one "$item" "${entries[$item]}" &
      else
        waiting+=("$task")
      fi
    fi
  done
  queue=("${waiting[@]}")
  [ ${#queue[@]} -gt 0 ] && wait -n
done
wait
index=$count
echo "builds and tests done in $((SECONDS - start)) s"

passed=0
failed=0
known=0
for ((i = 0; i < index; i++)); do
  case "$(cat "$build/results/test_$i" 2>/dev/null)" in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-*) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
tally="$passed passed, $failed failed"
[ $known -gt 0 ] && tally="$tally, $known known issues run"
[ $failed -eq 0 ] || problems=1

# Summary of the merged data: lines and decision outcomes of rtl/, less the exclusions
read -r -d '' summary << 'END_AWK'
function fail(message) {
  print "error: " message
  failed = 1
}

function glob_regex(glob) {
  gsub(/\./, "[.]", glob)
  gsub(/\*/, "[^/]*", glob)
  gsub(/\?/, "[^/]", glob)
  return "^" glob "$"
}

# Lines of every `ifndef MACRO section up to its `else or `endif, or of the named functions
function mark(file, kind, names, rule,
               text, number, depth, inside, chosen, list, count, i, hits) {
  count = split(names, list, ",")
  for (i = 1; i <= count; i++) chosen[list[i]] = 1
  number = 0
  inside = 0
  hits = 0
  while ((getline text < file) > 0) {
    number++
    if (!inside) {
      if (kind == "ifndef" && match(text, /^[ \t]*`ifndef[ \t]+[A-Za-z0-9_]+/)) {
        inside = (substr(text, RSTART, RLENGTH) ~ ("[ \t]" names "$"))
        depth = 0
      } else if (kind == "function" && match(text, /^[ \t]*function[ \t].*[A-Za-z0-9_]+[ \t]*\(/)) {
        inside = 0
        for (i in chosen) if (text ~ ("[ \t]" i "[ \t]*\\(")) inside = 1
      }
      if (inside) {
        hits++
        excluded[file, number] = rule
      }
      continue
    }
    excluded[file, number] = rule
    if (kind == "function") {
      if (text ~ /^[ \t]*endfunction/) inside = 0
    } else if (text ~ /^[ \t]*`ifn?def[ \t]/) {
      depth++
    } else if (depth == 0 && text ~ /^[ \t]*`(else|elsif)/) {
      inside = 0
    } else if (text ~ /^[ \t]*`endif/) {
      if (depth == 0) inside = 0
      else depth--
    }
  }
  close(file)
  return hits
}

function percent(hit, total) {
  return total ? sprintf("%5.1f", 100 * hit / total) : "    -"
}

BEGIN {
  count = split(files, names, "\n")
  for (i = 1; i <= count; i++) wanted[names[i]] = 1
  outcome["if"] = outcome["else"] = outcome["elsif"] = outcome["case"] = 1
  outcome["cond_then"] = outcome["cond_else"] = 1

  rules = 0
  while ((getline text < exclusions) > 0) {
    sub(/^[ \t]+/, "", text)
    if (text == "" || text ~ /^#/) continue
    split(text, field, /[ \t]+/)
    reason = text
    sub(/^[^ \t]+[ \t]+[^ \t]+[ \t]*/, "", reason)
    if (reason == "") {
      fail("exclusion without a reason: " text)
      continue
    }
    rules++
    rule_text[rules] = field[1] " " field[2]
    rule_reason[rules] = reason
    pattern = glob_regex(field[1])
    matched = 0
    for (i = 1; i <= count; i++) {
      if (names[i] !~ pattern) continue
      if (field[2] ~ /^(ifndef|function):[A-Za-z0-9_,]+$/) {
        split(field[2], rule_part, ":")
        matched += mark(names[i], rule_part[1], rule_part[2], rules)
      } else if (field[2] ~ /^[0-9]+(-[0-9]+)?$/) {
        split(field[2], range, "-")
        last = range[2] == "" ? range[1] : range[2]
        for (line = range[1] + 0; line <= last + 0; line++) excluded[names[i], line] = rules
        matched++
      } else {
        fail("unknown exclusion rule: " text)
        matched = 1
      }
    }
    if (!matched) fail("exclusion matches nothing: " text)
  }
  close(exclusions)
}

NR == 1 && /^# SystemC::Coverage-3$/ { next }

/^C '.*' [0-9]+$/ {
  hits = $NF + 0
  point = substr($0, 4, length($0) - length($NF) - 5)
  delete key
  pairs = split(point, pair, "\001")
  for (i = 2; i <= pairs; i++) {
    split(pair[i], part, "\002")
    key[part[1]] = part[2]
  }
  file = key["f"]

  # Cover points and covergroup bins of the testbench as well, by group
  if (key["page"] ~ /^v_(user|covergroup)\//) {
    group = key["page"]
    sub(/^v_[a-z]+\//, "", group)
    id = group SUBSEP key["f"] SUBSEP key["l"] SUBSEP key["n"] SUBSEP key["h"] SUBSEP key["o"]
    if (!(id in user_count) || hits > user_count[id]) user_count[id] = hits
    user_name[id] = ("bin" in key) ? key["h"] : key["f"] ":" key["l"]
    if ("bin" in key) {
      point = key["h"]
      sub(/\.[^.]*$/, "", point)
      data_point[point] = 1
    }
    next
  }
  if (!(file in wanted)) next
  if (key["page"] !~ /^v_(line|branch)\//) next

  # Every line of the span counts, at the best count of the points over it
  span = ("S" in key) ? key["S"] : key["l"]
  ranges = split(span, range_list, ",")
  for (r = 1; r <= ranges; r++) {
    bounds = split(range_list[r], bound, "-")
    if (bounds == 1) bound[2] = bound[1]
    for (line = bound[1] + 0; line <= bound[2] + 0; line++) {
      id = file SUBSEP line
      if (!(id in line_count) || hits > line_count[id]) line_count[id] = hits
    }
  }

  if (key["o"] in outcome) {
    id = file SUBSEP key["l"] SUBSEP key["n"] SUBSEP key["o"]
    if (!(id in branch_count) || hits > branch_count[id]) branch_count[id] = hits
  }
  next
}

{ fail("unparsed line " NR ": " $0) }

END {
  for (id in line_count) {
    split(id, part, SUBSEP)
    if ((part[1], part[2]) in excluded) {
      rule_lines[excluded[part[1], part[2]]]++
      continue
    }
    lines[part[1]]++
    if (line_count[id] > 0) lines_hit[part[1]]++
  }
  for (id in branch_count) {
    split(id, part, SUBSEP)
    if ((part[1], part[2]) in excluded) {
      rule_branches[excluded[part[1], part[2]]]++
      continue
    }
    branches[part[1]]++
    if (branch_count[id] > 0) branches_hit[part[1]]++
  }
  for (id in user_count) {
    split(id, part, SUBSEP)
    groups[part[1]]++
    if (user_count[id] > 0) groups_hit[part[1]]++
    else missed[user_name[id]] = 1
  }

  format = "%-26s %7s %7s %6s %9s %7s %6s\n"
  printf format, "file", "lines", "hit", "%", "branches", "hit", "%"
  for (i = 1; i <= count; i++) {
    name = names[i]
    if (!lines[name] && !branches[name]) {
      printf format, name, "-", "-", "", "-", "-", ""
      empty++
      continue
    }
    printf format, name, lines[name] + 0, lines_hit[name] + 0, \
      percent(lines_hit[name], lines[name]), branches[name] + 0, branches_hit[name] + 0, \
      percent(branches_hit[name], branches[name])
    total_lines += lines[name]
    total_lines_hit += lines_hit[name]
    total_branches += branches[name]
    total_branches_hit += branches_hit[name]
  }
  printf format, "total", total_lines, total_lines_hit, percent(total_lines_hit, total_lines), \
    total_branches, total_branches_hit, percent(total_branches_hit, total_branches)

  print ""
  print "Branches are decision outcomes: if and else arms, else-if arms, case items and ?: arms."
  if (empty) {
    print "A file shown with - has no procedural code for the simulator to count: continuous"
    print "assignments, instances and package functions carry no line points."
  }
  print ""
  if (cover_all) print "functional coverage, every bin and cover point to be hit:"
  else print "functional coverage, not part of the target:"
  fflush()
  for (group in groups) {
    printf "  %-24s %4d of %4d hit\n", group, groups_hit[group], groups[group] | "sort"
    functional++
  }
  close("sort")
  if (!functional) print "  no cover points or covergroups"
  fflush()
  for (name in missed) {
    print "  missed " name | "sort"
    missed_count++
  }
  close("sort")
  print ""
  print "excluded:"
  for (rule = 1; rule <= rules; rule++) {
    printf "  %-40s %4d lines %4d branches  %s\n", rule_text[rule], rule_lines[rule], \
      rule_branches[rule], rule_reason[rule]
  }
  print ""

  if (total_lines == 0 || total_branches == 0) fail("no line or branch data for rtl/")
  if (cover_all && !functional) fail("no cover points or covergroup bins in the data")
  if (cover_all && missed_count) fail(missed_count " bins or cover points never hit")
  planned = split(plan_points, plan_list, "\n")
  for (i = 1; i <= planned; i++) {
    if (plan_list[i] != "" && !(plan_list[i] in data_point)) {
      fail("coverpoint of the test plan without bins in the data: " plan_list[i])
    }
  }
  line_percent = total_lines ? 100 * total_lines_hit / total_lines : 0
  branch_percent = total_branches ? 100 * total_branches_hit / total_branches : 0
  verdict = failed || broken || line_percent < target || branch_percent < target ? "FAIL" : "PASS"
  printf "result: %s (lines %.1f%%, branches %.1f%%, target %s%%%s)\n", verdict, line_percent, \
    branch_percent, target, broken ? ", " broken " tests failed" : ""
}
END_AWK

# Merge and summarize
data=("$build"/data/*.dat)
if [ ! -f "${data[0]}" ]; then
  echo "coverage: no coverage data written" >&2
  exit 1
fi
if ! verilator_coverage --write "$build/merged.dat" "${data[@]}" \
  > "$build/logs/merge.log" 2>&1; then
  echo "coverage: merge failed, see $build/logs/merge.log" >&2
  exit 1
fi

# Sources measured: the rtl/ files of the block's list, macro models left out, or all of rtl/*.sv
if [ -n "$sources" ]; then
  if ! files=$(awk -f scripts/flist.awk "$sources" | grep '^rtl/.*\.sv$' | grep -v '^rtl/macros/'); then
    echo "coverage: no sources in $sources" >&2
    exit 1
  fi
else
  files=$(ls rtl/*.sv)
fi
# Coverpoints that the test plan names
plan_points=
if [ -n "$plan" ]; then
  plan_points=$(grep -o '``cg_[a-z0-9_]*\.[a-z0-9_]*``' "$plan" | tr -d '`' | sort -u)
  if [ -z "$plan_points" ]; then
    echo "coverage: no coverpoints named in $plan" >&2
    exit 1
  fi
fi
echo "tests: $tally" > "$build/summary.txt"
if ! awk -v target="$target" -v broken="$failed" -v exclusions="$exclusions" -v files="$files" \
  -v cover_all="$cover_all" -v plan_points="$plan_points" "$summary" "$build/merged.dat" >> "$build/summary.txt"; then
  cat "$build/summary.txt"
  echo "coverage: summary failed" >&2
  exit 1
fi
cat "$build/summary.txt"
grep -q '^result: PASS' "$build/summary.txt" || problems=1

# Annotated sources, for reading the misses
if ! verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  > "$build/logs/annotate.log" 2>&1; then
  echo "coverage: annotation failed, see $build/logs/annotate.log" >&2
  problems=1
fi

echo "slowest steps:"
sort -n -r "$build/steps.txt" | head -5 | awk '{ printf "  %5d s  ", $1; $1 = ""; print substr($0, 2) }'

[ $problems -eq 0 ]
