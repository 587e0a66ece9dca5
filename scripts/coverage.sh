#!/usr/bin/env bash
# Coverage regression under Verilator: line and branch coverage of rtl/, less the exclusions
#
#   coverage.sh [--build DIR] [--jobs N] [--list FILE] [--exclusions FILE] [--target PERCENT]

set -u

build=build/coverage
jobs=$(nproc)
list=dv/regress.list
exclusions=dv/coverage/exclusions
target=90

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --list) list=$2; shift 2 ;;
    --exclusions) exclusions=$2; shift 2 ;;
    --target) target=$2; shift 2 ;;
    *) echo "coverage: unknown option $1" >&2; exit 2 ;;
  esac
done

for tool in verilator verilator_coverage awk timeout; do
  if ! command -v $tool > /dev/null; then
    echo "coverage: required tool '$tool' is not installed" >&2
    exit 1
  fi
done
for file in "$list" "$exclusions"; do
  [ -f "$file" ] || { echo "coverage: no file $file" >&2; exit 1; }
done

timeout_s=${TEST_TIMEOUT:-600}
rm -rf "$build"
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

# One build per file list, several at a time
kinds=$(for entry in "${entries[@]}"; do read -r kind _ <<< "${entry#known:}"; echo "$kind"; done \
  | sort -u)
threads=$(( jobs > 2 ? 2 : 1 ))

build_one() {
  local kind=$1 flist label
  flist=$(flist_of "$kind")
  label=$(label_of "$kind")
  local log=$build/logs/build_$label.log
  if [ -z "$flist" ] || [ ! -f "$flist" ]; then
    echo "missing file list for $kind" > "$log"
    echo "FAIL" > "$build/results/build_$label"
  elif ! awk -f scripts/flist.awk "$flist" > "$build/$label.f" 2> "$log"; then
    echo "FAIL" > "$build/results/build_$label"
  elif verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --coverage-line --coverage-user --top-module tb -j "$threads" \
      -Mdir "$build/$label.obj" -o sim -f "$build/$label.f" >> "$log" 2>&1; then
    echo "PASS" > "$build/results/build_$label"
  else
    echo "FAIL" > "$build/results/build_$label"
  fi
  printf 'build %-28s %s\n' "$label" "$(cat "$build/results/build_$label")"
}

start=$SECONDS
for kind in $kinds; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  build_one "$kind" &
done
wait
echo "builds done in $((SECONDS - start)) s"

# Tests, each writing its own data file
run_one() {
  local index=$1 entry=$2 known=0 kind test seed plusargs label id log status note=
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
  id=${label}_${test}_s$seed
  log=$build/logs/$id.log
  if [ "$(cat "$build/results/build_$label" 2>/dev/null)" != PASS ]; then
    status=FAIL
    note="no build"
  else
    # shellcheck disable=SC2086
    timeout "$timeout_s" "$build/$label.obj/sim" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build/data/$id.dat" $plusargs > "$log" 2>&1
    local rc=$?
    if [ $rc -ne 0 ]; then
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
  printf '%-10s %s %s seed %s%s\n' "$status" "$kind" "$test" "$seed" "${note:+  ($note)}"
}

start=$SECONDS
index=0
for entry in "${entries[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$index" "$entry" &
  index=$((index + 1))
done
wait
echo "tests done in $((SECONDS - start)) s"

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
  print "functional coverage, not part of the target:"
  fflush()
  for (group in groups) {
    printf "  %-24s %4d of %4d hit\n", group, groups_hit[group], groups[group] | "sort"
    functional++
  }
  close("sort")
  if (!functional) print "  no cover points or covergroups"
  fflush()
  for (name in missed) print "  missed " name | "sort"
  close("sort")
  print ""
  print "excluded:"
  for (rule = 1; rule <= rules; rule++) {
    printf "  %-40s %4d lines %4d branches  %s\n", rule_text[rule], rule_lines[rule], \
      rule_branches[rule], rule_reason[rule]
  }
  print ""

  if (total_lines == 0 || total_branches == 0) fail("no line or branch data for rtl/")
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

files=$(ls rtl/*.sv)
echo "tests: $tally" > "$build/summary.txt"
if ! awk -v target="$target" -v broken="$failed" -v exclusions="$exclusions" -v files="$files" \
  "$summary" "$build/merged.dat" >> "$build/summary.txt"; then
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

[ $problems -eq 0 ]
