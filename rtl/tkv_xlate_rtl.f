// Synthesizable sources of the translation unit, relative to this file (read with -F)
tkv_pkg.sv
tkv_xlate_pkg.sv
tkv_ram.sv
tkv_fifo.sv
tkv_rr_arb.sv
tkv_xlate_front.sv
tkv_xlate_inval.sv
tkv_xlate_dir.sv
tkv_xlate_ways.sv
tkv_xlate_lookup.sv
tkv_xlate_unissued.sv
tkv_xlate_miss.sv
tkv_xlate_rsp.sv
tkv_xlate_err_log.sv
tkv_xlate_regs.sv
tkv_xlate_top.sv
