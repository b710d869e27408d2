#!/usr/bin/env bash
# expands a Verilog file list, with nested -F lists, into absolute source paths
set -euo pipefail
expand() {
  local list=$1 dir
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r first second; do
    case "$first" in
      ''|'//'*|'#'*) ;;
      -F) expand "$dir/$second" ;;
      *) echo "$dir/$first" ;;
    esac
  done < "$list"
}
expand "$1" | tr '\n' ' '
