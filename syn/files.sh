#!/usr/bin/env bash
# ============================================================================
# files.sh : source files of a file list, nested lists expanded
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# Paths in the lists are relative to the repository root
expand() {
  local first rest
  while read -r first rest; do
    case ${first} in
      '' | '#'* | '//'* | +*) ;;
      -f | -F) expand "${root}/${rest}" ;;
      *) echo "${root}/${first}" ;;
    esac
  done < "$1"
}

expand "${1:?usage: syn/files.sh <file list>}"
