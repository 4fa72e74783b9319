#!/usr/bin/env bash
# Soak: build the three top-level builds once, run the soak test on seeds FIRST..FIRST+N-1 of each, with optional plusargs
set -u
out=$(realpath -m "${1:-build/soak}")
seeds=${2:-50}
first=${3:-1000}
jobs=${4:-2}
plusargs=${5:-}
root=${DSY_ROOT:?}
mkdir -p "$out"
cd "$root"
command -v ccache > /dev/null && export OBJCACHE=ccache

# Same builds as make test, without the coverage counters
builds=("default")
declare -A gparams=([default]="")
while read -r cfg params; do
  builds+=("$cfg")
  gparams[$cfg]=$params
done < <(grep -v '^\s*#' dv/top/configs.list | grep -v '^\s*$')

for b in "${builds[@]}"; do
  TIMEFORMAT='%R %U %S'
  if { time verilator -f dv/verilator.f --output-groups 0 -MAKEFLAGS -f"$root/dv/verilator_opt.mk" \
    -f dv/top/tb.f --top-module tb_top -Mdir "$out/obj_$b" -j "$jobs" ${gparams[$b]} \
    > "$out/build_$b.log" 2>&1; } 2> "$out/build_$b.time"; then
    awk -v b="$b" '{printf "built %s (%.0f s, cpu %.0f s)\n", b, $1, $2 + $3}' "$out/build_$b.time"
  else
    echo "BUILD FAILED $b (see $out/build_$b.log)"
    tail -20 "$out/build_$b.log"
    exit 1
  fi
done

# One seed: build seed verdict cycles wall cpu
run_seed() {
  local b=$1 seed=$2
  local log=$out/log_${b}_$seed.txt
  local TIMEFORMAT='%R %U %S'
  local t rc cycles verdict
  t=$({ time timeout 3600 "$out/obj_$b/Vtb_top" +test=soak +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +fp_log="$out/fp_${b}_$seed" $plusargs > "$log" 2>&1; } 2>&1)
  rc=$?
  t=$(tail -n 1 <<< "$t")
  cycles=$(sed -n 's/^SOAK_CYCLES //p' "$log")
  verdict=FAIL
  [ $rc -eq 0 ] && grep -q '^PASS' "$log" && verdict=PASS
  if [ -z "$cycles" ]; then
    cycles=$(grep -o 'at cycle [0-9]*' "$log" | tail -1 | sed 's/at cycle //')
  fi
  awk -v b="$b" -v s="$seed" -v v="$verdict" -v c="${cycles:-0}" \
    '{printf "%-8s %6d %s %8d cycles %7.1f s wall %7.1f s cpu\n", b, s, v, c, $1, $2 + $3}' <<< "$t"
  if [ $verdict = FAIL ]; then
    grep -m 3 -E 'ERROR|Error|fatal|failed' "$log" | sed 's/^/    /'
  fi
}
export -f run_seed
export out plusargs

for b in "${builds[@]}"; do
  for ((s = first; s < first + seeds; s++)); do echo "$b $s"; done
done | xargs -P "$jobs" -L 1 bash -c 'run_seed "$0" "$1"' | tee "$out/results.txt"

# Tally per build and in all
awk '$3 == "PASS" || $3 == "FAIL" {
       n[$1]++; if ($3 == "PASS") p[$1]++; c[$1] += $4; cpu[$1] += $9
       tn++; if ($3 == "PASS") tp++; tc += $4; tcpu += $9 }
     END {
       for (b in n) printf "%-8s %d passed, %d failed, %d cycles, %.0f s cpu\n", b, p[b], n[b] - p[b], c[b], cpu[b]
       printf "all      %d passed, %d failed, %d cycles, %.0f s cpu\n", tp, tn - tp, tc, tcpu
     }' "$out/results.txt" | tee "$out/tally.txt"
total=$(( ${#builds[@]} * seeds ))
passed=$(grep -c ' PASS ' "$out/results.txt")
[ "$passed" -eq "$total" ]
