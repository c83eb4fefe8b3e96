# OpenROAD-flow-scripts settings for iron_vector on IHP SG13G2: the pool's two
# single-port SRAM macros and the command store's, slow and fast corners, a
# fixed die around them.
# Run from a build folder outside the repository:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repository>/flow/config.mk

# Repository root, from this file's own location, so the settings work from
# any clone and any build folder.
IV_ROOT := $(abspath $(dir $(abspath $(lastword $(MAKEFILE_LIST))))/..)

export DESIGN_NAME = iron_vector
export DESIGN_NICKNAME = iron_vector
export PLATFORM = ihp-sg13g2

# The synthesis file list is the single source of the RTL order; its comment
# lines are dropped.
IV_RTL_FILES := $(shell sed -e 's@//.*@@' $(IV_ROOT)/rtl/iron_vector.f)
export VERILOG_FILES = $(addprefix $(IV_ROOT)/,$(IV_RTL_FILES))
export SDC_FILE = $(IV_ROOT)/flow/constraint.sdc

# slang, the front end of the repository's elaboration check, so synthesis
# and that check elaborate the SystemVerilog the same way.
export SYNTH_HDL_FRONTEND = slang
# Skip only the generic abc pass inside Yosys's synth script; the flow's own
# abc still maps every gate against the SG13G2 Liberty files. On this design
# both give the same cells within 0.2%, and the netlist without the generic
# pass times slightly better once repaired.
export SYNTH_ARGS = -noabc

# Pool storage: one 512 x 64 macro for data, one 512 x 8 macro for check bits.
# Command store: one 64 x 64 macro for the data bits of the 64 rows at the
# defaults (its check bits are flops). The flow's macro placer places all
# three.
IV_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
IV_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_512x8_c3_bm_bist \
            RM_IHPSG13_1P_64x64_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(IV_MACROS),$(IV_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(IV_MACROS),$(IV_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(IV_MACROS),$(IV_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(IV_MACROS),$(IV_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(IV_MACROS),$(IV_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# abc leaves about 105,000 buffers in chains (over half the cells). The
# floorplan's timing repair would strip them only on its worst paths, and
# those are the reset-release recovery checks, which stay unbuffered until
# placement, so it stalls there. Removing them all lets placement rebuild
# proper fanout trees.
export REMOVE_ABC_BUFFERS = 1

# The platform's grid script leaves the macros' supply pins open; this one
# adds them and a Metal5 strap grid over the macros.
export PDN_TCL = $(IV_ROOT)/flow/pdn.tcl

# Macro halos, 40 um each side (the platform's value, stated here so a change
# of the platform cannot shrink them): room for the router to reach the
# macros' pins and for the standard-cell rows to end clear of the macros'
# Metal4 supply pins and the Metal5 straps over them.
export MACRO_PLACE_HALO = 40 40

# Setup and hold are checked at both corners: the slow one (1.08 V, 125 C)
# sets setup, the fast one (1.32 V, -40 C) usually sets hold.
export CORNERS = slow fast

# Fixed die, sized from the synthesised area measured by `make synth`:
# 1.84 mm2 of standard cells once the flow strips abc's buffers (16,428
# flops) plus the three macros with their halos, 2.07 mm2 in all, which the
# floorplan reports as 54% utilisation of this core (the 55% aim). The core
# sits 20 um inside the die so the platform's TopMetal power ring fits in
# between.
export DIE_AREA = 0 0 2000 2000
export CORE_AREA = 20 20 1980 1980

# Fill cells only: the decap cells break rule M1.b of the PDK's DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8

# Yosys's abc can hang with a long temporary path.
export TMPDIR = /tmp
