#!/usr/bin/env bash
# Proves mutant rows equivalent, one script per row in mutants/equiv/ID/: a Yosys equivalence script
# (ID.ys) or a SymbiYosys miter proof (ID.sby) over a harness that holds both copies.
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
  proof="mutants/equiv/$id/$id.sby"
  work="build/equiv/$id"
  if [ ! -f "$script" ] && [ ! -f "$proof" ]; then
    echo "equiv $id: neither $script nor $proof exists"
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

  # MITER PROOF
  # The mutated module is renamed so that the harness can hold both copies.
  if [ -f "$proof" ]; then
    file=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' mutants/table.tsv)
    sed -E 's/^module (tul_[a-z0-9_]+)$/module \1_mutant/' "$work/$file" > "$work/mutant.sv"
    if ! grep -q '^module tul_[a-z0-9_]*_mutant$' "$work/mutant.sv"; then
      echo "equiv $id: no module to rename in $file"
      failed=1
      continue
    fi
    tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$proof" | grep -v '^\[' | grep -v '^$' || true)
    for task in ${tasks:-prove}; do
      dir="$PWD/$work/sby_$task"
      rm -rf "$dir"
      args=()
      [ "$task" != prove ] && args=("$task")
      if (cd "mutants/equiv/$id" && sby -f -d "$dir" "$id.sby" "${args[@]}" > "$dir.log" 2>&1) \
         && grep -q 'DONE (PASS' "$dir.log"; then
        echo "equiv $id $task: PASS"
      else
        echo "equiv $id $task: FAIL, see $dir.log"
        failed=1
      fi
    done
    continue
  fi

  # MACROS AS BLACKBOXES
  : > "$work/macros.ys"
  for model in rtl/macros/fakeram7_[0-9]*.sv; do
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
