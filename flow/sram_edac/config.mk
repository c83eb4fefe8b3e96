# OpenROAD-flow-scripts settings for the sram_edac block alone on IHP SG13G2:
# standard cells only, slow and fast corners, a fixed die sized from the
# synthesised area. Run from a build folder outside the repository:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repository>/flow/sram_edac/config.mk

# Repository root, from this file's own location, so the settings work from
# any clone and any build folder.
SE_ROOT := $(abspath $(dir $(abspath $(lastword $(MAKEFILE_LIST))))/../..)

export DESIGN_NAME = sram_edac
export DESIGN_NICKNAME = sram_edac
export PLATFORM = ihp-sg13g2

# The block's synthesis file list is the single source of its RTL order; its
# comment lines are dropped.
SE_RTL_FILES := $(shell sed -e 's@//.*@@' $(SE_ROOT)/rtl/sram_edac.f)
export VERILOG_FILES = $(addprefix $(SE_ROOT)/,$(SE_RTL_FILES))
export SDC_FILE = $(SE_ROOT)/flow/sram_edac/constraint.sdc

# slang, the front end of the repository's elaboration check, so synthesis
# and that check elaborate the SystemVerilog the same way.
export SYNTH_HDL_FRONTEND = slang
# Skip only the generic abc pass inside Yosys's synth script; the flow's own
# abc still maps every gate against the SG13G2 Liberty files.
export SYNTH_ARGS = -noabc

# Setup and hold are checked at both corners: the slow one (1.08 V, 125 C)
# sets setup, the fast one (1.32 V, -40 C) usually sets hold.
export CORNERS = slow fast

# Fixed die, sized from the synthesised area for about 55% utilisation: the
# stock synthesis gives 163,000 um2 of standard cells (1,665 flops, 1,002
# of them TMR copies), so a 545 um square core. The core sits 20 um inside
# the die so the platform's power ring fits between, and is well over the
# 100 um the ring needs.
export DIE_AREA = 0 0 585 585
export CORE_AREA = 20 20 565 565

# Hold repair aims 0.1 ns above zero: the repair runs at clock tree synthesis,
# before routing, and the routed parasitics then eat into the fast corner's
# hold slack on the bus outputs (their minimum delay is -0.35 ns).
export HOLD_SLACK_MARGIN = 0.1

# Fill cells only: the decap cells break rule M1.b of the PDK's DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8

# Yosys's abc can hang with a long temporary path.
export TMPDIR = /tmp
