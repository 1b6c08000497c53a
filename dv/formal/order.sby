# tn_order with 2 tags and a 4-entry queue, or 2 entries where depth matters more
[tasks]
release_order
release_bound
release_step
scoreboard

[options]
release_order: mode bmc
release_order: depth 20
release_bound: mode bmc
release_bound: depth 36
release_step: mode bmc
release_step: depth 36
scoreboard: mode bmc
scoreboard: depth 16

[engines]
release_order: abc bmc3
release_bound: abc bmc3
release_step: abc bmc3
scoreboard: abc bmc3

[script]
release_order: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=4 -G NPOS=4
release_bound: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=2 -G NPOS=4 -G FAIR=1 -G LAT=2 -G STALL=1 -G BOUND=24
release_step: read_slang -I . -D FORMAL -f files.f tn_order_formal_sva.sv --top fv_order -G NTAG=2 -G NSEQ=2 -G NPOS=4 -G HOLD=1
scoreboard: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=2 -G NPOS=4 -G LEGAL=1
prep -top fv_order
# The bound and step proofs keep only their own assertion.
release_bound: chformal -assert -remove fv_order/u_dut.u_check.*
release_step: chformal -assert -remove fv_order/u_dut.u_check.*
memory_map

[files]
../../rtl/include/tn_defs.vh
../../rtl/tn_order.v
../../rtl/tn_order_tags.v
../../rtl/tn_order_sb.v
../../rtl/tn_order_zcalc.v
../../rtl/tn_order_release.v
../../rtl/tn_order_queue.v
../../rtl/tn_order_tables.v
../../rtl/tn_blend.v
../../rtl/tn_ram_1r1w.v
../sva/tn_order_formal_sva.sv
fv_order.sv

[file files.f]
tn_order.v
tn_order_tags.v
tn_order_sb.v
tn_order_zcalc.v
tn_order_release.v
tn_order_queue.v
tn_order_tables.v
tn_blend.v
tn_ram_1r1w.v
fv_order.sv
