#!/usr/bin/env bash
# Merge the coverage data of every passing test and check the goals
set -u
out=${1:-build/coverage}
tests=${2:-build/test}
jobs=${3:-2}
root=${DSY_ROOT:?}
cd "$root"

# The suite's own builds carry the counters, so a missing run is made here
if [ ! -s "$tests/results.txt" ] || [ -z "$(ls "$tests/cov" 2>/dev/null)" ]; then
  scripts/run_tests.sh "$tests" "$jobs"
fi

rm -rf "$out"
mkdir -p "$out"
command -v verilator_coverage > /dev/null || { echo "coverage: FAIL verilator_coverage not found"; exit 1; }

# Failing tests count for nothing
data=()
while read -r verdict id rest; do
  [ "$verdict" = PASS ] || continue
  file="$tests/cov/${id//[\/@]/_}.dat"
  if [ ! -s "$file" ]; then
    echo "coverage: FAIL passing test $id left no coverage data"; exit 1
  fi
  data+=("$file")
done < "$tests/results.txt"
grep '^FAIL ' "$tests/results.txt" | sed 's/^FAIL \([^ ]*\).*/coverage: not counted, failed: \1/'
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: FAIL no passing test"; exit 1
fi
echo "coverage: merging ${#data[@]} tests"

verilator_coverage --write "$out/merged.dat" "${data[@]}" || { echo "coverage: FAIL merge"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log" 2>&1

python3 scripts/coverage_report.py "$out/merged.dat" --root "$root" \
  --exclusions dv/coverage/exclusions.txt --plan doc/test_plan.rst --known KNOWN_ISSUES.md \
  --missed "$out/missed.txt" | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
