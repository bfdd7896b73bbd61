# Invalidation done rule of the translation unit at two ports with four
# response entries each, proved by k-induction over the port front end, the
# response entries and the invalidation control. The lookup pipeline, miss
# unit and register block are free inputs under their port rules. The links
# between the harness record and the FIFO, entry, output and count registers
# are asserted with the properties, so the induction needs no assumption
# about state that reset never reaches. The cover task (sby ... cover, not
# run by make) shows that drains, commands and two invalidations with
# lookups across them are reached.
[tasks]
prove: default
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS --top tkv_xlate_done_fv tkv_xlate_pkg.sv tkv_fifo.sv tkv_rr_arb.sv tkv_xlate_front.sv tkv_xlate_rsp.sv tkv_xlate_inval.sv tkv_xlate_done_fv.sv
cover: read_slang -D SYNTHESIS -D COVER --top tkv_xlate_done_fv tkv_xlate_pkg.sv tkv_fifo.sv tkv_rr_arb.sv tkv_xlate_front.sv tkv_xlate_rsp.sv tkv_xlate_inval.sv tkv_xlate_done_fv.sv
prep -top tkv_xlate_done_fv

[files]
../../rtl/tkv_xlate_pkg.sv
../../rtl/tkv_fifo.sv
../../rtl/tkv_rr_arb.sv
../../rtl/tkv_xlate_front.sv
../../rtl/tkv_xlate_rsp.sv
../../rtl/tkv_xlate_inval.sv
tkv_xlate_done_fv.sv
