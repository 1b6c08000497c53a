# M23 equivalence: tn_setup_core against its mutant with the phase loop bound at <=

# The mutant changes tn_setup_core.v alone, so the schedule modules under it are the
# same files on both sides. We keep them as black boxes: their inputs are compared and
# their outputs are shared, which leaves tn_setup_core's own banks, control and record.
[gold]
read_verilog -sv -I rtl/include rtl/tn_setup_core.v rtl/tn_setup_grad.v rtl/tn_setup_sched.v rtl/tn_setup_round.v
blackbox tn_setup_grad tn_setup_sched tn_setup_round
prep -top tn_setup_core
memory_map
opt_clean

[gate]
read_verilog -sv -I rtl/include mutant/tn_setup_core.v rtl/tn_setup_grad.v rtl/tn_setup_sched.v rtl/tn_setup_round.v
blackbox tn_setup_grad tn_setup_sched tn_setup_round
prep -top tn_setup_core
memory_map
opt_clean

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
