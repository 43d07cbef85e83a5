#!/usr/bin/env bash
# Expands a Verilator-style file list (nested -f lines, one file per line) into absolute paths,
# one per line, for the synthesis flow. Usage: syn/filelist.sh <project root> <file list>
set -eu
root=$1
expand() {
  local line
  while read -r line; do
    case "$line" in
      '' | '//'* | '#'*) ;;
      -f\ *) expand "$root/${line#-f }" ;;
      +* | -*) ;;
      *) echo "$root/$line" ;;
    esac
  done <"$1"
}
expand "$root/$2"
