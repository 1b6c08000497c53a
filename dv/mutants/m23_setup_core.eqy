# M23 equivalence: tn_setup_core against its mutant with the phase loop bound at <=

[gold]
read_verilog -sv -I rtl/include rtl/tn_setup_core.v rtl/tn_setup_grad.v rtl/tn_setup_sched.v rtl/tn_setup_div.v rtl/tn_setup_round.v rtl/tn_setup_abn.v rtl/tn_setup_seed.v rtl/tn_setup_lane.v rtl/tn_mul18.v
prep -top tn_setup_core
memory_map
opt_clean

[gate]
read_verilog -sv -I rtl/include mutant/tn_setup_core.v rtl/tn_setup_grad.v rtl/tn_setup_sched.v rtl/tn_setup_div.v rtl/tn_setup_round.v rtl/tn_setup_abn.v rtl/tn_setup_seed.v rtl/tn_setup_lane.v rtl/tn_mul18.v
prep -top tn_setup_core
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
