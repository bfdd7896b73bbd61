# Free queue order and block conservation, proved by k-induction
[options]
timeout 1200
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top tkv_free_queue_fv tkv_pkg.sv tkv_free_queue.sv tkv_free_queue_fv.sv
prep -top tkv_free_queue_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_free_queue.sv
tkv_free_queue_fv.sv
