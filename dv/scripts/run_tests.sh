#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Build benches, run bench:test:seed triples, count results
# ============================================================================
set -u
filter=$1
shift
build=${BUILD:-build}
jobs=${JOBS:-4}
mkdir -p "$build/logs" "$build/coverage"

selected=()
for t in "$@"; do
  [[ $t =~ $filter ]] && selected+=("$t")
done

# build each bench once, several at a time
benches=$(printf '%s\n' "${selected[@]}" | cut -d: -f1 | sort -u)
build_one() {
  if make --no-print-directory "bench-$1" > "$build/logs/build_$1.log" 2>&1; then
    echo "built $1"
  else
    echo "build of $1 failed"
    tail -20 "$build/logs/build_$1.log"
  fi
}
export -f build_one
export build
[[ -n $benches ]] && printf '%s\n' $benches | xargs -P 4 -I{} bash -c 'build_one {}'

run_one() {
  local t=$1 bench test seed bin log top
  IFS=: read -r bench test seed <<< "$t"
  log="$build/logs/${bench}_${test}_${seed}.log"
  top=$(make --no-print-directory -s print-top-"$bench")
  bin="$build/sim/$bench/V$top"
  if [[ ! -x $bin ]]; then
    echo "FAIL $t (no binary)" > "$log.status"
    return
  fi
  local cov="$build/coverage/${bench}_${test}_${seed}.dat"
  rm -f "$cov"
  timeout 900 "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 +TEST="$test" +SEED="$seed" \
    +verilator+coverage+file+"$cov" > "$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$log" && ! grep -qE "^TEST FAILED|%Error|Assertion failed" "$log"; then
    echo "PASS $t" > "$log.status"
  else
    echo "FAIL $t (rc $rc, see $log)" > "$log.status"
  fi
}
export -f run_one
export build

printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# known failures are listed in the README and do not fail the run
known=dv/known_failures.txt
pass=0
fail=0
xfail=0
for t in "${selected[@]}"; do
  IFS=: read -r bench test seed <<< "$t"
  st="$build/logs/${bench}_${test}_${seed}.log.status"
  line=$(cat "$st" 2>/dev/null || echo "FAIL $t (not run)")
  if [[ $line == PASS* ]]; then
    pass=$((pass + 1))
  elif [[ -f $known ]] && grep -qx "$t" <(awk '{print $1}' "$known"); then
    line="XFAIL $t (known issue)"
    xfail=$((xfail + 1))
  else
    fail=$((fail + 1))
  fi
  echo "$line"
done
echo "$xfail known failures"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
