# Front end response order, single slot writes and issue queue contents at
# two streams with two slots each, proved by k-induction. The links between
# the harness record and the ring, queue and grant registers are asserted
# with the properties, so the induction needs no unreachable state.
[options]
timeout 600
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_ORDER --top tkv_frontend_fv tkv_pkg.sv tkv_fifo.sv tkv_rr_arb.sv tkv_rsp_slots.sv tkv_port_hold.sv tkv_frontend.sv tkv_frontend_fv.sv
prep -top tkv_frontend_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_fifo.sv
../../rtl/tkv_rr_arb.sv
../../rtl/tkv_rsp_slots.sv
../../rtl/tkv_port_hold.sv
../../rtl/tkv_frontend.sv
tkv_frontend_fv.sv
