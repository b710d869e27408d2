#!/usr/bin/env bash
set -u
binary=$1
list=$2
logs=$3
jobs=${4:-8}
suite=tb
here=$(dirname "${BASH_SOURCE[0]}")
source "$here/known_issues.sh"

mkdir -p "$logs"
rm -f "$logs"/*.log "$logs/.failed"

# with FAIL_FAST set, no test starts after a failure outside the known issues
run_one() {
  local binary=$1 logs=$2 name=$3 seed=$4 limit=${5:-900}
  local log="$logs/$name.$seed.log"
  [ -n "${FAIL_FAST:-}" ] && [ -e "$logs/.failed" ] && return 0
  local start=$SECONDS
  timeout "$limit" "$binary" +test="$name" +seed="$seed" +verilator+rand+reset+2 > "$log" 2>&1
  local status=$?
  [ $status -eq 124 ] && echo "RESULT $name seed=$seed FAIL wall-clock time-out after ${limit}s" >> "$log"
  echo "TIME $name seed=$seed $((SECONDS - start))s" >> "$log"
  if ! grep -q "^RESULT $name seed=$seed PASS" "$log" && ! known_issue "$suite" "$name" > /dev/null; then
    touch "$logs/.failed"
  fi
}
export -f run_one known_issue
export suite KNOWN_ISSUES_FILE

# TEST_ONLY keeps the lines of one test name, for a mutant that names its test
tests=$(grep -v '^[[:space:]]*\(#\|$\)' "$list" | awk -v only="${TEST_ONLY:-}" 'only == "" || $1 == only')
if [ -z "$tests" ]; then
  echo "no test named ${TEST_ONLY:-} in $list"
  [ -n "${RESULT_FILE:-}" ] && echo "0 passed, 1 failed" > "$RESULT_FILE"
  exit 1
fi

# longest first by the recorded times of this list, so that no long test starts last; a test without a
# time starts first. A mutant run (FAIL_FAST) keeps the list order, because the short tests at its head
# find most faults and no test starts after the first failure.
order=$tests
times=${TEST_TIMES:-$here/test_times.txt}
if [ -z "${FAIL_FAST:-}" ] && [ -f "$times" ]; then
  table=$(basename "$list" .txt)
  order=$(awk -v table="${table#tests_}" '
    NR == FNR { if ($1 == table) seconds[$2 " " $3] = $4; next }
    { key = $1 " " $2; printf "%s\t%d\t%s\n", (key in seconds) ? seconds[key] : 1e9, FNR, $0 }' \
    "$times" - <<< "$tests" | sort -t $'\t' -k1,1gr -k2,2n | cut -f3-)
fi

echo "$order" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "${4:-}"' "$binary" "$logs"

passed=0
failed=0
skipped=0
while read -r name seed _; do
  log="$logs/$name.$seed.log"
  if [ -n "${FAIL_FAST:-}" ] && [ ! -e "$log" ]; then
    skipped=$((skipped + 1))
    echo "SKIP   $name seed=$seed (not started after a failure)"
    continue
  fi
  line=$(grep -m1 "^RESULT $name seed=$seed " "$log" 2>/dev/null)
  time=$(grep -m1 "^TIME " "$log" 2>/dev/null | awk '{print $4}')
  if [ -z "$line" ]; then
    line="RESULT $name seed=$seed FAIL no result line (crash), see $log"
  fi
  if [[ $line == *" PASS "* ]]; then
    passed=$((passed + 1))
    if reason=$(known_issue "$suite" "$name"); then
      echo "PASS   $name seed=$seed $time (listed as a known issue: $reason)"
    else
      echo "PASS   $name seed=$seed $time"
    fi
  elif reason=$(known_issue "$suite" "$name"); then
    echo "KNOWN  $name seed=$seed $time ${line#*FAIL } (known issue: $reason)"
  else
    failed=$((failed + 1))
    echo "FAIL   $name seed=$seed $time ${line#*FAIL }"
  fi
done <<< "$tests"

summary="$passed passed, $failed failed"
[ "$skipped" -gt 0 ] && echo "$skipped not started"
echo "$summary"
[ -n "${RESULT_FILE:-}" ] && echo "$summary" > "$RESULT_FILE"
[ "$failed" -eq 0 ]
