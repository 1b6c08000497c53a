`verilator_config
// The shared include files are read into every module, which uses only some
// of their constants, so unused parameters from them are expected.
lint_off -rule UNUSEDPARAM -file "*tn_defs.vh"
lint_off -rule UNUSEDPARAM -file "*tn_regs.vh"
