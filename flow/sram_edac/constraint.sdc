# sram_edac timing constraints: one clock, clk_i at 75 MHz, for the block,
# both Wishbone ports and the SRAM pins alike; delays on every port.
current_design sram_edac

set clk_name clk_i
set clk_port_name clk_i
set clk_period 13.333
# The bus masters and the interrupt controller sit on the same clock outside
# the block: 30% of the period (4.0 ns) is their share of each boundary path,
# which leaves 70% (9.3 ns) for the logic between a port and the block's
# first or last flop. Inputs: the master's clock-to-output and the top-level
# wiring arrive within 4.0 ns of the edge. Outputs: the master's and the
# interrupt controller's input logic and setup, plus wiring, take 4.0 ns.
set clk_io_pct 0.3
# The SRAM pins pass through the pad ring and the board: 50% of the period is
# the pad cells' and the traces' share. The SRAM's own access, setup and hold
# times are not in this budget: the TIMING register counts them in cycles,
# and every SRAM pin is a flop or a capture flop inside the block.
set clk_pad_pct 0.5

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Setup: 0.3 ns for the clock source's cycle-to-cycle jitter (about 0.15 ns
# for an on-chip PLL at 75 MHz) and a margin for the on-chip variation the
# flow does not derate. Hold: 0.1 ns, the same variation between the launch
# and capture branches of the clock tree; jitter does not apply to a
# same-edge check. The tree's own skew is in the propagated clock after CTS.
set_clock_uncertainty -setup 0.3 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.1 [get_clocks $clk_name]

set sram_inputs [get_ports {sram_dq_i[*] sram_cb_i[*]}]
set sram_outputs [get_ports {sram_addr_o[*] sram_ce_n_o[*] sram_oe_n_o sram_we_n_o \
  sram_dq_o[*] sram_dq_oe_o sram_cb_o[*] sram_cb_oe_o}]
# rst_ni carries the bus budget too, so every port has a delay, though its
# paths are false (below).
set bus_inputs [get_ports {rst_ni mem_cyc_i mem_stb_i mem_we_i mem_adr_i[*] mem_dat_i[*] mem_sel_i[*] \
  reg_cyc_i reg_stb_i reg_we_i reg_adr_i[*] reg_dat_i[*] reg_sel_i[*]}]
set bus_outputs [get_ports {mem_dat_o[*] mem_ack_o mem_err_o mem_stall_o \
  reg_dat_o[*] reg_ack_o reg_err_o reg_stall_o irq_corr_o irq_uncorr_o}]

# The budgets above are maximum delays, for setup. Hold needs the minimum.
# Bus inputs: the masters' clock-to-output and wiring have no stated
# minimum, so they may change at the edge itself (0 ns). Bus outputs must
# stay until the receiving flop's hold time has passed: the largest hold
# time of any SG13G2 flop at either corner is 0.315 ns (slow corner), so
# -0.35 ns. SRAM inputs: the pads' and traces' minimum delay is not known,
# so 0 ns (the data is captured at the edge that ends oe_n's low phase, and
# the SRAM keeps driving past it). SRAM outputs: the SRAM has no clock, its
# hold times are counted in whole cycles by TIMING, so the pins need only
# change after the edge (0 ns).
set clk_io_min_in 0.0
set clk_io_min_out -0.35
set clk_pad_min_in 0.0
set clk_pad_min_out 0.0

set_input_delay -max [expr {$clk_period * $clk_io_pct}] -clock $clk_name $bus_inputs
set_input_delay -min $clk_io_min_in -clock $clk_name $bus_inputs
set_output_delay -max [expr {$clk_period * $clk_io_pct}] -clock $clk_name $bus_outputs
set_output_delay -min $clk_io_min_out -clock $clk_name $bus_outputs
set_input_delay -max [expr {$clk_period * $clk_pad_pct}] -clock $clk_name $sram_inputs
set_input_delay -min $clk_pad_min_in -clock $clk_name $sram_inputs
set_output_delay -max [expr {$clk_period * $clk_pad_pct}] -clock $clk_name $sram_outputs
set_output_delay -min $clk_pad_min_out -clock $clk_name $sram_outputs

# Inputs arrive from a strong buffer and outputs drive a few gate inputs, the
# same drive and load the platform gives abc, so port slews and loads are
# not ideal.
set non_clock_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.006 [all_outputs]

# rst_ni is asynchronous to clk_i: it asserts at any time and only reaches
# the reset synchronizer, which re-times its release to clk_i. A timed path
# from the port would have no meaning; the synchronized reset that fans out
# to the rest of the block stays timed: OpenSTA checks recovery and removal
# at every asynchronous reset pin by default, and this exception starts at
# the port only, so the synchronizer's output keeps both checks.
set_false_path -from [get_ports rst_ni]
