#!/usr/bin/env bash
set -euo pipefail

missing=0
for file in rtl/*.sv rtl/macros/*.sv; do
  [ -e "$file" ] || continue
  if ! grep -qxF "$file" rtl/*.f; then
    echo "filelist-check: $file is in no rtl/*.f list" >&2
    missing=1
  fi
done
exit "$missing"
