#!/usr/bin/env bash
# ============================================================================
# mutants.sh
# Draw one-line RTL faults once, then run each against its test
# ============================================================================
# These are deliberate test bugs. Each is applied to a copy of the RTL in the
# build folder, never to the product.
set -u
table=dv/mutants/mutants.tsv
build=${BUILD:-build}/mutants

# unit folder -> class and the test that must catch its faults
unit_class() {
  case $1 in
    frontend|update|csr|common) echo control ;;
    *) echo data ;;
  esac
}

# fixed operator list, tried in this order on a drawn line
mutate() {
  local line=$1
  local -a from=('==' '!=' '&&' '||' "1'b1" "1'b0" "'1" ' + 1' ' - 1' '~' '!')
  local -a to=('!=' '==' '||' '&&' "1'b0" "1'b1" "'0" ' + 2' ' + 1' '' '')
  local i
  for i in "${!from[@]}"; do
    if [[ ${from[$i]} == '!' && $line =~ '!=' ]]; then continue; fi
    if [[ $line == *"${from[$i]}"* ]]; then
      local new=${line/"${from[$i]}"/"${to[$i]}"}
      printf '%s' "$new"
      return 0
    fi
  done
  return 1
}

draw() {
  local count=$1 seed=$2
  [[ -f $table ]] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
  local next
  next=$(($(wc -l < "$table")))
  local cls
  for cls in control data; do
    local candidates=()
    local f
    for f in rtl/*/*.sv; do
      local unit
      unit=$(basename "$(dirname "$f")")
      [[ $unit == pkg || $unit == top || $unit == include ]] && continue
      [[ $(unit_class "$unit") == "$cls" ]] || continue
      candidates+=("$f")
    done
    grep -nH -E "==|!=|&&|\|\||1'b[01]|'1| \+ 1| - 1|~|!" "${candidates[@]}" \
      | grep -vE '^\S+:[0-9]+:\s*(//|`MACL|logic|input|output|parameter|localparam|typedef)' \
      | shuf -n "$((count / 2))" --random-source=<(yes "$seed") \
      | while IFS= read -r hit; do
          local file=${hit%%:*}
          local rest=${hit#*:}
          local lineno=${rest%%:*}
          local text=${rest#*:}
          local new
          new=$(mutate "$text") || continue
          printf '%s\t%s\t%s\t%s\t%s\t%s\n' "m$next" "$file" "$lineno" "$text" "$new" \
            "$(grep -m1 "^$(basename "$(dirname "$file")")" dv/mutants/tests.txt | awk '{print $2}')" >> "$table"
          next=$((next + 1))
        done
  done
}

run() {
  local killed=0 survived=0 broken=0
  mkdir -p "$build"
  tail -n +2 "$table" | while IFS=$'\t' read -r id file lineno old new test; do
    local copy=$build/$id
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl dv Makefile "$copy"/
    if [[ $(sed -n "${lineno}p" "$copy/$file") != "$old" ]]; then
      echo "GONE $id $file:$lineno"
      continue
    fi
    NEW="$new" awk -v n="$lineno" 'NR == n {print ENVIRON["NEW"]; next} {print}' \
      "$file" > "$copy/$file"
    local bench=${test%%:*}
    if ! make -C "$copy" --no-print-directory BUILD=build "bench-$bench" > "$copy/build.log" 2>&1; then
      echo "BROKEN $id (does not build)"
      continue
    fi
    if make -C "$copy" --no-print-directory BUILD=build test TESTS_FILTER="^$test\$" > "$copy/test.log" 2>&1; then
      echo "SURVIVED $id $file:$lineno $test"
    else
      echo "KILLED $id $file:$lineno $test"
    fi
  done | tee "$build/summary.txt"
  killed=$(grep -c '^KILLED' "$build/summary.txt")
  survived=$(grep -c '^SURVIVED' "$build/summary.txt")
  echo "$killed passed, $survived failed"
  [[ $survived -eq 0 ]]
}

case ${1:-run} in
  draw) draw "${2:-30}" "${3:-20261220}" ;;
  run) run ;;
  *) echo "usage: $0 draw [count] [seed] | run" ; exit 2 ;;
esac
