# Timing constraints on ASAP7 (times in ps), for tkv_top or one unit

current_design $::env(DESIGN_NAME)

# One core clock near 533 MHz
set clk_name core_clock
set clk_port_name i_clk
set clk_period 1876

# Every port outside the clock is timed against a quarter of the period
set clk_io_pct 0.25

set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# Path groups, each with both ends named so that no path falls in two groups
group_path -name in2out -from $non_clock_inputs -to [all_outputs]
group_path -name in2reg -from $non_clock_inputs -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
