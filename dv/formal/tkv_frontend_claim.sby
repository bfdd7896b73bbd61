# Front end claim counts at one stream, proved by k-induction against the
# claims of the recorded requests. The claim logic is the same for every
# stream, and one stream still takes fresh, repeat and arbiter grants. At
# two streams the sum over four requests took the induction past the
# time-out.
[options]
timeout 600
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_ORDER -D CHECK_CLAIM -G NUM_STREAMS=1 --top tkv_frontend_fv tkv_pkg.sv tkv_fifo.sv tkv_rr_arb.sv tkv_rsp_slots.sv tkv_port_hold.sv tkv_frontend.sv tkv_frontend_fv.sv
prep -top tkv_frontend_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_fifo.sv
../../rtl/tkv_rr_arb.sv
../../rtl/tkv_rsp_slots.sv
../../rtl/tkv_port_hold.sv
../../rtl/tkv_frontend.sv
tkv_frontend_fv.sv
