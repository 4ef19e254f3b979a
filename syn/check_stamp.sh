#!/bin/bash
# Whether a netlist folder was built from the present sources: check_stamp.sh DIR FILELIST
# Prints both stamps' commits and fails where the stamp is missing or its sources differ.
set -euo pipefail
dir=$1
present=$("$(dirname "$0")/source_stamp.sh" "$2")
if [[ ! -f $dir/stamp.txt ]]; then
  echo "stale netlist: $dir has no stamp.txt, so its sources are unknown (present: ${present%%$'\n'*})"
  exit 1
fi
built=$(cat "$dir/stamp.txt")
if [[ $(grep '^sources ' <<< "$built") != "$(grep '^sources ' <<< "$present")" ]]; then
  echo "stale netlist: $dir was built from $(head -n 1 <<< "$built"), and the present sources differ ($(head -n 1 <<< "$present"))"
  exit 1
fi
echo "netlist of $(head -n 1 <<< "$built"), the present sources"
