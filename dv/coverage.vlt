`verilator_config
// testbench, checkers and cover modules carry no line coverage
coverage_off -file "*/dv/*"
