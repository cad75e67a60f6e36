#!/usr/bin/env bash
# Proves mutant rows equivalent with the Yosys equivalence passes, one script per row in mutants/equiv/ID/.
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  for script in mutants/equiv/*/*.ys; do
    ids+=("$(basename "$(dirname "$script")")")
  done
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "equiv: no scripts under mutants/equiv"
  exit 1
fi

failed=0
for id in "${ids[@]}"; do
  script="mutants/equiv/$id/$id.ys"
  work="build/equiv/$id"
  if [ ! -f "$script" ]; then
    echo "equiv $id: $script is missing"
    failed=1
    continue
  fi

  # MUTATED COPY
  if ! scripts/mutant_run.py --apply "$id" --out "$work"
  then
    echo "equiv $id: mutation not applied"
    failed=1
    continue
  fi

  # MACROS AS BLACKBOXES
  : > "$work/macros.ys"
  for model in rtl/macros/*.sv; do
    lib="$FLOW_HOME/platforms/asap7/lib/NLDM/$(basename "$model" .sv).lib"
    if [ ! -f "$lib" ]; then
      echo "equiv $id: $lib is missing"
      failed=1
      continue 2
    fi
    echo "read_liberty -lib $lib" >> "$work/macros.ys"
  done

  if yosys -q -l "$work/equiv.log" "$script" > "$work/yosys.out" 2>&1; then
    echo "equiv $id: PASS, equivalent"
  else
    echo "equiv $id: FAIL, see $work/equiv.log"
    failed=1
  fi
done
exit $failed
