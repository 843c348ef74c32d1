#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Build benches, run bench:test:seed triples, count results
# ============================================================================
set -u
build=${BUILD:-build}
jobs=${JOBS:-4}

# ----------------------------------------------------------------------------
# One test, started by make once its bench is built
# ----------------------------------------------------------------------------
if [[ ${1:-} == --run ]]; then
  IFS=: read -r bench test seed <<< "$2"
  log="$build/logs/${bench}_${test}_${seed}.log"
  cov="$build/coverage/${bench}_${test}_${seed}.dat"
  top=$(make --no-print-directory -s print-top-"$bench")
  bin="$build/sim/$bench/V$top"
  rm -f "$cov" "$log.status"
  if [[ ! -x $bin ]]; then
    echo "FAIL $2 (no binary)" > "$log.status"
    exit 0
  fi
  start=$(date +%s)
  timeout 900 "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 +TEST="$test" +SEED="$seed" \
    +verilator+coverage+file+"$cov" > "$log" 2>&1
  rc=$?
  echo "run time $(($(date +%s) - start)) s" >> "$log"
  if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$log" && ! grep -qE "^TEST FAILED|%Error|Assertion failed" "$log"; then
    echo "PASS $2" > "$log.status"
  else
    echo "FAIL $2 (rc $rc, see $log)" > "$log.status"
  fi
  exit 0
fi

# ----------------------------------------------------------------------------
# Selected tests, through one make
# ----------------------------------------------------------------------------
filter=$1
shift
mkdir -p "$build/logs" "$build/coverage"

selected=()
for t in "$@"; do
  [[ $t =~ $filter ]] && selected+=("$t")
done
for t in "${selected[@]}"; do
  IFS=: read -r bench test seed <<< "$t"
  rm -f "$build/logs/${bench}_${test}_${seed}.log.status"
done

# The benches with the longest builds and test lists start first. Every
# compile and every test takes its slot from the one make, which runs each
# test as soon as its own bench is built. Inside a parallel make, such as the
# one of .ci/run, that make shares the slots of the outer jobserver.
first="upd sig top engine_med top_macro upd_small"
parallel=(-j"$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && parallel=()
targets=()
for bench in $first ""; do
  for t in "${selected[@]}"; do
    b=${t%%:*}
    if [[ $b == "$bench" || (-z $bench && " $first " != *" $b "*) ]]; then
      targets+=("run-${t//:/.}")
    fi
  done
done

start=$(date +%s)
if [[ ${#targets[@]} -gt 0 ]]; then
  make --no-print-directory -k "${parallel[@]}" BUILD="$build" JOBS="$jobs" "${targets[@]}" \
    > "$build/logs/make.log" 2>&1
fi
echo "builds and runs took $(($(date +%s) - start)) s"

for bench in $(printf '%s\n' "${selected[@]}" | cut -d: -f1 | sort -u); do
  top=$(make --no-print-directory -s print-top-"$bench")
  if [[ -x "$build/sim/$bench/V$top" ]]; then
    echo "built $bench"
  else
    echo "build of $bench failed"
    tail -20 "$build/sim/$bench/build.log" 2> /dev/null
  fi
done

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
# known failures are listed in the README and do not fail the run
known=dv/known_failures.txt
pass=0
fail=0
xfail=0
for t in "${selected[@]}"; do
  IFS=: read -r bench test seed <<< "$t"
  st="$build/logs/${bench}_${test}_${seed}.log.status"
  line=$(cat "$st" 2> /dev/null || echo "FAIL $t (not run)")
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
