#!/bin/bash
# usage: tools/pnr_unit.sh UNIT OUT_DIR [NAME=VALUE ..]
set -u
unit=$1
out=$2
shift 2
parameters=("$@")

rm -rf "$out"
mkdir -p "$out/synth" "$out/eq/in"
result=$out/result.txt
: > "$result"
failures=0
fail() {
  failures=$((failures + 1))
  echo "pnr $unit: FAILED ($1)"
}
record() {
  echo "$1 $2" >> "$result"
}

# synthesis at the slow corner
echo "pnr $unit: synthesis"
gatesyn --run-record "$out/synth/run.json" tools/pnr_synth.tcl "$unit" "$FILE_LIST" "$PNR_SDC" \
  "$out/synth" 3 "${parameters[@]}" > "$out/synth/synth.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -s "$out/synth/$unit.v" ]; then
  tail -n 20 "$out/synth/synth.log"
  fail "synthesis exit $status"
  record status FAIL
  exit 1
fi
grep -E '\[SDC-[0-9]+\]' "$out/synth/synth.log" && fail "constraint not applied in synthesis"
awk '$1 == "cells" || $1 == "flops" {print "synth_" $0}' "$out/synth/summary.txt" >> "$result"

# layout
echo "pnr $unit: layout, log in $out/flow.log"
start=$(date +%s)
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PNR_CONFIG" \
  DESIGN_NAME="$unit" SYNTH_NETLIST_FILES="$out/synth/$unit.v" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$LAYOUT_TOOL" NUM_CORES="$PNR_CORES" > "$out/flow.log" 2>&1
status=$?
record layout_seconds $(( $(date +%s) - start ))
results=$out/flow/results/asap7/$unit/base
reports=$out/flow/reports/asap7/$unit/base
if [ $status -ne 0 ]; then
  tail -n 20 "$out/flow.log"
  fail "layout exit $status"
fi

# routing and timing, from the report of the final step
signoff=$reports/signoff.txt
[ -s "$signoff" ] || fail "no final report"
[ -s "$signoff" ] && cat "$signoff" >> "$result" && \
  for name in unrouted_nets setup_wns_ps_wc hold_wns_ps_wc setup_wns_ps_bc hold_wns_ps_bc; do
    value=$(awk -v name=$name '$1 == name {print $2}' "$signoff")
    if [ -z "$value" ]; then
      fail "$name missing from the final report"
    elif [ $name = unrouted_nets ]; then
      [ "$value" = 0 ] || fail "$value nets not routed"
    elif awk -v value="$value" 'BEGIN {exit !(value < 0)}'; then
      fail "$name $value"
    fi
  done

# opens, dead ends and rings in the routed metal
if [ -s "$results/6_final.odb" ]; then
  printf 'read_db %s\nputs "wiring_faults [check_wiring]"\n' "$results/6_final.odb" > "$out/wiring.tcl"
  $LAYOUT_TOOL -exit "$out/wiring.tcl" > "$out/wiring.log" 2>&1
  faults=$(awk '$1 == "wiring_faults" {print $2}' "$out/wiring.log")
  [ -n "$faults" ] && record wiring_faults "$faults" || fail "wiring check did not run"
  [ "${faults:-0}" = 0 ] || fail "$faults wiring faults"
fi

# router DRC: the report lists one 'violation type' line for each violation
if [ -f "$reports/5_route_drc.rpt" ] && \
   grep -q 'Number of violations' "$out/flow/logs/asap7/$unit/base/5_2_route.log" 2> /dev/null; then
  drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
  record drc_violations "$drc"
  [ "$drc" = 0 ] || fail "$drc router DRC violations"
else
  fail "no router DRC report"
fi
[ -s "$results/6_final.v" ] && \
  record routed_cells "$(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_[RLS] ' "$results/6_final.v")"

# equivalence of the routed netlist with the RTL
echo "pnr $unit: equivalence"
options=()
for lib in $SYNTH_LIBS; do options+=(--lib "$lib"); done
for parameter in "${parameters[@]}"; do options+=(-G "$parameter"); done
if ! gatesyn ref --top "$unit" "${options[@]}" --findings "$out/eq/in/ref.found" -o "$out/eq/in/ref.v" \
       -f "$FILE_LIST" > "$out/eq/ref.log" 2>&1 || [ ! -s "$results/6_final.v" ]; then
  fail "no reference or no routed netlist for the equivalence check"
  record equivalence "not run"
else
  cp "$results/6_final.v" "$out/eq/in/$unit.v"
  cp -r "$out/synth/stages" "$out/eq/in/stages"
  cat > "$out/eq/job.yaml" <<YAML
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$unit.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$(printf "'%s', " $SYNTH_LIBS | sed 's/, $//')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: 7200
YAML
  (cd "$out/eq" && eqcheck --config job.yaml > eq.log 2>&1)
  status=$?
  grep -h 'Verdict' "$out/eq/eq.log" | sed 's/^.*Verdict: /  /'
  [ $status -eq 0 ] && record equivalence proved || { record equivalence "exit $status"; fail "equivalence exit $status"; }
fi

if [ $failures -eq 0 ]; then
  record status PASS
  echo "pnr $unit: passed"
  exit 0
fi
record status FAIL
exit 1
