#!/usr/bin/env bash
# Unit layouts, equivalence and netlist simulation
#
# usage: pnr_run.sh BUILD_DIR UNITS...
# Settings come from the environment that tools/pnr.mk exports.
set -u
build=$1
shift
units=$*
root=$(pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
laypnr_exe=$(command -v laypnr) || { echo "pnr: laypnr is not on PATH"; exit 1; }
for tool in gatesyn eqcheck poppy; do
  command -v $tool > /dev/null || { echo "pnr: $tool is not on PATH"; exit 1; }
done
[ -d "$FLOW_HOME" ] || { echo "pnr: FLOW_HOME ($FLOW_HOME) is not a folder"; exit 1; }

# Run one step, log it and note its wall time and exit status
step() {
  local unit_dir=$1 name=$2 log=$3 start status
  shift 3
  start=$(date +%s)
  "$@" > "$log" 2>&1
  status=$?
  echo "$name $(($(date +%s) - start)) $status" >> "$unit_dir/steps.txt"
  echo "pnr: $(basename "$unit_dir") $name: exit $status, $(($(date +%s) - start)) s"
  return $status
}

# Give gatesyn ref one library option per file
lib_args=""
for lib in $PNR_LIBS; do lib_args="$lib_args --lib $lib"; done
sources=$(grep -v -E '^\s*(#|//|$)' "$RTL_F")

# Synthesize one unit
unit_synth() {
  PNR_TOP=$1 PNR_OUT_DIR=$2 PNR_FILE_LIST=$RTL_F env -u EDA_NO_STAMP gatesyn "$root/tools/pnr_synth.tcl"
}

# Write the reference of one unit for the equivalence check
unit_reference() {
  gatesyn ref --top "$1" $lib_args -o "$2/ref.v" --findings "$2/ref.findings" $sources
}

# Lay out one unit by the stock flow from the unit netlist
unit_layout() {
  local unit=$1 work=$2 results=$2/results/asap7/$1/base
  mkdir -p "$results"
  cp "$build/$unit/syn/$unit.v" "$results/1_2_yosys.v"
  cp "$PNR_SDC" "$results/1_2_yosys.sdc"
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/$PNR_CONFIG" UNIT="$unit" WORK_HOME="$work" \
    OPENROAD_EXE="$laypnr_exe" NUM_CORES="$PNR_CORES" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish
}

# Prove the routed netlist equal to the RTL
# The checker refuses inputs in its working folder, so they lie one below.
unit_equivalence() {
  local unit=$1 dir=$2 libs="" lib
  cp "$build/$unit/flow/results/asap7/$unit/base/6_final.v" "$dir/in/routed.v" || return 1
  rm -rf "$dir/in/stages"
  cp -r "$build/$unit/syn/stages" "$dir/in/stages"
  for lib in $PNR_LIBS; do libs="$libs${libs:+, }'$lib'"; done
  cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $PNR_EQ_BUDGET
JOB
  (cd "$dir" && eqcheck --config job.yaml)
}

total_start=$(date +%s)

# Lay out every unit and prove it
for unit in $units; do
  unit_dir=$build/$unit
  rm -rf "$unit_dir"
  mkdir -p "$unit_dir/syn" "$unit_dir/eq/in"
  : > "$unit_dir/steps.txt"
  echo "pnr: $unit"
  step "$unit_dir" synthesis "$unit_dir/synth.log" unit_synth "$unit" "$unit_dir/syn" || continue
  step "$unit_dir" reference "$unit_dir/reference.log" unit_reference "$unit" "$unit_dir/eq/in" || continue
  step "$unit_dir" layout "$unit_dir/layout.log" unit_layout "$unit" "$unit_dir/flow" || continue
  step "$unit_dir" equivalence "$unit_dir/eq/eq.log" unit_equivalence "$unit" "$unit_dir/eq"
done

# Time the routed units together under the top
assembled=$build/assembled
rm -rf "$assembled"
mkdir -p "$assembled"
: > "$assembled/steps.txt"
echo "pnr: routed units under $PNR_TOP"
step "$assembled" top "$assembled/top.log" \
  env PNR_OUT="$assembled/$PNR_TOP.v" PNR_FILE_LIST="$RTL_F" gatesyn "$root/tools/pnr_top.tcl" &&
  step "$assembled" timing "$assembled/timing.log" \
  env PNR_ASSEMBLED_DIR="$assembled" PNR_BUILD="$build" laypnr -exit "$root/syn/pnr/assembled.tcl"

# Simulate the whole-design netlist from an unknown state
gls=$build/netlist_sim
rm -rf "$gls"
mkdir -p "$gls"
: > "$gls/steps.txt"
cells=$(ls "$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v "$FLOW_HOME"/platforms/asap7/verilog/stdcell/empty.v)
{
  grep -E 'amq_(pkg|preset_pkg)\.sv' "$RTL_F"
  echo "$cells"
  echo "$PNR_NETLIST"
  grep -v -E '^dv/checkers/|_probes\.sv$' dv/tb/tb.f
} > "$gls/netlist.f"
test_args=""
for word in $(grep -h -E "^$PNR_NETLIST_TEST\s" $PNR_TEST_LISTS | head -n 1 | cut -d' ' -f2-); do
  case $word in
    +*) test_args="$test_args $word" ;;
    *) test_args="$test_args +MAX_CYCLES=$word" ;;
  esac
done
[ -n "$test_args" ] || { echo "pnr: test $PNR_NETLIST_TEST is in no test list"; exit 1; }
echo "pnr: netlist simulation of $PNR_NETLIST"
step "$gls" "$PNR_NETLIST_TEST" "$gls/$PNR_NETLIST_TEST.log" \
  poppy sim --cache "$gls/cache_top" --top tb_top -Isw -nospecify -f "$gls/netlist.f" \
  dv/tests/amq_header_dpi.c --seed 1 $test_args
step "$gls" reset_x "$gls/reset_x.log" \
  poppy sim --cache "$gls/cache_reset" --top tb_reset_x -nospecify \
  $(grep -E 'amq_pkg\.sv' "$RTL_F") $cells "$PNR_NETLIST" \
  $(grep -E 'amq_(plant_pkg|dut_if|apb_if|harness)\.sv' dv/tb/tb.f) dv/tb/tb_reset_x.sv --seed 1

echo "total $(($(date +%s) - total_start))" > "$build/wall.txt"
echo "pnr: all steps done in $(($(date +%s) - total_start)) s"
