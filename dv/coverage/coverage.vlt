`verilator_config
// Lines and branches are counted in the RTL only, and cover properties everywhere
coverage_off -file "*/dv/*"

// Mutant copies build from relative paths
coverage_off -file "dv/*"
