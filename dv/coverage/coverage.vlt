`verilator_config
// Line and branch points on the RTL only; cover properties stay on everywhere
coverage_off -file "*/dv/*"
