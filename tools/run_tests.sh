#!/usr/bin/env bash
# Testbench runs in the simulator and in Verilator
#
# The Verilator models count line, branch and cover-point coverage, and every passing
# Verilator run leaves its counts in BUILD_DIR/coverage for the coverage report.
#
# usage: run_tests.sh SUITES BUILD_DIR [poppy] [verilator]
# SUITES lines: SUITE TOP FILE_LISTS TEST_LISTS (both comma separated)
# TEST_LIST lines: NAME [+PLUSARG ...] [CYCLE_LIMIT]; '#' starts a comment.
# KNOWN (optional file) lines: SIM SUITE/NAME /PATTERN/ REASON, for failures in the known-issues
# list. SIM is poppy, verilator or any, and PATTERN an extended regular expression.
set -u
suites=$1
build=$2
shift 2
sims=${*:-poppy verilator}
jobs=${JOBS:-$(nproc)}
root=$(pwd)
mkdir -p "$build"
rm -rf "$build/coverage"
mkdir -p "$build/coverage"

# Read the known-issues list
#
# A line that cannot be read fails the run instead of waiving nothing in silence. A pattern that
# also matches any short text, the watchdog or an assertion would waive far more than its own
# failure, so it is refused.
declare -A waivers=()
list_failures=0
list_fail() {
  echo "FAIL known-issues list $KNOWN: $1"
  list_failures=$((list_failures + 1))
}
if [ -n "${KNOWN:-}" ]; then
  if [ ! -f "$KNOWN" ]; then
    list_fail "not found"
  else
    number=0
    while IFS= read -r text || [ -n "$text" ]; do
      number=$((number + 1))
      [[ $text =~ ^[[:space:]]*(#|$) ]] && continue
      if ! [[ $text =~ ^(poppy|verilator|any)\ +([^ /]+/[^ ]+)\ +/(([^/]|/[^ ])+)/\ +([^ ].*)$ ]]; then
        list_fail "line $number is not SIM SUITE/NAME /PATTERN/ REASON: $(echo "$text" | cut -c1-120)"
        continue
      fi
      sim=${BASH_REMATCH[1]}
      test=${BASH_REMATCH[2]}
      pattern=${BASH_REMATCH[3]}
      grep -q -E -e "$pattern" < /dev/null 2> /dev/null
      if [ $? -eq 2 ]; then
        list_fail "line $number, $test: pattern is no extended regular expression"
        continue
      fi
      if printf '%s\n' "" "x" "watchdog: cycle limit of 1000 reached" \
        "[ProcAssertFail] concurrent assertion failed" "Assertion failed in tb: 'assert' failed." |
        grep -q -E -x -e "$pattern"; then
        list_fail "line $number, $test: pattern too broad, it matches a watchdog or assertion message"
        continue
      fi
      if [ -n "${waivers[any $test]:-}" ] || [ -n "${waivers[$sim $test]:-}" ] ||
        { [ $sim = any ] && [ -n "${waivers[poppy $test]:-}${waivers[verilator $test]:-}" ]; }; then
        list_fail "line $number, $test: a second line for the same run"
        continue
      fi
      waivers[$sim $test]=$pattern
    done < "$KNOWN"
  fi
fi

# Error lines of both simulators, and the prefixes that come before their messages
errors_only='^(\[[0-9]+\] )?%(Error|Fatal)|^(ERROR|FATAL|Error|Fatal)[:-]|[Aa]ssertion failed'
error_lines="$errors_only|^TEST .* FAILED"
message_of=(
  -e 's/^(ERROR|FATAL): [^ ]+:[0-9]+: //'
  -e 's/^(\[[0-9]+\] )?%(Error|Fatal)(-[A-Za-z0-9_]+)?: //'
  -e 's/^[^ ]+\.s?vh?:[0-9]+: //'
  -e 's/^\[cycle [0-9]+\] //'
)

# Compare a failed run with the failure that its known-issues line waives
#
# Prints nothing when the run ended with its own FAILED line and every error message before it
# matches the pattern, else the reason and the first line that does not fit.
unwaived() {
  local log=$1 status=$2 suite=$3 name=$4 pattern=$5 final errors messages unmatched late

  # Own end of the test, no watchdog, crash or time-out
  case $status in
    1) ;;
    124) echo "time limit of the runner"; return ;;
    *) echo "exit status $status, not the end of the test"; return ;;
  esac
  final=$(grep -n -E "^TEST (${suite}_)?$name FAILED" "$log" | tail -n 1 | cut -d: -f1)
  if [ -z "$final" ]; then
    echo "no FAILED line at its end"
    return
  fi
  if grep -q "watchdog: cycle limit" "$log"; then
    echo "the watchdog ended it: $(grep -m1 "watchdog: cycle limit" "$log" | cut -c1-160)"
    return
  fi

  # Every error before the FAILED line is the waived one
  errors=$(head -n $((final - 1)) "$log" | grep -E "$error_lines")
  if [ -z "$errors" ]; then
    echo "no error message before the FAILED line"
    return
  fi
  messages=$(sed -E "${message_of[@]}" <<< "$errors")
  unmatched=$(grep -n -E -x -v -e "$pattern" <<< "$messages" | head -n 1 | cut -d: -f1)
  if [ -n "$unmatched" ]; then
    echo "not the listed failure: $(sed -n "${unmatched}p" <<< "$errors" | cut -c1-160)"
    return
  fi

  # After the FAILED line only the testbench's own stop
  late=$(tail -n +$((final + 1)) "$log" | grep -E "$error_lines" |
    grep -v -E 'simulation failed|Verilog \$stop' | head -n 1)
  [ -z "$late" ] || echo "error after the FAILED line: $(echo "$late" | cut -c1-160)"
}

# Arguments that name the sources of a suite
sources() {
  local lists=$1 out="" list
  for list in ${lists//,/ }; do out="$out -f $list"; done
  case $2 in
    tb_top) out="$out dv/tests/amq_header_dpi.c" ;;
    tb_t1l) out="$out dv/t1l/tests/amq_t1l_header_dpi.c" ;;
  esac
  echo "$out"
}

# Build one suite's Verilator model
build_verilator() {
  local suite=$1 top=$2 lists=$3 src
  src=$(sources "$lists" "$top")
  verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style -O2 \
    --x-assign unique --x-initial unique -j "$jobs" --top-module "$top" \
    --Mdir "$build/verilator_$suite" -o tb -CFLAGS "-I$root/sw" \
    -MAKEFLAGS "--file=$root/tools/verilator_model.mk" -MAKEFLAGS "LINK_JOBS=$jobs" \
    $(for word in $src; do case $word in *.c) echo "$root/$word" ;; *) echo "$word" ;; esac; done) \
    > "$build/verilator_$suite.log" 2>&1
}

# Compile one suite for the simulator
build_poppy() {
  local suite=$1 top=$2 lists=$3
  mkdir -p "$build/poppy_$suite"
  poppy sim --lint-only --cache "$build/poppy_$suite" --top "$top" -Isw \
    $(sources "$lists" "$top") > "$build/poppy_$suite.log" 2>&1
}

run_one() {
  local sim=$1 suite=$2 top=$3 lists=$4 name=$5
  shift 5
  local log="$build/$sim/$suite/$name.log" start status seconds pattern reason
  mkdir -p "$build/$sim/$suite"
  start=$(date +%s)
  case $sim in
    verilator)
      timeout 3600 "$build/verilator_$suite/tb" +TEST="$name" "$@" +verilator+rand+reset+2 \
        +verilator+error+limit+1000 +verilator+coverage+file+"$build/coverage/$suite.$name.dat" \
        > "$log" 2>&1
      ;;
    poppy)
      timeout 3600 poppy sim --cache "$build/poppy_$suite" --top "$top" -Isw \
        $(sources "$lists" "$top") --seed 1 +TEST="$name" "$@" > "$log" 2>&1
      ;;
  esac
  status=$?
  seconds=$(($(date +%s) - start))
  pattern=${waivers[$sim $suite/$name]:-${waivers[any $suite/$name]:-}}
  # A failed assertion fails the test even where the test's own line says PASSED
  if grep -q -E "$errors_only" "$log"; then
    [ "$status" -eq 0 ] && status=1
  fi
  # Keep coverage counts only from passing Verilator runs
  if [ $sim = verilator ] && { [ $status -ne 0 ] || ! grep -q -E "^TEST (${suite}_)?$name PASSED" "$log"; }; then
    rm -f "$build/coverage/$suite.$name.dat"
  fi
  if [ $status -eq 0 ] && grep -q -E "^TEST (${suite}_)?$name PASSED" "$log"; then
    if [ -n "$pattern" ]; then
      echo "PASS $sim $suite/$name (${seconds}s), listed as a known issue: take it off the list"
    else
      echo "PASS $sim $suite/$name (${seconds}s)"
    fi
  elif [ -z "$pattern" ]; then
    echo "FAIL $sim $suite/$name (${seconds}s, exit $status): $(grep -m1 -E "$error_lines" "$log" | cut -c1-160)"
  else
    reason=$(unwaived "$log" "$status" "$suite" "$name" "$pattern")
    if [ -z "$reason" ]; then
      echo "KNOWN $sim $suite/$name (${seconds}s, exit $status): the failure of its known-issues line"
    else
      echo "FAIL $sim $suite/$name (${seconds}s, exit $status): listed as a known issue, but $reason"
    fi
  fi
}

# Build one suite in one simulator; a suite that does not build fails its tests
build_one() {
  local sim=$1 suite=$2 top=$3 lists=$4
  if "build_$sim" "$suite" "$top" "$lists"; then
    echo "built: $sim $suite"
  else
    echo "build of $suite failed in $sim, see $build/${sim}_$suite.log"
    tail -n 15 "$build/${sim}_$suite.log"
  fi
}

# Build every suite in every simulator at once, because one Verilator build keeps few cores
# busy. Each build leaves a mark when it ends, so that its tests can start.
marks="$build/built"
rm -rf "$marks"
mkdir -p "$marks"
builders=()
while read -r suite top lists list; do
  for sim in $sims; do
    echo "build: $sim $suite"
    { build_one "$sim" "$suite" "$top" "$lists"; touch "$marks/$sim.$suite"; } &
    builders+=($!)
  done
done < <(grep -v -E '^\s*(#|$)' "$suites")

# List every test of every suite in every simulator
results="$build/results.txt"
: > "$results"
while read -r suite top lists list; do
  while read -r name rest; do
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
      echo "$sim $suite $top $lists $name$args"
    done
  done < <(cat ${list//,/ } | grep -v -E '^\s*(#|$)')
done < <(grep -v -E '^\s*(#|$)' "$suites") > "$build/jobs.txt"
expected=$(wc -l < "$build/jobs.txt")

# Order the runs by cycle limit, the longest first, and Verilator first on a tie, because it runs
# the top level more slowly
awk '{ limit = 0; for (i = 6; i <= NF; i++) if ($i ~ /^[+]MAX_CYCLES=/) limit = substr($i, 13)
       print limit, ($1 == "verilator" ? 0 : 1), $0 }' "$build/jobs.txt" |
  sort -s -k1,1nr -k2,2n | cut -d' ' -f3- > "$build/jobs_ordered.txt"

# Run the tests on the free slots, each once its suite has built, taking the longest ready run
# first, so that no core waits for the slowest build
#
# A suite that builds late may find every slot taken by shorter runs of other suites. Its runs
# that come ahead of a running one in the order then start at once, up to half the job count
# above it, because the longest runs decide when the whole list ends.
run_ready() {
  local -a pending=()
  local -A active=() building=()
  local index job suite finished pid last
  for pid in "${builders[@]}"; do building[$pid]=1; done
  mapfile -t pending < "$build/jobs_ordered.txt"
  while [ ${#pending[@]} -gt 0 ] || [ ${#active[@]} -gt 0 ]; do
    for index in "${!pending[@]}"; do
      if [ ${#active[@]} -ge "$jobs" ]; then
        last=-1
        for pid in "${!active[@]}"; do
          [ "${active[$pid]}" -gt "$last" ] && last=${active[$pid]}
        done
        [ "$index" -lt "$last" ] && [ ${#active[@]} -lt $((jobs + jobs / 2)) ] || break
      fi
      job=${pending[$index]}
      suite=${job#* }
      [ -e "$marks/${job%% *}.${suite%% *}" ] || continue
      run_one $job | tee -a "$results" &
      active[$!]=$index
      unset "pending[$index]"
    done

    # Wake on the end of a test or of a build
    [ ${#active[@]} -gt 0 ] || [ ${#building[@]} -gt 0 ] || break
    finished=""
    wait -n -p finished "${!active[@]}" "${!building[@]}"
    [ -n "$finished" ] || break
    unset "active[$finished]" "building[$finished]"
  done
}
echo "running $expected tests on $jobs jobs, longest first"
run_ready
wait

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
known=$(grep -c '^KNOWN' "$results")
if [ $((passed + failed + known)) -ne "$expected" ]; then
  failed=$((expected - passed - known))
fi
failed=$((failed + list_failures))
echo "known issues: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
