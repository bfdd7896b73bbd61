// Synthesizable sources of the translation unit, relative to this file (read with -F)
tkv_pkg.sv
tkv_xlate_pkg.sv
tkv_ram.sv
tkv_fifo.sv
tkv_rr_arb.sv
