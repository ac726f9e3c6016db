`verilator_config
// Coverage counts the RTL only, not the testbench or the bound checkers
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
