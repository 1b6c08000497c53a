# tn_order with 2 tags and a 4-entry queue, or 2 entries where depth matters more
[tasks]
release_order
release_bound
scoreboard

[options]
mode bmc
release_order: depth 20
release_bound: depth 19
scoreboard: depth 16

[engines]
abc bmc3

[script]
release_order: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=4 -G NPOS=4
release_bound: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=2 -G NPOS=4 -G FAIR=1 -G LAT=2 -G STALL=1 -G BOUND=14
scoreboard: read_slang -I . -f files.f --top fv_order -G NTAG=2 -G NSEQ=2 -G NPOS=4 -G LEGAL=1
prep -top fv_order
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
