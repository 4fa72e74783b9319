#!/usr/bin/env bash
# Build every testbench, run every listed test, and print the tally.
set -u
out=${1:-build/test}
jobs=${2:-2}
root=${DSY_ROOT:?}
mkdir -p "$out"
cd "$root"

vflags="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2"

# Line, branch and cover-point counters in the same builds, for make coverage
if [ "${DSY_COVERAGE:-1}" = 1 ]; then
  vflags="$vflags --coverage-line --coverage-user $root/dv/coverage/coverage.vlt"
fi
rm -rf "$out/cov"
mkdir -p "$out/cov"

# Benches: dv/top first, because its builds and tests are the longest, then dv/unit/<unit>
benches=()
for list in dv/top/tests.list dv/unit/*/tests.list; do
  [ -f "$list" ] && benches+=("$(dirname "$list")")
done
if [ ${#benches[@]} -eq 0 ]; then
  echo "no testbench found"; echo "0 passed, 1 failed"; exit 1
fi

# Build jobs: one per unit bench, one per top-level build
: > "$out/builds.txt"
for dir in "${benches[@]}"; do
  name=$(basename "$dir")
  top=tb_$name
  [ "$name" = top ] && top=tb_top
  if [ "$name" = top ]; then
    echo "top default $dir $top" >> "$out/builds.txt"
    if [ -f dv/top/configs.list ]; then
      grep -v '^\s*#' dv/top/configs.list | grep -v '^\s*$' | while read -r cfg gparams; do
        echo "top_$cfg $cfg $dir $top $gparams" >> "$out/builds.txt"
      done
    fi
  else
    echo "$name - $dir $top" >> "$out/builds.txt"
  fi
done

build_one() {
  local key=$1 cfg=$2 dir=$3 top=$4; shift 4
  local mdir="$out/obj_$key"
  [ "$key" = top ] && mdir="$out/obj_top_default"
  if verilator $vflags -j 2 -f "$dir/tb.f" --top-module "$top" -Mdir "$mdir" "$@" > "$mdir.log" 2>&1; then
    echo "built $key"
  else
    echo "BUILD FAILED $key (see $mdir.log)"; tail -20 "$mdir.log"
  fi
}
export -f build_one
export out vflags
grep -v '^$' "$out/builds.txt" | xargs -P "$(( (jobs + 1) / 2 ))" -L 1 bash -c 'build_one "$@"' _

# Test jobs
: > "$out/tests.txt"
for dir in "${benches[@]}"; do
  name=$(basename "$dir")
  grep -v '^\s*#' "$dir/tests.list" | grep -v '^\s*$' | while read -r bench test seed args; do
    # Top-level lines name their build: top (default) or top_<config>
    case $bench in
      top) exe="$out/obj_top_default/Vtb_top" ;;
      top_*) exe="$out/obj_$bench/Vtb_top" ;;
      *) exe="$out/obj_$bench/Vtb_$bench" ;;
    esac
    # No trailing blank: xargs -L would join the next line to this one
    line="$bench/$test@$seed $exe +test=$test +verilator+seed+$seed +verilator+rand+reset+2"
    [ -n "${args:-}" ] && line="$line $args"
    echo "$line" >> "$out/tests.txt"
  done
done
run_one() {
  local id=$1 exe=$2; shift 2
  local log="$out/log_${id//[\/@]/_}.txt"
  local cov="$out/cov/${id//[\/@]/_}.dat"
  if [ ! -x "$exe" ]; then
    echo "FAIL $id (not built)"; return
  fi
  timeout 900 "$exe" "$@" +verilator+coverage+file+"$cov" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then
    echo "PASS $id"
  else
    echo "FAIL $id (exit $rc, $log)"; grep -m 3 -E 'Error|FAIL|fatal|Assertion' "$log" | sed 's/^/    /'
  fi
  grep '^TARGET ' "$log" >> "$out/targets.txt" 2>/dev/null || true
}
export -f run_one
: > "$out/targets.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/tests.txt" | tee "$out/results.txt"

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

if [ -s "$out/targets.txt" ]; then
  echo "Targets:"; sed 's/^/  /' "$out/targets.txt"
fi
echo "known issues: $known_failed listed tests failed (see KNOWN_ISSUES.md)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
