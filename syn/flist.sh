#!/usr/bin/env bash
# Expand a -F file list into absolute source paths, in order
expand() {
  local list=$1 dir
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r entry rest; do
    case "$entry" in
      ""|//*|\#*) ;;
      -F) expand "$dir/$rest" ;;
      -*) ;;
      *) echo "$dir/$entry" ;;
    esac
  done <"$list"
}
expand "$1"
