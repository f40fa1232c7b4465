#!/usr/bin/env bash
# Runs every test with its longer seeds, the tests kept out of CI and the long benches.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/regress
passed=0
failed=0

step() {
  local name=$1
  shift
  local start=$SECONDS
  if "$@" >"build/regress/$name.log" 2>&1; then
    echo "PASS  $name ($((SECONDS - start)) s)"
    passed=$((passed + 1))
  else
    echo "FAIL  $name ($((SECONDS - start)) s, see build/regress/$name.log)"
    tail -n 20 "build/regress/$name.log"
    failed=$((failed + 1))
  fi
}

# TESTS
# The test runner prints its own count, which is added in.
python3 dv/run_tests.py --regress -j "${TEST_JOBS:-$(nproc)}" --build-dir build/regress/tests 2>&1 |
  tee build/regress/tests.log
line=$(tail -n 1 build/regress/tests.log)
if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "FAIL  tests printed no summary line"
  failed=$((failed + 1))
fi

# LONG BENCHES
for target in top-long top-doppler top-refine-worst doppler-refine doppler fft-sweep sweep; do
  step "$target" make --no-print-directory "$target"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
