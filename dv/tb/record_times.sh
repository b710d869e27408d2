#!/usr/bin/env bash
# writes dv/tb/test_times.txt from the logs that make test leaves in $1 (build/tb unless given)
set -euo pipefail
cd "$(dirname "$0")/../.."
tb=${1:-build/tb}

record() {
  local list=$1 logs=$2
  grep -v '^[[:space:]]*\(#\|$\)' "dv/tb/tests_$list.txt" | while read -r name seed _; do
    seconds=$(awk -v key="$name" '$1 == "TIME" && $2 == key { sub(/s$/, "", $4); print $4 }' "$tb/$logs/$name.$seed.log")
    [ -n "$seconds" ] || { echo "no TIME line in $tb/$logs/$name.$seed.log" >&2; exit 1; }
    echo "$list $name $seed $seconds"
  done
}

{
  echo "# list name seed seconds: wall-clock seconds of each run in the logs of make test, written by"
  echo "# dv/tb/record_times.sh; run_tests.sh starts the longest first"
  record reduced logs
  record stats logs-stats
  record macros logs-macros
  record shipped logs-shipped
  record stats_shipped logs-stats-shipped
  record throughput logs-throughput
} > dv/tb/test_times.txt.new
mv dv/tb/test_times.txt.new dv/tb/test_times.txt
