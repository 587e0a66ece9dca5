#!/usr/bin/env bash
# Pass or fail of a laypnr run under the flow: routed nets, router DRC count, supply nets, slack
#
# tools/pnr_check.sh WORK_DIR [SDC [DESIGN]]

set -u

work=${1:?work folder}
sdc=${2:-syn/olv_dba.sdc}
design=${3:-olv_dba}
logs=$work/logs/asap7/$design/base
reports=$work/reports/asap7/$design/base
results=$work/results/asap7/$design/base
failed=0

fail() {
  echo "pnr check: FAIL: $*"
  failed=1
}

need_file() {
  [[ -f $1 ]] || { fail "missing $1"; return 1; }
}

# Router's last count before it reports the route complete
route_log=$logs/5_2_route.log
if need_file "$route_log"; then
  if ! grep -q '^\[INFO DRT-0198\] Complete detail routing\.' "$route_log"; then
    fail "detailed route did not complete ($route_log)"
  else
    last=$(awk '/^\[INFO DRT-0198\]/ { exit } /^\[INFO DRT-0199\] +Number of violations = [0-9]+\.$/ { n = $NF } END { print n }' "$route_log")
    last=${last%.}
    if [[ ! $last =~ ^[0-9]+$ ]]; then
      fail "no violation count in $route_log"
    elif (( last != 0 )); then
      fail "$last router DRC violations"
    else
      echo "pnr check: router DRC violations 0"
    fi
  fi
fi

# The router's marker file is empty when nothing is left
if need_file "$reports/5_route_drc.rpt" && [[ -s $reports/5_route_drc.rpt ]]; then
  fail "router DRC report is not empty ($reports/5_route_drc.rpt)"
fi

# Constraint gaps: a port without a minimum or maximum delay, or an untimed endpoint
if need_file "$reports/pnr_check_setup.rpt" && [[ -s $reports/pnr_check_setup.rpt ]]; then
  fail "constraint gaps in $reports/pnr_check_setup.rpt"
fi

need_file "$results/${design}_routed.v" && [[ ! -s $results/${design}_routed.v ]] && fail "empty routed netlist"

# Summary written by the report step
period=$(awk '/^set clk_period / { print $3 }' "$sdc")
summary=$reports/pnr_summary.txt
declare -A seen=()
if need_file "$summary"; then
  while read -r line; do
    case $line in
      netlist\ *)
        seen[netlist]=1 ;;
      nets\ *)
        read -r _ total _ routed <<< "$line"
        if [[ ! $total =~ ^[0-9]+$ || ! $routed =~ ^[0-9]+$ ]]; then
          fail "unparsed line: $line"
        elif (( total == 0 || routed != total )); then
          fail "$routed of $total nets routed"
        else
          echo "pnr check: $routed of $total nets routed"
          seen[nets]=1
        fi ;;
      unrouted\ *)
        fail "$line" ;;
      grid\ *)
        read -r _ net _ connected <<< "$line"
        if [[ $connected == 1 ]]; then
          echo "pnr check: supply net $net connected"
          seen[grid.$net]=1
        elif [[ $connected == 0 ]]; then
          fail "supply net $net has unconnected shapes"
        else
          fail "unparsed line: $line"
        fi ;;
      die\ *|cells\ *|utilization\ *)
        echo "pnr check: $line" ;;
      period\ *)
        value=${line#period }
        if [[ -z $period ]] || ! awk -v a="$value" -v b="$period" 'BEGIN { exit !(a == b) }'; then
          fail "clock period $value, the constraints give ${period:-none}"
        else
          seen[period]=1
        fi ;;
      timing\ *)
        read -r _ corner check _ worst _ total <<< "$line"
        number='^-?[0-9]+(\.[0-9]+)?$'
        if [[ ! $worst =~ $number || ! $total =~ $number ]]; then
          fail "unparsed line: $line"
        elif awk -v w="$worst" 'BEGIN { exit !(w < 0) }'; then
          fail "$corner $check slack $worst ps, total $total ps"
        else
          echo "pnr check: $corner $check worst slack $worst ps, total negative $total ps"
          seen[$corner.$check]=1
        fi ;;
      *)
        fail "unparsed line: $line" ;;
    esac
  done < "$summary"
fi

for key in netlist nets grid.VDD grid.VSS period WC.setup WC.hold BC.setup BC.hold; do
  [[ -n ${seen[$key]:-} ]] || fail "no passing '$key' result in $summary"
done

if (( failed )); then
  echo "pnr check: FAILED"
  exit 1
fi
echo "pnr check: passed"
