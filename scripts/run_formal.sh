#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/, several at a time
set -u
out=$(realpath -m "${1:-build/formal}")
jobs=${2:-$(nproc)}
root=${DSY_ROOT:?}
limit=${FORMAL_TIMEOUT:-600}
export TMPDIR=/tmp

for tool in sby yosys yosys-abc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "formal: missing tool $tool"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out"
: > "$out/costs.txt"

# Mutant proofs compare the tree with a mutated copy, so make mutants runs them
mapfile -t proofs < <(cd "$root" && ls formal/*/*.sby 2> /dev/null | grep -v '^formal/mutants/' | sort)
[ ${#proofs[@]} -gt 0 ] || { echo "formal: no proofs found"; exit 1; }
[ "$jobs" -ge 1 ] || jobs=1

# One proof: its verdict, wall and CPU seconds go to NAME.result, which a
# missing or unparsed log leaves without a verdict
run_one() {
  local sby=$1 out=$2 root=$3 limit=$4
  local name dir log verdict rc
  local TIMEFORMAT='%R %U %S'
  name=$(basename "$(dirname "$sby")")_$(basename "$sby" .sby)
  dir=$root/$(dirname "$sby")
  log=$out/$name.log
  { time (cd "$dir" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby")" > "$log" 2>&1); } \
    2> "$out/$name.time"
  rc=$?
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  [ $rc -eq 124 ] && verdict=TIMEOUT
  echo "${verdict:-NONE} $(tail -n 1 "$out/$name.time" | awk '{printf "%.0f %.0f", $1, $2 + $3}')" \
    > "$out/$name.result"
}
export -f run_one

# Longest first, by the CPU seconds in dv/costs.txt; a proof not listed there goes first
costs=$root/dv/costs.txt
[ -f "$costs" ] || costs=/dev/null
printf '%s\n' "${proofs[@]}" |
  awk 'FILENAME == ARGV[1] { if ($1 !~ /^#/) cost[$1] = $2; next }
       { n = split($1, part, "/"); key = "formal:" part[n - 1] "_" part[n]; sub(/\.sby$/, "", key)
         print ((key in cost) ? cost[key] : 1e9), NR, $1 }' "$costs" - |
  sort -k1,1gr -k2,2n | cut -d' ' -f3 |
  xargs -P "$jobs" -I{} bash -c 'run_one "$1" "$2" "$3" "$4"' _ {} "$out" "$root" "$limit"

# Report in file order, with the kind of proof each file asks for
pass=0
fail=0
undecided=0
for sby in "${proofs[@]}"; do
  name=$(basename "$(dirname "$sby")")_$(basename "$sby" .sby)
  mode=$(awk '$1 == "mode" {print $2}' "$root/$sby")
  depth=$(awk '$1 == "depth" {print $2}' "$root/$sby")
  case $mode in
    bmc) kind="bounded, depth $depth" ;;
    prove) kind="unbounded" ;;
    *) kind="mode ${mode:-unknown}" ;;
  esac
  read -r verdict secs cpu < "$out/$name.result" 2> /dev/null || { verdict=NONE; secs=0; cpu=0; }
  echo "formal:$name ${cpu:-0}" >> "$out/costs.txt"
  case $verdict in
    PASS)
      result=proved
      pass=$((pass + 1))
      ;;
    FAIL)
      result="FAILED, counterexample in $out/$name"
      fail=$((fail + 1))
      ;;
    TIMEOUT)
      result="UNDECIDED, time-out after $limit s"
      undecided=$((undecided + 1))
      ;;
    *)
      result="UNDECIDED, sby ended with ${verdict} (see $out/$name.log)"
      undecided=$((undecided + 1))
      ;;
  esac
  printf 'formal %-28s %-20s %-8s %4s s, cpu %4s s\n' "$name" "$kind" "$result" "$secs" "${cpu:-0}"
done
awk '{ t += $2 } END { printf "time: %d proofs %.0f s cpu\n", NR, t }' "$out/costs.txt"

echo "formal: ${#proofs[@]} proofs, $pass proved, $fail failed, $undecided undecided ($jobs at a time)"
[ $((fail + undecided)) -eq 0 ]
