#!/usr/bin/env bash
# Run the mutants of the units that are due, each on its own copy, against the test or proof in its row.
# Usage: run_mutants.sh <out dir> <rows at a time>; MUTANTS="M02 M05" runs only those rows.
set -u
out=$(realpath -m "${1:-build/mutants}")
jobs=${2:-2}
root=${DSY_ROOT:?}
table=$root/dv/mutants/mutants.tsv
due=$root/dv/mutants/due.txt
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$out"
[ -f "$table" ] || { echo "no mutant table"; exit 1; }
[ -f "$due" ] || { echo "no list of units due"; exit 1; }
export TMPDIR=/tmp

# The test column holds bench/test@seed, eqy:<file> or sby:<file> for a proof of
# equivalence, or a bench name, which runs every test of that bench until one fails
run_one() {
  local id=$1
  local start verdict
  start=$(date +%s)
  verdict=$(run_row "$@")
  echo "$verdict ($(( $(date +%s) - start )) s)" | tee "$out/$id.verdict"
}

run_row() {
  local id=$1 unit=$2 test=$3
  local copy=$out/$id
  python3 "$DSY_ROOT/scripts/mutants.py" apply "$id" "$copy" > "$out/$id.apply.log" 2>&1
  case $? in
    0) ;;
    3) echo "GONE $id $unit"; rm -rf "$copy"; return ;;
    *) echo "ERROR $id $unit (apply)"; rm -rf "$copy"; return ;;
  esac

  # Proof of equivalence, by eqy or by a miter in SymbiYosys: the tree is gold, the copy is gate
  local tool=${test%%:*}
  if [ "$tool" = eqy ] || [ "$tool" = sby ]; then
    local proof=${test#*:}
    local log=$out/$id.$tool.log
    ln -sfn "$DSY_ROOT" "$copy/gold"
    ln -sfn . "$copy/gate"
    local run=(eqy -j 2)
    [ "$tool" = sby ] && run=(sby)
    if (cd "$copy" && timeout 1800 "${run[@]}" -f -d "$tool" "$DSY_ROOT/$proof" > "$log" 2>&1) &&
        grep -q 'DONE (PASS, rc=0)' "$log"; then
      echo "EQUIVALENT $id $unit by $proof"
    else
      echo "UNPROVED $id $unit ($proof, see $log)"
    fi
    rm -rf "$copy"; return
  fi

  local bench=${test%%/*}
  local only=
  [ "$bench" != "$test" ] && only=${test#*/}
  local top=tb_$bench
  local dir=dv/unit/$bench
  [ "$bench" = top ] && dir=dv/top
  (cd "$copy" && DSY_ROOT=$copy verilator --binary --timing --assert --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 -f "$dir/tb.f" --top-module "$top" -Mdir "$copy/obj" \
      > "$out/$id.build.log" 2>&1)
  if [ ! -x "$copy/obj/V$top" ]; then
    echo "NOBUILD $id $unit"; rm -rf "$copy"; return
  fi

  # A test listed as failing in KNOWN_ISSUES.md cannot kill a mutant
  local verdict=SURVIVED
  local known
  known=$(grep -o '`[a-z_0-9]*/[A-Za-z_0-9]*@[0-9]*`' "$DSY_ROOT/KNOWN_ISSUES.md" 2>/dev/null | tr -d '`')
  local ran=0
  while read -r b name seed args; do
    if [ -n "$only" ] && [ "$name@$seed" != "$only" ]; then continue; fi
    if echo "$known" | grep -qx "$b/$name@$seed"; then continue; fi
    ran=$((ran + 1))
    (cd "$copy" && DSY_ROOT=$copy timeout 600 "$copy/obj/V$top" +test="$name" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 $args > "$out/$id.run.log" 2>&1)
    local rc=$?
    if [ $rc -eq 124 ]; then
      verdict=TIMEOUT; break
    elif [ $rc -ne 0 ] || ! grep -q '^PASS' "$out/$id.run.log"; then
      verdict="KILLED $b/$name@$seed"; break
    fi
  done < <(grep -v '^\s*#' "$copy/$dir/tests.list" | grep -v '^\s*$')
  [ $ran -eq 0 ] && verdict="NOTEST"
  case $verdict in
    KILLED*) echo "KILLED $id $unit by ${verdict#KILLED }" ;;
    NOTEST) echo "NOTEST $id $unit ($test is not a runnable test)" ;;
    *) echo "$verdict $id $unit" ;;
  esac
  rm -rf "$copy"
}
export -f run_one run_row
export out

# Waived rows are not run, and a row of a unit that is not due is listed but not run
start=$(date +%s)
: > "$out/skipped.txt"
grep '^M' "$table" | while IFS=$'\t' read -r id unit file line class old new test; do
  if [ -n "${MUTANTS:-}" ] && ! echo " $MUTANTS " | grep -q " $id "; then continue; fi
  if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "WAIVED $id $unit: $(grep "^$id"$'\t' "$waivers" | cut -f2)" >> "$out/skipped.txt"
  elif ! grep -qx "$unit" "$due"; then
    echo "NOTDUE $id $unit" >> "$out/skipped.txt"
  else
    echo "$id $unit $test"
  fi
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ > "$out/results.txt"

# One line a row, in table order
sort -k2,2 "$out/results.txt" "$out/skipped.txt" > "$out/rows.txt"
cat "$out/rows.txt"
count() { grep -c "^$1 " "$out/rows.txt"; }
killed=$(count KILLED)
proved=$(count EQUIVALENT)
waived=$(count WAIVED)
notdue=$(count NOTDUE)
nobuild=$(count NOBUILD)
rows=$(wc -l < "$out/rows.txt")
failed=$((rows - killed - proved - waived - notdue))
echo "mutants: $rows rows, $killed killed, $proved proved equivalent, $waived waived," \
  "$nobuild did not build, $((failed - nobuild)) survived or not decided, $notdue not due," \
  "$(( $(date +%s) - start )) s"

# At most two waivers, and every row of a due unit killed or proved
ok=1
[ "$waived" -le 2 ] || { echo "mutants: more than two rows waived"; ok=0; }
[ "$failed" -eq 0 ] || ok=0
[ "$rows" -gt 0 ] || ok=0
[ $ok -eq 1 ]
