#!/usr/bin/env bash
# =============================================================================
# flatten_filelist.sh : expands nested .f lists, leaving out checker files
# =============================================================================
# Usage: flatten_filelist.sh LIST.f > flat.f
set -eu
expand() {
  while read -r line; do
    case "$line" in
      "" | "#"* | "//"*) ;;
      "-f "*) expand "${line#-f }" ;;
      rtl/checkers/*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}
expand "$1"
