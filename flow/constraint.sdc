# iron_vector timing constraints: one clock, clk_i at 75 MHz, for the core
# and the Wishbone bus alike; delays on every port.
current_design iron_vector

set clk_name clk_i
set clk_port_name clk_i
set clk_period 13.333
# The bus master and the interrupt controller sit on the same clock outside
# the block: 30% of the period (4.0 ns) is their share of each boundary path,
# which leaves 70% (9.3 ns) for the logic between a port and the block's
# first or last flop. Inputs: the master's clock-to-output and the top-level
# wiring arrive within 4.0 ns of the edge. Outputs: the master's and the
# interrupt controller's input logic and setup, plus wiring, take 4.0 ns.
# Every input has the delay, rst_ni too, though its paths are false (below).
set clk_io_pct 0.3

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Setup: 0.3 ns for the clock source's cycle-to-cycle jitter (about 0.15 ns
# for an on-chip PLL at 75 MHz) and a margin for the on-chip variation the
# flow does not derate. Hold: 0.1 ns, the same variation between the launch
# and capture branches of the clock tree; jitter does not apply to a
# same-edge check. The tree's own skew is in the propagated clock after CTS.
set_clock_uncertainty -setup 0.3 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.1 [get_clocks $clk_name]

set non_clock_inputs [all_inputs -no_clocks]

# The budgets above are maximum delays, for setup. Hold needs the minimum:
# the master's clock-to-output and wiring have no stated minimum, so inputs
# may change at the edge itself (0 ns). Outputs must stay until the receiving
# flop's hold time has passed: the largest hold time of any SG13G2 flop at
# either corner is 0.315 ns (slow corner), so -0.35 ns.
set clk_io_min_in 0.0
set clk_io_min_out -0.35

set_input_delay -max [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_input_delay -min $clk_io_min_in -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]
set_output_delay -min $clk_io_min_out -clock $clk_name [all_outputs]

# Inputs arrive from a strong buffer and outputs drive a few gate inputs, the
# same drive and load the platform gives abc, so port slews and loads are
# not ideal.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.006 [all_outputs]

# rst_ni is asynchronous to clk_i: it asserts at any time and only reaches
# the reset synchronizer, which re-times its release to clk_i. A timed path
# from the port would have no meaning; the synchronized reset that fans out
# to the rest of the block stays timed: OpenSTA checks recovery and removal
# at every asynchronous reset pin by default, and this exception starts at
# the port only, so the synchronizer's output keeps both checks.
set_false_path -from [get_ports rst_ni]
