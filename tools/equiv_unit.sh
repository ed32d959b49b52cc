#!/usr/bin/env bash
# Equivalence of one unit's netlist, synthesized or routed, with its RTL
# usage: equiv_unit.sh UNIT NETLIST STAGES WORK BUDGET THREADS SOURCES...
set -u
unit=$1
netlist=$2
stages=$3
work=$4
budget=$5
threads=$6
shift 6
top=lod_$unit
mode=${EQUIV_MODE:-replace}
sources=()
for file in "$@"; do
  sources+=("$(realpath "$file")")
done

fail() {
  echo "equiv $unit: $2"
  echo "$unit failed - - $2" > "$work/result.txt"
  exit "$1"
}

mkdir -p "$work"
work=$(realpath "$work")
rm -f "$work/result.txt"
[ -f "$netlist" ] || fail 5 "no netlist $netlist"
[ -d "$stages" ] || fail 5 "no synthesis stages in $stages"
case "$mode" in
  replace | reset) ;;
  *) fail 5 "unknown mode $mode" ;;
esac

lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_256x256.lib"
  "$lib_dir/fakeram_256x128.lib"
  "$lib_dir/fakeram_256x64.lib"
  "$lib_dir/fakeram7_256x32.lib"
)

# The checker refuses inputs in its working folder and paths through links,
# so every input is copied one folder below
rm -rf "$work/in" "$work"/eqcheck.work.*
mkdir -p "$work/in"
cp "$(realpath "$netlist")" "$work/in/net.v"
cp -r "$(realpath "$stages")" "$work/in/stages"
cd "$work" || exit 5

# Physical cells have no function and must not reach the checker
physical=$(grep -c -E '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*\s' in/net.v)
[ "$physical" -eq 0 ] || fail 3 "$physical fill, tap or decap cells in the netlist"

# Reference with the SRAM macros as boxes, so they are compared at their pins
gatesyn ref --top "$top" $(printf -- '--lib %s ' "${libs[@]}") -D LOD_RAM_MACROS \
  --findings in/ref.findings -o in/ref.v "${sources[@]}" > ref.log 2>&1 \
  || fail 4 "reference failed, see $work/ref.log"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  # replace: every power-up of the netlist acts as one of the RTL, whose
  # unreset registers are free. reset: both from the reset on.
  case "$mode" in
    replace) echo "mode: replace" ;;
    reset)
      echo "mode: reset"
      echo "reset: {rst_n: 0}"
      echo "reset_cycles: 1"
      ;;
  esac
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: report.json"
} > job.yaml

/usr/bin/time -v -o time.log eqcheck --config job.yaml > check.log 2>&1
status=$?
wall=$(python3 -c 'import sys
h, m, s = (["0", "0"] + sys.argv[1].split(":"))[-3:]
print(round(int(h) * 3600 + int(m) * 60 + float(s)))' \
  "$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' time.log)")
memory=$(awk '/Maximum resident set size/ { printf "%.1f", $NF / 1048576 }' time.log)
verdict=$(grep -o 'Verdict: .*' check.log | tail -n 1)
[ -n "$verdict" ] || verdict="no verdict, exit $status"
case $status in
  0) result=proved ;;
  1) result=different ;;
  2) result=no-answer ;;
  *) result=failed ;;
esac
echo "$unit $result ${wall}s ${memory}GB $verdict" | cut -c1-400 > result.txt
cat result.txt
exit $status
