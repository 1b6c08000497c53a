# Tag pool with 8 tags, complete by k-induction
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . tn_order_tags.v fv_order_tags.sv --top fv_order_tags -G NTAG=8 -G QIDX_W=3
prep -top fv_order_tags

[files]
../../rtl/include/tn_defs.vh
../../rtl/tn_order_tags.v
fv_order_tags.sv
