# ============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# ============================================================================
SCD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
# SYNTH_TOP can name one unit (scd_sched) to synthesize it alone at its
# default, full-size parameters.
SYNTH_TOP                  ?= scd_top
export DESIGN_NAME          = $(SYNTH_TOP)
export DESIGN_NICKNAME      = $(SYNTH_TOP)
export PLATFORM             = asap7
export VERILOG_FILES        = $(sort $(wildcard $(SCD_ROOT)/rtl/*/*.v)) \
                              $(SCD_ROOT)/syn/scd_asap7_macros.v
export VERILOG_INCLUDE_DIRS = $(SCD_ROOT)/rtl/common
export VERILOG_DEFINES      = -D SCD_ASAP7_MACROS
export SDC_FILE             = $(SCD_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND   = slang
# Yosys SAT resource sharing had not finished after 12 minutes on the
# flattened design, so it is skipped.
export SYNTH_ARGS           = -noabc -noshare
# The stock script with each synchronous reset kept as a gate of its own in
# front of its flop, so that a reset from X clears the mapped netlist
export SYNTH_SCRIPT         = $(SCD_ROOT)/syn/synth_reset.tcl
export SCD_RESET_MAP        = $(SCD_ROOT)/syn/scd_reset_map.v
export ADDER_MAP_FILE      :=
# Flat mapping of the whole design did not finish ABC in 50 minutes, so each
# module above the keep size is mapped on its own.
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000

# Every array over 4,096 bits sits behind a RAM wrapper, which maps it to
# the macros below at the same size.
export SYNTH_MEMORY_MAX_BITS = 4096

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
SCD_MACROS                  = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
                              fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS      = $(foreach m,$(SCD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(SCD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# Floorplan
export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.60

# The arbiter and map unit carries the four ports' request and write data
# buses (3,619 pins), which need a die edge of 347 um, so its core is sized
# for its pins rather than its cells.
ifeq ($(SYNTH_TOP),scd_arb_map)
export CORE_UTILIZATION     = 20
endif

# The training unit is laid out at one rank, which still holds 43,000
# cells, most of them tap registers and sweep compares. Its detailed route
# is given more room than the default.
ifeq ($(SYNTH_TOP),scd_train)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.50
endif

# Placement, clock tree and routing
# Hold is repaired 20 ps past zero because the repair sees global route
# estimates and sign-off uses extracted parasitics.
export HOLD_SLACK_MARGIN   ?= 20
