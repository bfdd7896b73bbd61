# Exclusive ownership of one tracked page at the top level under traffic,
# 4,096 pages and MAX_ORDER 4, with pages 5 and 6 and 24 up reserved, bounded.
#
# Reset is low in cycle 0 and no request is presented before INIT_DONE, so
# Yosys simulates the first 95 cycles from unknown registers and RAM words,
# and the BMC starts from the state they leave with every bit that is still
# unknown left free. Every trace from reset without an early request passes
# through one of the states this allows. The harness fails unless INIT_DONE
# first rises in cycle 96, step 1, with the engine idle. The shadow of the
# tracked page starts there from the initial pool, which the top_own proof
# shows initialization leaves in that cycle, for every page and the same
# parameters.
#
# Two requests come, an allocation or a batch of one or two blocks and then
# a free, each first presented in one of the three cycles from INIT_DONE, so
# the free can be accepted while the allocation is still in flight. The rules
# are checked for 25 cycles from INIT_DONE, steps 1 to 25, and in the last of
# them the harness asserts that the engine is idle and that the port has been
# quiet for four cycles. With nothing in flight and no request to come, no
# micro-op can reach a map or the table, so depth 26 covers every ownership
# change of both requests.
#
# The leaf and table macros are replaced by a model that stores word 0 only,
# which holds the whole pool at every order, and the harness asserts from
# step 0 on that no macro reads or writes another word. Request pages keep
# bits 4:0, which reach every pool page and the reserved pages 5, 6 and 24 to
# 31. A free above page 31 could only fail its check in another table word,
# and is left out with the rest of that word. Orders stay below MAX_ORDER,
# because the front end answers the others at acceptance (frontend_order
# proves it), and larger batches are left out to keep the solver fast.
[options]
timeout 1200
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top tkv_top_own_traffic_fv tkv_fv_fakeregfile_64x64.sv tkv_pkg.sv tkv_ram.sv tkv_bank_ram.sv tkv_fifo.sv tkv_rr_arb.sv tkv_free_queue.sv tkv_free_pending.sv tkv_free_levels.sv tkv_refill_walker.sv tkv_free_probe.sv tkv_free_map.sv tkv_mark_buffer.sv tkv_order_table.sv tkv_rsp_slots.sv tkv_port_hold.sv tkv_frontend.sv tkv_split_plan.sv tkv_issue_count.sv tkv_issue.sv tkv_split_engine.sv tkv_coalesce.sv tkv_init.sv tkv_watermark.sv tkv_err_log.sv tkv_regs.sv tkv_top.sv tkv_top_own_traffic_fv.sv
prep -top tkv_top_own_traffic_fv
chformal -lower
sim -clock i_clk -resetn i_rst_n -n 95 -w -assert -q

[files]
tkv_top_own_rules.svh
tkv_fv_fakeregfile_64x64.sv
../../rtl/tkv_pkg.sv
../../rtl/tkv_ram.sv
../../rtl/tkv_bank_ram.sv
../../rtl/tkv_fifo.sv
../../rtl/tkv_rr_arb.sv
../../rtl/tkv_free_queue.sv
../../rtl/tkv_free_pending.sv
../../rtl/tkv_free_levels.sv
../../rtl/tkv_refill_walker.sv
../../rtl/tkv_free_probe.sv
../../rtl/tkv_free_map.sv
../../rtl/tkv_mark_buffer.sv
../../rtl/tkv_order_table.sv
../../rtl/tkv_rsp_slots.sv
../../rtl/tkv_port_hold.sv
../../rtl/tkv_frontend.sv
../../rtl/tkv_split_plan.sv
../../rtl/tkv_issue_count.sv
../../rtl/tkv_issue.sv
../../rtl/tkv_split_engine.sv
../../rtl/tkv_coalesce.sv
../../rtl/tkv_init.sv
../../rtl/tkv_watermark.sv
../../rtl/tkv_err_log.sv
../../rtl/tkv_regs.sv
../../rtl/tkv_top.sv
tkv_top_own_traffic_fv.sv
