# Order table checks at 256 pages and MAX_ORDER 4, bounded. After reset and
# the clear, nine steps leave six cycles of traffic, which covers a check in
# the cycle of its mark, one cycle behind it as a buffer hit, against the
# drain read and write of a two-word entry and right behind a passed check
# through the RAM bypass. A full mark buffer is not reached at this depth.
[options]
timeout 280
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top tkv_order_table_fv tkv_pkg.sv tkv_ram.sv tkv_bank_ram.sv tkv_mark_buffer.sv tkv_order_table.sv tkv_order_table_fv.sv
prep -top tkv_order_table_fv

[files]
../../rtl/tkv_pkg.sv
../../rtl/tkv_ram.sv
../../rtl/tkv_bank_ram.sv
../../rtl/tkv_mark_buffer.sv
../../rtl/tkv_order_table.sv
tkv_order_table_fv.sv
