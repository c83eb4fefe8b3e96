# sram_edac timing constraints: one clock, clk_i at 75 MHz, for the block,
# both Wishbone ports and the SRAM pins alike; delays on every port.
current_design sram_edac

set clk_name clk_i
set clk_port_name clk_i
set clk_period 13.333
# The bus masters and the interrupt controller sit on the same clock outside
# the block: 30% of the period is their share of each boundary path (their
# clock-to-output or setup, plus the top-level wiring), which leaves 70% for
# the logic between a port and the block's first or last flop.
set clk_io_pct 0.3
# The SRAM pins pass through the pad ring and the board: 50% of the period is
# the pad cells' and the traces' share. The SRAM's own access, setup and hold
# times are not in this budget: the TIMING register counts them in cycles,
# and every SRAM pin is a flop or a capture flop inside the block.
set clk_pad_pct 0.5

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set sram_inputs [get_ports {sram_dq_i[*] sram_cb_i[*]}]
set sram_outputs [get_ports {sram_addr_o[*] sram_ce_n_o[*] sram_oe_n_o sram_we_n_o \
  sram_dq_o[*] sram_dq_oe_o sram_cb_o[*] sram_cb_oe_o}]
set bus_inputs [get_ports {mem_cyc_i mem_stb_i mem_we_i mem_adr_i[*] mem_dat_i[*] mem_sel_i[*] \
  reg_cyc_i reg_stb_i reg_we_i reg_adr_i[*] reg_dat_i[*] reg_sel_i[*]}]
set bus_outputs [get_ports {mem_dat_o[*] mem_ack_o mem_err_o mem_stall_o \
  reg_dat_o[*] reg_ack_o reg_err_o reg_stall_o irq_corr_o irq_uncorr_o}]

set_input_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name $bus_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name $bus_outputs
set_input_delay [expr {$clk_period * $clk_pad_pct}] -clock $clk_name $sram_inputs
set_output_delay [expr {$clk_period * $clk_pad_pct}] -clock $clk_name $sram_outputs

# Inputs arrive from a strong buffer and outputs drive a few gate inputs, the
# same drive and load the platform gives abc, so port slews and loads are
# not ideal.
set non_clock_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.006 [all_outputs]

# rst_ni is asynchronous to clk_i: it asserts at any time and only reaches
# the reset synchronizer, which re-times its release to clk_i. A timed path
# from the port would have no meaning; the synchronized reset that fans out
# to the rest of the block stays timed (recovery and removal).
set_false_path -from [get_ports rst_ni]
