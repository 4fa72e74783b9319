#!/usr/bin/env bash
# Build every testbench once, run every listed test, and print the tally.
set -u
out=$(realpath -m "${1:-build/test}")
jobs=${2:-$(nproc)}
root=${DSY_ROOT:?}
mkdir -p "$out"
cd "$root"

vflags="-f $root/dv/verilator.f"

# Line, branch and cover-point counters in the same builds, for make coverage
if [ "${DSY_COVERAGE:-1}" = 1 ]; then
  vflags="$vflags --coverage-line --coverage-user $root/dv/coverage/coverage.vlt"
fi

# The runtime library and unchanged model files compile once across builds and mutant rows
command -v ccache > /dev/null && export OBJCACHE=ccache
rm -rf "$out/cov" "$out/time"
mkdir -p "$out/cov" "$out/time"

benches=()
for list in dv/top/tests.list dv/unit/*/tests.list; do
  [ -f "$list" ] && benches+=("$(dirname "$list")")
done
if [ ${#benches[@]} -eq 0 ]; then
  echo "no testbench found"; echo "0 passed, 1 failed"; exit 1
fi

# Builds: one per unit bench, and one per top-level configuration
: > "$out/builds.txt"
for dir in "${benches[@]}"; do
  name=$(basename "$dir")
  if [ "$name" = top ]; then
    echo "top $dir tb_top" >> "$out/builds.txt"
    if [ -f dv/top/configs.list ]; then
      grep -v '^\s*#' dv/top/configs.list | grep -v '^\s*$' | while read -r cfg gparams; do
        echo "top_$cfg $dir tb_top $gparams" >> "$out/builds.txt"
      done
    fi
  else
    echo "$name $dir tb_$name" >> "$out/builds.txt"
  fi
done

# Tests: bench test seed [plusargs]; top-level lines name their build, top or top_<config>
: > "$out/tests.txt"
for dir in "${benches[@]}"; do
  grep -v '^\s*#' "$dir/tests.list" | grep -v '^\s*$' | while read -r bench test seed args; do
    echo "$bench/$test@$seed $bench +test=$test +verilator+seed+$seed +verilator+rand+reset+2 ${args:-}"
  done >> "$out/tests.txt"
done

# One job, timed: wall and CPU seconds go to time/<job>.txt
timed() {
  local job=$1; shift
  local file=$out/time/${job//[\/@:]/_}
  local TIMEFORMAT='%R %U %S'
  local rc
  { time "$@" 2>&3 3>&-; } 3>&2 2> "$file.raw"
  rc=$?
  tail -n 1 "$file.raw" | awk -v job="$job" '{printf "%s %.1f %.1f\n", job, $1, $2 + $3}' > "$file.txt"
  rm -f "$file.raw"
  return $rc
}

job_time() {
  awk '{printf "%.1f s, cpu %.1f s", $2, $3}' "$out/time/${1//[\/@:]/_}.txt" 2> /dev/null
}

# Compile options of a bench. Unit benches with short tests compile without
# optimization, because at -Os the compile alone took up to seven times the CPU
# of the -O0 build and its tests. The top-level and ordering-queue benches run
# long tests, so their model code keeps -O1 and only their testbench coroutines
# compile without optimization (dv/verilator_opt.mk). That fragment picks the
# coroutine files by name, so Verilator must not group files there.
bench_copt() {
  case $1 in
    top* | hnq) echo "--output-groups 0 -MAKEFLAGS -f$root/dv/verilator_opt.mk" ;;
    *) echo "-CFLAGS -O0" ;;
  esac
}

# Build jobs leave -j to the enclosing make, so their compiles share its job slots
build_one() {
  local key=$1 dir=$2 top=$3; shift 3
  local mdir="$out/obj_$key"
  local copt
  read -ra copt <<< "$(bench_copt "$key")"
  if timed "build:$key" verilator $vflags "${copt[@]}" -f "$dir/tb.f" --top-module "$top" -Mdir "$mdir" "$@" \
    > "$mdir.log" 2>&1; then
    echo "built $key ($(job_time "build:$key"))"
  else
    echo "BUILD FAILED $key (see $mdir.log)"; tail -20 "$mdir.log"
  fi
}

run_one() {
  local id=$1 key=$2; shift 2
  local top=tb_$key
  case $key in top*) top=tb_top ;; esac
  local exe="$out/obj_$key/V$top"
  local log="$out/log_${id//[\/@]/_}.txt"
  local cov="$out/cov/${id//[\/@]/_}.dat"
  if [ ! -x "$exe" ]; then
    echo "FAIL $id (not built)"; return
  fi
  timed "$id" timeout 900 "$exe" "$@" +verilator+coverage+file+"$cov" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then
    echo "PASS $id ($(job_time "$id"))"
  else
    echo "FAIL $id (exit $rc, $log)"; grep -m 3 -E 'Error|FAIL|fatal|Assertion' "$log" | sed 's/^/    /'
  fi
  grep '^TARGET ' "$log" > "$out/time/${id//[\/@]/_}.targets" 2> /dev/null
  return 0
}
export -f timed job_time bench_copt build_one run_one
export out vflags root

# Longest first, by the CPU seconds in dv/costs.txt; a job not listed there
# counts as the longest, so a new test is never left to the end
costs=dv/costs.txt
[ -f "$costs" ] || costs=/dev/null
cost_order() {
  awk 'FILENAME == ARGV[1] { if ($1 !~ /^#/) cost[$1] = $2; next }
       { print (($1 in cost) ? cost[$1] : 1e9), NR, $0 }' "$costs" - |
    sort -k1,1gr -k2,2n | cut -d' ' -f3-
}

# One make runs every job, so each build's compiles and the tests share the
# same job slots.
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all builds"
  n=0
  order=""
  while read -r id key args; do
    n=$((n + 1))
    order="$order t$n"
    printf 't%d: b_%s\n\t@run_one %q %q %s\n' "$n" "$key" "$id" "$key" "$args"
  done < <(cost_order < "$out/tests.txt")
  while read -r key dir top gparams; do
    printf 'b_%s:\n\t+@build_one %q %q %q %s\n' "$key" "$key" "$dir" "$top" "$gparams"
  done < <(sed 's/^/build:/' "$out/builds.txt" | cost_order | sed 's/^build://')
  echo "all:$order builds"
  echo "builds: $(cut -d' ' -f1 "$out/builds.txt" | sed 's/^/b_/' | tr '\n' ' ')"
} > "$out/jobs.mk"

start=$(date +%s)
make --no-print-directory -k -j "$jobs" -f "$out/jobs.mk" all | tee "$out/results.txt"
cat "$out"/time/*.targets > "$out/targets.txt" 2> /dev/null

# Tally, with tests listed in KNOWN_ISSUES.md reported apart
known=$(grep -o '`[a-z_0-9]*/[A-Za-z_0-9]*@[0-9]*`' KNOWN_ISSUES.md 2>/dev/null | tr -d '`')
passed=0; failed=0; known_failed=0
while read -r verdict id rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if echo "$known" | grep -qx "$id"; then echo "note: known-issue test $id now passes"; fi
  elif [ "$verdict" = FAIL ]; then
    if echo "$known" | grep -qx "$id"; then
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
    fi
  fi
done < <(grep -E '^(PASS|FAIL) ' "$out/results.txt")

# CPU seconds of every job, longest first, in the form of dv/costs.txt
cat "$out"/time/*.txt 2> /dev/null | awk '{print $1, $3}' | sort -k2,2gr > "$out/costs.txt"
awk -v wall=$(( $(date +%s) - start )) -v jobs="$jobs" '
  /^build:/ { b += $2; nb++; next } { t += $2; nt++ }
  END { printf "time: %d builds %.0f s cpu, %d tests %.0f s cpu, %d s wall at %d jobs\n",
        nb, b, nt, t, wall, jobs }' "$out/costs.txt"
echo "longest jobs (cpu s):"; head -n 8 "$out/costs.txt" | sed 's/^/  /'

if [ -s "$out/targets.txt" ]; then
  echo "Targets:"; sed 's/^/  /' "$out/targets.txt"
fi
echo "known issues: $known_failed listed tests failed (see KNOWN_ISSUES.md)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
