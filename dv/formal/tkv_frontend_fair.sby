# Fair acceptance at two and at three streams, bounded. At two streams a
# violation needs two allocations of the other stream accepted while one
# stream waits, and the shortest such trace from reset takes 7 steps (seen
# with the turn pointer frozen in a scratch copy). Three streams add the turn
# passing a stream whose response waited, in the grant of the cycle that
# takes the response, and a since-stall count that also counted that cycle's
# acceptance fails there in 9 steps. Twenty steps cover those traces with up
# to twelve more cycles of holds, stalls or frees in between, and no longer
# ones. Induction fails on turn pointer states that reset never reaches.
[options]
timeout 600
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_FAIR --top tkv_frontend_fair_fv tkv_pkg.sv tkv_fifo.sv tkv_rr_arb.sv tkv_rsp_slots.sv tkv_port_hold.sv tkv_frontend.sv tkv_frontend_fv.sv tkv_frontend_fair_fv.sv
prep -top tkv_frontend_fair_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_fifo.sv
../../rtl/tkv_rr_arb.sv
../../rtl/tkv_rsp_slots.sv
../../rtl/tkv_port_hold.sv
../../rtl/tkv_frontend.sv
tkv_frontend_fv.sv
tkv_frontend_fair_fv.sv
