#!/usr/bin/env bash
# Testbench runs in the simulator and in Verilator
#
# usage: run_tests.sh TEST_LIST BUILD_DIR [poppy] [verilator]
# TEST_LIST lines: NAME [+PLUSARG ...] [CYCLE_LIMIT]; '#' starts a comment.
# KNOWN (optional file) lines: SIM NAME REASON, for failures in the known-issues list.
set -u
list=$1
build=$2
shift 2
sims=${*:-poppy verilator}
jobs=${JOBS:-$(nproc)}
root=$(pwd)
files="-f rtl/amq_eq.f -f dv/tb/tb.f"
dpi_c="dv/tests/amq_header_dpi.c"
mkdir -p "$build"

# Build the Verilator model once
build_verilator() {
  echo "build: verilator"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    --x-assign unique --x-initial unique \
    -j "$jobs" --top-module tb_top --Mdir "$build/verilator" -o tb \
    -CFLAGS "-O1 -I$root/sw" $files "$root/$dpi_c" > "$build/verilator.log" 2>&1
}

# Compile the simulator model once
build_poppy() {
  echo "build: poppy"
  mkdir -p "$build/poppy_cache"
  poppy sim --lint-only --cache "$build/poppy_cache" --top tb_top $files $dpi_c -Isw \
    > "$build/poppy.log" 2>&1
}

run_one() {
  sim=$1
  name=$2
  shift 2
  log="$build/$sim/$name.log"
  mkdir -p "$build/$sim"
  start=$(date +%s)
  case $sim in
    verilator)
      timeout 3600 "$build/verilator/tb" +TEST="$name" "$@" +verilator+rand+reset+2 \
        +verilator+error+limit+1000 \
        > "$log" 2>&1
      ;;
    poppy)
      timeout 3600 poppy sim --cache "$build/poppy_cache" --top tb_top $files $dpi_c -Isw \
        --seed 1 +TEST="$name" "$@" > "$log" 2>&1
      ;;
  esac
  status=$?
  seconds=$(($(date +%s) - start))
  known=no
  if [ -n "${KNOWN:-}" ] && [ -f "$KNOWN" ] && grep -q -E "^($sim|any) $name( |$)" "$KNOWN"; then
    known=yes
  fi
  if [ $status -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    [ $known = yes ] && echo "PASS $sim $name (${seconds}s), listed as a known issue: take it off the list" \
      || echo "PASS $sim $name (${seconds}s)"
  elif [ $known = yes ]; then
    echo "KNOWN $sim $name (${seconds}s, exit $status): in the known-issues list"
  else
    echo "FAIL $sim $name (${seconds}s, exit $status): $(grep -m1 -E 'FAILED|Error|error' "$log" | cut -c1-160)"
  fi
}
export -f run_one
export build files dpi_c KNOWN

for sim in $sims; do
  if ! "build_$sim"; then
    echo "FAIL build $sim: see $build/$sim.log"
    tail -n 20 "$build/$sim.log"
  fi
done

# Run every test of the list in every simulator, in parallel
results="$build/results.txt"
: > "$results"
grep -v -E '^\s*(#|$)' "$list" | while read -r name rest; do
  args=""
  for word in $rest; do
    case $word in
      +TEST=*) ;;
      +*) args="$args $word" ;;
      *[!0-9]*) ;;
      *) args="$args +MAX_CYCLES=$word" ;;
    esac
  done
  for sim in $sims; do
    echo "$sim $name $args"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$results"

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
known=$(grep -c '^KNOWN' "$results")
expected=$(grep -v -E '^\s*(#|$)' "$list" | wc -l)
expected=$((expected * $(echo $sims | wc -w)))
if [ $((passed + failed + known)) -ne "$expected" ]; then
  failed=$((expected - passed - known))
fi
echo "known issues: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
