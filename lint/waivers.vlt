`verilator_config
// Host ownership channel inputs are held idle until the directory exists
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/dsy_l2_slice.v" -match "*ho_*"
