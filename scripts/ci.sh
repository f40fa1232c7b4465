#!/usr/bin/env bash
# Runs lint, elaboration, the tests with coverage, the proofs and the mutants, and sums them into one line.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build
passed=0
failed=0

step() {
  local name=$1
  shift
  if "$@" >"build/ci_$name.log" 2>&1; then
    echo "PASS  $name"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (see build/ci_$name.log)"
    tail -n 30 "build/ci_$name.log"
    failed=$((failed + 1))
  fi
}

# Counted suites print their own "N passed, N failed" as the last line of their log.
tally() {
  local name=$1
  local status=$2
  local line
  line=$(tail -n 1 "build/ci_$name.log")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
    if [ "$status" -ne 0 ] && [ "${BASH_REMATCH[2]}" -eq 0 ]; then
      echo "FAIL  $name exited $status"
      failed=$((failed + 1))
    fi
  else
    echo "FAIL  $name printed no summary line"
    failed=$((failed + 1))
  fi
}

suite() {
  local name=$1
  shift
  "$@" 2>&1 | tee "build/ci_$name.log"
  tally "$name" "${PIPESTATUS[0]}"
}

# A suite started in the background is tallied after the tests, with its log printed then.
background() {
  local name=$1
  shift
  "$@" >"build/ci_$name.log" 2>&1 &
  pids[$name]=$!
}

finish_background() {
  local name=$1
  local status=0
  wait "${pids[$name]}" || status=$?
  cat "build/ci_$name.log"
  tally "$name" "$status"
}

declare -A pids

step lint-verilator make --no-print-directory lint-verilator
step lint-slang make --no-print-directory lint-slang
step lint-format make --no-print-directory lint-format
step lint-verible make --no-print-directory lint-verible
step elab make --no-print-directory elab
# The proofs need no test result, so they run beside the tests. The mutants run after them,
# because each mutant's build reuses the compiled parts of its test's build through ccache. Every
# pool takes its size from the machine, so the run needs the same processor time on two cores as
# on eight.
cores=$(nproc)
start=$SECONDS
background formal python3 dv/formal/run_formal.py
suite test python3 dv/run_tests.py --coverage -j "${TEST_JOBS:-$cores}"
suite coverage python3 dv/coverage/report.py
suite mutants python3 scripts/mutants.py run -j "${MUTANT_JOBS:-$cores}"
finish_background formal

echo "wall time $((SECONDS - start)) s on $cores cores after lint and elaboration"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
