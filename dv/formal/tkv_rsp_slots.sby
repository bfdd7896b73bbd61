# Response order and contents of the slot ring at three slots, so that the
# ring wraps at a size that is not a power of two. Induction cannot see the
# ring's hidden used and filled bits, so this is bounded. Every ring state
# (head, occupancy and filled pattern) is reached from reset within seven
# cycles, one accept and release per cycle, so ten steps cover one more
# transition from each of them.
[options]
timeout 280
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tkv_rsp_slots_fv tkv_pkg.sv tkv_rsp_slots.sv tkv_rsp_slots_fv.sv
prep -top tkv_rsp_slots_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_rsp_slots.sv
tkv_rsp_slots_fv.sv
