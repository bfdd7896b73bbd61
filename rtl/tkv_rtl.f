// Synthesizable sources of Tilefish-KVPA, relative to this file (read with -F)
tkv_pkg.sv
tkv_ram.sv
tkv_bank_ram.sv
tkv_fifo.sv
tkv_rr_arb.sv
tkv_free_queue.sv
tkv_free_pending.sv
tkv_free_levels.sv
tkv_refill_walker.sv
tkv_free_probe.sv
tkv_free_map.sv
tkv_mark_buffer.sv
tkv_order_table.sv
tkv_rsp_slots.sv
tkv_port_hold.sv
tkv_frontend.sv
tkv_split_plan.sv
tkv_issue_count.sv
tkv_issue.sv
tkv_split_engine.sv
tkv_coalesce.sv
tkv_init.sv
tkv_watermark.sv
tkv_err_log.sv
tkv_regs.sv
tkv_top.sv
