#!/usr/bin/env bash
# Usage: files.sh LIST. Prints the absolute path of every source in LIST and its nested -f lists.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

expand() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) expand < "$root/${line#-f }" ;;
      "") ;;
      *) echo "$root/$line" ;;
    esac
  done
}

expand < "$root/$1"
