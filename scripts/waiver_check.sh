#!/usr/bin/env bash
set -euo pipefail

bad=0
for file in "$@"; do
  while IFS= read -r line || [ -n "$line" ]; do
    case "$line" in
      ''|'`verilator_config'|//*) continue ;;
    esac
    reason=${line#*//}
    if [ "$reason" = "$line" ] || [ -z "${reason// /}" ]; then
      echo "waiver-check: $file: no reason after //: $line" >&2
      bad=1
    fi
  done < "$file"
done
exit "$bad"
