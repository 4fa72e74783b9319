#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/; an undecided or failed proof fails the run.
set -u
out=${1:-build/formal}
root=${DSY_ROOT:?}
mkdir -p "$out"
export TMPDIR=/tmp
status=0
found=0
for sby in "$root"/formal/*/*.sby; do
  [ -f "$sby" ] || continue
  found=1
  name=$(basename "$(dirname "$sby")")_$(basename "$sby" .sby)
  dir=$(dirname "$sby")
  if (cd "$dir" && timeout 1800 sby -f -d "$out/$name" "$(basename "$sby")" > "$out/$name.log" 2>&1) &&
      grep -q 'DONE (PASS' "$out/$name.log"; then
    echo "formal $name: PASS $(grep -m 1 -o 'DONE (PASS[^)]*)' "$out/$name.log")"
  else
    echo "formal $name: FAILED or undecided (see $out/$name.log)"
    grep -m 3 -E 'Assert|FAIL|ERROR|UNKNOWN' "$out/$name.log" | sed 's/^/    /'
    status=1
  fi
done
[ $found -eq 1 ] || { echo "no proofs found"; exit 1; }
exit $status
