# Exclusive ownership of one tracked page at the top level, 4,096 pages and
# MAX_ORDER 4, with pages 5 and 6 and 24 up reserved, bounded.
#
# Reset is low in cycle 0. The first 66 cycles are simulated by Yosys from
# unknown values and unknown inputs, and the proof starts from the state they
# leave. That state is exact wherever the simulation gave a known value and
# free wherever it gave X, so every trace from reset passes through it. The
# simulation checks the harness assertions, which include that no micro-op
# reaches a map or the table from cycle 8 to 66, so the tracked page is not
# needed there. The RAM clear ends in cycle 66 and the walk starts in 69.
#
# The initializer emits five blocks and jumps twice, so INIT_DONE rises
# C + 2 * (B + J) + 17 = 64 + 14 + 17 = 95 cycles after the first cycle with
# reset high, in cycle 96 (cycle 89 before the reset input was registered).
# The harness fails if it rises later. One request may be presented up to
# that cycle and is held until accepted, in cycle 97 at the earliest. Its
# ownership changes end before its response, which the interface bounds at
# 20 cycles for an allocation and 16 for a free, so the rules are checked for
# 22 cycles from the rise of INIT_DONE. Depth 52 reaches cycle 117, the last
# of them, and the steps after the window check nothing. Request pages keep
# bits 5:0, 12 and 31, because with every page bit free the same proof ran
# past the time-out. A second request in the window also ran past it.
[options]
timeout 1200
mode bmc
depth 52

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top tkv_top_own_fv fakeregfile_64x64.sv fakeregfile_128x64.sv tkv_pkg.sv tkv_ram.sv tkv_bank_ram.sv tkv_fifo.sv tkv_rr_arb.sv tkv_free_queue.sv tkv_free_pending.sv tkv_free_levels.sv tkv_refill_walker.sv tkv_free_probe.sv tkv_free_map.sv tkv_mark_buffer.sv tkv_order_table.sv tkv_rsp_slots.sv tkv_port_hold.sv tkv_frontend.sv tkv_split_plan.sv tkv_issue_count.sv tkv_issue.sv tkv_split_engine.sv tkv_coalesce.sv tkv_init.sv tkv_watermark.sv tkv_err_log.sv tkv_regs.sv tkv_top.sv tkv_top_own_fv.sv
prep -top tkv_top_own_fv
chformal -lower
sim -clock i_clk -resetn i_rst_n -n 66 -w -assert -q

[files]
tkv_top_own_rules.svh
../../rtl/models/fakeregfile_64x64.sv
../../rtl/models/fakeregfile_128x64.sv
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
tkv_top_own_fv.sv
