#!/usr/bin/env bash
# Run the mutants of the units that are due, each on its own copy, against the test or proof in its row.
# Usage: run_mutants.sh <out dir> <job slots>; MUTANTS="M02 M05" runs only those rows.
set -u
out=$(realpath -m "${1:-build/mutants}")
jobs=${2:-$(nproc)}
root=${DSY_ROOT:?}
table=$root/dv/mutants/mutants.tsv
due=$root/dv/mutants/due.txt
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$out/time"
[ -f "$table" ] || { echo "no mutant table"; exit 1; }
[ -f "$due" ] || { echo "no list of units due"; exit 1; }
export TMPDIR=/tmp

# The flags of make test, so the runtime library comes from the compiler cache
# that make test filled. Every copy builds from its own root with relative
# paths, so no generated file names the folder of its copy.
vflags="-f dv/verilator.f"
if [ "${DSY_COVERAGE:-1}" = 1 ]; then
  vflags="$vflags --coverage-line --coverage-user dv/coverage/coverage.vlt"
fi
command -v ccache > /dev/null && export OBJCACHE=ccache

# Compile options of a bench, as in make test. A bench that three or more rows
# rebuild keeps its modules apart and leaves out the dataflow temporaries, whose
# names are numbered across the design. Then a copy recompiles only the files of
# the mutated module, and the rest come from the compiler cache.
bench_copt() {
  case $1 in
    top* | hnq) echo "--output-groups 0 -MAKEFLAGS -f$root/dv/verilator_opt.mk" ;;
    *) echo "-CFLAGS -O0" ;;
  esac
  if grep -qx "$1" "$out/shared.txt" 2> /dev/null; then
    echo "-fno-inline -fno-dfg"
  fi
}

# A row, timed: its wall and CPU seconds go to time/<id>.txt
run_one() {
  local id=$1
  local verdict
  local TIMEFORMAT='%R %U %S'
  { time run_row "$@" > "$out/$id.verdict" 2>&3 3>&-; } 3>&2 2> "$out/time/$id.raw"
  tail -n 1 "$out/time/$id.raw" | awk -v id="$id" '{printf "%s %.1f %.1f\n", id, $1, $2 + $3}' \
    > "$out/time/$id.txt"
  rm -f "$out/time/$id.raw"
  verdict=$(cat "$out/$id.verdict")
  echo "$verdict $(awk '{printf "(%.0f s, cpu %.0f s)", $2, $3}' "$out/time/$id.txt")"
}

# The test column holds bench/test@seed, eqy:<file> or sby:<file> for a proof of
# equivalence, or a bench name, which runs every test of that bench until one fails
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
  local copt
  read -ra copt <<< "$(bench_copt "$bench" | tr '\n' ' ')"
  (cd "$copy" && DSY_ROOT=. verilator $vflags "${copt[@]}" -f "$dir/tb.f" --top-module "$top" -Mdir obj \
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
export -f run_one run_row bench_copt
export out vflags root

# Waived rows are not run, and a row of a unit that is not due is listed but not run
start=$(date +%s)
: > "$out/skipped.txt"
: > "$out/rows_due.txt"
grep '^M' "$table" | while IFS=$'\t' read -r id unit file line class old new test; do
  if [ -n "${MUTANTS:-}" ] && ! echo " $MUTANTS " | grep -q " $id "; then continue; fi
  if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "WAIVED $id $unit: $(grep "^$id"$'\t' "$waivers" | cut -f2)" >> "$out/skipped.txt"
  elif ! grep -qx "$unit" "$due"; then
    echo "NOTDUE $id $unit" >> "$out/skipped.txt"
  else
    echo "$id $unit $test" >> "$out/rows_due.txt"
  fi
done

# Benches that three or more rows rebuild share their unchanged files
awk '$3 !~ /^(eqy|sby):/ { split($3, name, "/"); n[name[1]]++ }
     END { for (b in n) if (n[b] >= 3) print b }' "$out/rows_due.txt" > "$out/shared.txt"

# Longest first, by the CPU seconds in dv/costs.txt; a row not listed there goes first.
# One make runs the rows, so each build's compiles share its job slots. The other
# rows of a shared bench wait for its first, which fills the compiler cache.
costs=$root/dv/costs.txt
[ -f "$costs" ] || costs=/dev/null
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  declare -A first
  awk 'FILENAME == ARGV[1] { if ($1 !~ /^#/) cost[$1] = $2; next }
       { print (($1 in cost) ? cost[$1] : 1e9), NR, $0 }' "$costs" "$out/rows_due.txt" |
    sort -k1,1gr -k2,2n | cut -d' ' -f3- |
    while read -r id unit test; do
      bench=${test%%/*}
      after=
      if grep -qx "$bench" "$out/shared.txt"; then
        if [ -n "${first[$bench]:-}" ]; then after=" | ${first[$bench]}"; else first[$bench]=$id; fi
      fi
      printf 'all: %s\n%s:%s\n\t+@run_one %q %q %q\n' "$id" "$id" "$after" "$id" "$unit" "$test"
    done
} > "$out/jobs.mk"
make --no-print-directory -k -j "$jobs" -f "$out/jobs.mk" all > "$out/results.txt"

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
  "$(( $(date +%s) - start )) s at $jobs job slots"
cat "$out"/time/*.txt 2> /dev/null | awk '{print $1, $3}' | sort -k2,2gr > "$out/costs.txt"
awk '{ t += $2 } END { printf "time: %d rows %.0f s cpu\n", NR, t }' "$out/costs.txt"

# At most two waivers, and every row of a due unit killed or proved
ok=1
[ "$waived" -le 2 ] || { echo "mutants: more than two rows waived"; ok=0; }
[ "$failed" -eq 0 ] || ok=0
[ "$rows" -gt 0 ] || ok=0
[ $ok -eq 1 ]
