# iron_vector timing constraints: one clock, clk_i at 75 MHz, for the core
# and the Wishbone bus alike; delays on every port.
current_design iron_vector

set clk_name clk_i
set clk_port_name clk_i
set clk_period 13.333
# The bus master and the interrupt controller sit on the same clock outside
# the block: 30% of the period is their share of each boundary path (their
# clock-to-output or setup, plus the top-level wiring), which leaves 70% for
# the logic between a port and the block's first or last flop.
set clk_io_pct 0.3

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set non_clock_inputs [all_inputs -no_clocks]

set_input_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# Inputs arrive from a strong buffer and outputs drive a few gate inputs, the
# same drive and load the platform gives abc, so port slews and loads are
# not ideal.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.006 [all_outputs]

# rst_ni is asynchronous to clk_i: it asserts at any time and only reaches
# the reset synchronizer, which re-times its release to clk_i. A timed path
# from the port would have no meaning; the synchronized reset that fans out
# to the rest of the block stays timed (recovery and removal).
set_false_path -from [get_ports rst_ni]
