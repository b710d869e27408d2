# prints the reason and succeeds when dv/tests/known_issues.txt lists "test|SUITE:TEST|reason"
KNOWN_ISSUES_FILE=${KNOWN_ISSUES_FILE:-$(dirname "${BASH_SOURCE[0]}")/../tests/known_issues.txt}

known_issue() {
  local suite=$1 test=$2
  [ -f "$KNOWN_ISSUES_FILE" ] || return 1
  awk -F'|' -v key="$suite:$test" '
    /^[[:space:]]*#/ { next }
    $1 == "test" && $2 == key { print $3; found = 1; exit }
    END { exit !found }' "$KNOWN_ISSUES_FILE"
}
