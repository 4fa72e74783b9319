#!/usr/bin/env bash
# Run the mutants of the units that are due against their tests, each on its own copy.
set -u
out=${1:-build/mutants}
jobs=${2:-2}
root=${DSY_ROOT:?}
table=$root/dv/mutants/mutants.tsv
due=$root/dv/mutants/due.txt
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$out"
[ -f "$table" ] || { echo "no mutant table"; exit 1; }
[ -f "$due" ] || { echo "no list of units due"; exit 1; }

run_one() {
  local id=$1 unit=$2 test=$3
  local copy=$out/$id
  python3 "$DSY_ROOT/scripts/mutants.py" apply "$id" "$copy" > "$out/$id.apply.log" 2>&1
  case $? in
    0) ;;
    3) echo "GONE $id $unit"; return ;;
    *) echo "ERROR $id $unit (apply)"; return ;;
  esac
  local bench=$test
  local top=tb_$bench
  local dir=dv/unit/$bench
  [ "$bench" = top ] && dir=dv/top
  (cd "$copy" && DSY_ROOT=$copy verilator --binary --timing --assert --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 -f "$dir/tb.f" --top-module "$top" -Mdir "$copy/obj" \
      > "$out/$id.build.log" 2>&1)
  if [ ! -x "$copy/obj/V$top" ]; then
    echo "NOBUILD $id $unit"; rm -rf "$copy"; return
  fi
  # Every test of the bench runs; the first failure kills the mutant
  local verdict=SURVIVED
  local known
  known=$(grep -o '`[a-z_0-9]*/[A-Za-z_0-9]*@[0-9]*`' "$DSY_ROOT/KNOWN_ISSUES.md" 2>/dev/null | tr -d '`')
  while read -r b name seed args; do
    if echo "$known" | grep -qx "$b/$name@$seed"; then continue; fi
    (cd "$copy" && DSY_ROOT=$copy timeout 600 "$copy/obj/V$top" +test="$name" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 $args > "$out/$id.run.log" 2>&1)
    local rc=$?
    if [ $rc -eq 124 ]; then
      verdict=TIMEOUT; break
    elif [ $rc -ne 0 ] || ! grep -q '^PASS' "$out/$id.run.log"; then
      verdict="KILLED $name@$seed"; break
    fi
  done < <(grep -v '^\s*#' "$copy/$dir/tests.list" | grep -v '^\s*$')
  case $verdict in
    KILLED*) echo "KILLED $id $unit by ${verdict#KILLED }" ;;
    *) echo "$verdict $id $unit" ;;
  esac
  rm -rf "$copy"
}
export -f run_one
export out

grep '^M' "$table" | while IFS=$'\t' read -r id unit file line class old new test; do
  if grep -qx "$unit" "$due"; then echo "$id $unit $test"; fi
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | sort | tee "$out/results.txt"

killed=$(grep -c '^KILLED' "$out/results.txt")
survived=0
while read -r verdict id rest; do
  if [ "$verdict" = SURVIVED ] || [ "$verdict" = TIMEOUT ] || [ "$verdict" = ERROR ]; then
    if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
      echo "waived $id: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
    else
      survived=$((survived + 1))
    fi
  fi
done < "$out/results.txt"
echo "mutants: $killed killed, $survived not killed"
[ "$survived" -eq 0 ]
