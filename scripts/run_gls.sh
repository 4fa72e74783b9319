#!/usr/bin/env bash
# Gate-level run of the data-array bench with every bank taken from the data-bank tile netlist
set -u
out=$(realpath -m "${1:-build/gls}")
root=${DSY_ROOT:?}
: "${FLOW_HOME:?the OpenROAD flow is not installed}"
export TMPDIR=/tmp
netlist=${DSY_GLS_NETLIST:-${DSY_FLOW_DIR:-/tmp/dsy_flow}/data_bank_128k/results/asap7/dsy_data_bank/base/6_final.v}
mkdir -p "$out"
cd "$root" || exit 1
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist at $netlist (run make pnr_unit UNIT=data_bank first)"
  exit 1
fi
echo "gls: netlist $netlist" | tee "$out/netlist.txt"

# Cell functions from the slow-corner Liberty files, which every corner shares
flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/data_bank/config.mk")
libs=$("${flow[@]}" print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')
[ -n "$libs" ] || { echo "gls: no cell library"; exit 1; }
mkdir -p "$out/lib"
reads=
for lib in $libs; do
  plain=$out/lib/$(basename "${lib%.gz}")
  if [[ $lib == *.gz ]]; then zcat "$lib" > "$plain"; else cp "$lib" "$plain"; fi
  reads="$reads read_liberty -ignore_miss_func $plain;"
done

# Flat netlist of generic gates, with the macros left as instances of their models
yosys -q -l "$out/yosys.log" -p "$reads
  read_verilog -lib $root/dv/gls/asap7_macros.v;
  read_verilog $netlist;
  hierarchy -top dsy_data_bank;
  setattr -mod -unset keep_hierarchy *;
  flatten;
  opt_clean;
  rename dsy_data_bank dsy_data_bank_netlist;
  write_verilog -noattr $out/bank_netlist.raw.v" || { echo "gls: yosys failed"; exit 1; }

# Short macro names, so that the bench can reach their contents
sed -E 's/\\[^ ]*gen_word\[([0-3])\]\.u_ram[./]g_macro\.g_row\[([01])\]\.g_col\[([0-2])\]\.g_256x32\.u_macro /ram_w\1_r\2_c\3 /' \
  "$out/bank_netlist.raw.v" > "$out/bank_netlist.v"
macros=$(grep -cE '^\s*fakeram7_256x32 ram_w[0-3]_r[01]_c[0-2] ' "$out/bank_netlist.v")
if [ "$macros" != 24 ]; then
  echo "gls: expected 24 fakeram7_256x32 instances named by word, row and column, found $macros"
  exit 1
fi

# Bench: the data-array unit bench with the netlist banks
grep -v 'rtl/data/dsy_data_bank' dv/unit/data_array/tb.f | grep -v 'dv/unit/data_array/tb_data_array.sv' \
  > "$out/tb.f"
for bank_file in dsy_data_bank_queue dsy_data_bank_issue dsy_data_bank_read dsy_data_bank_merge \
  dsy_data_bank_scrub dsy_data_bank_event; do
  grep -q "$bank_file" "$out/tb.f" && { echo "gls: $bank_file still in the bench"; exit 1; }
done
cat >> "$out/tb.f" <<FILES
+incdir+$root/dv/gls
+define+DSY_GLS
$root/dv/gls/asap7_macros.v
$root/dv/gls/dsy_data_bank_gl.v
$out/bank_netlist.v
$root/dv/unit/data_array/tb_data_array.sv
FILES
# The netlist's evaluation is one function of several megabytes, which the C++ compiler
# takes over half an hour to optimize, so it is compiled without optimization
vflags="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O1"
vflags="$vflags -MAKEFLAGS OPT_FAST=-O0"
start=$(date +%s)
if ! verilator $vflags -j 2 -f "$out/tb.f" --top-module tb_data_array -GCAPACITY_KIB=128 \
  -Mdir "$out/obj" > "$out/build.log" 2>&1; then
  echo "gls: build failed (log $out/build.log)"
  tail -20 "$out/build.log"
  exit 1
fi
echo "gls: built in $(( $(date +%s) - start )) s"

# Tests
pass=0
fail=0
while read -r test seed; do
  log=$out/log_${test}_$seed.txt
  timeout 3600 "$out/obj/Vtb_data_array" +test="$test" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then
    pass=$((pass + 1))
    echo "PASS gls/$test@$seed"
  else
    fail=$((fail + 1))
    echo "FAIL gls/$test@$seed (exit $rc, $log)"
    grep -m 3 -E 'Error|FAIL|fatal|Assertion' "$log" | sed 's/^/    /'
  fi
done < <(grep -v '^\s*#' dv/gls/tests.list | grep -v '^\s*$')
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
