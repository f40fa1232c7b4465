#!/usr/bin/env bash
# Runs every test with its longer seeds, the tests kept out of CI and the long benches.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/regress
passed=0
failed=0
half=$(($(nproc) / 2 > 0 ? $(nproc) / 2 : 1))
test_jobs=${TEST_JOBS:-$half}
bench_jobs=${BENCH_JOBS:-$half}

step() {
  local name=$1
  shift
  local start=$SECONDS
  if "$@" >"build/regress/$name.log" 2>&1; then
    echo "PASS  $name ($((SECONDS - start)) s)" >"build/regress/$name.status"
  else
    echo "FAIL  $name ($((SECONDS - start)) s, see build/regress/$name.log)" >"build/regress/$name.status"
  fi
}

# TESTS AND LONG BENCHES
# The tests and the benches share no build folder, so they run side by side, the benches longest
# first, to keep every core busy until the sweep's long points end.
# The longest seeds take about 25 core-minutes alone, so a loaded machine gets an hour a seed. The
# cycle watchdogs still end a hang in seconds.
python3 dv/run_tests.py --regress -j "$test_jobs" --timeout "${TEST_TIMEOUT:-3600}" \
  --build-dir build/regress/tests \
  >build/regress/tests.log 2>&1 &
tests_pid=$!

targets=(top-refine-worst sweep doppler top-long top-doppler doppler-refine fft-sweep)
for target in "${targets[@]}"; do
  rm -f "build/regress/$target.status"
  while (($(jobs -rp | wc -l) >= bench_jobs + 1)); do
    wait -n
  done
  step "$target" make --no-print-directory "$target" &
done
wait "$tests_pid"
wait

# The test runner prints its own count, which is added in.
cat build/regress/tests.log
line=$(tail -n 1 build/regress/tests.log)
if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "FAIL  tests printed no summary line"
  failed=$((failed + 1))
fi

for target in "${targets[@]}"; do
  if [[ -f build/regress/$target.status ]] && read -r result <"build/regress/$target.status"; then
    echo "$result"
  else
    result="FAIL  $target (no result)"
    echo "$result"
  fi
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
  else
    tail -n 20 "build/regress/$target.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
