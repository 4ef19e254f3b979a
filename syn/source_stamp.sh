#!/bin/bash
# The sources that a netlist is built from: source_stamp.sh FILELIST
# Prints the RTL commit and one hash over every source, setting and synthesis script. A netlist
# is current only where its stamp's hash equals the hash of the present tree.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
filelist=$(realpath "$1")
cd "$root"

files=$( {
  sed -e 's@//.*@@' "$filelist" | tr -s ' \t' '\n\n' | grep -E '\.(sv|svh|v)$' || true
  ls rtl/*.svh 2> /dev/null || true
  echo syn/config.mk syn/shn_hnf.sdc syn/units.py | tr ' ' '\n'
  ls tools/synth* 2> /dev/null
} | sort -u)
for file in $files; do
  [[ -f $file ]] || { echo "source_stamp: $file is missing" >&2; exit 1; }
done

commit=$(git rev-parse --short=12 HEAD 2> /dev/null || echo none)
# shellcheck disable=SC2086
if [[ $commit != none && -n $(git status --porcelain -- $files "$filelist" 2> /dev/null) ]]; then
  commit="$commit with local changes"
fi
echo "commit $commit"
# shellcheck disable=SC2086
echo "sources $( (sha256sum $files; sha256sum < "$filelist") | sha256sum | cut -d' ' -f1)"
