# Memory BIST collar OpenROAD flow configuration

BDF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BDF_COLLAR ?= largest

ifeq ($(filter $(BDF_COLLAR),largest reduced),)
  $(error BDF_COLLAR must be largest or reduced, not '$(BDF_COLLAR)')
endif

export DESIGN_NAME = bdf_mbist_collar
export DESIGN_NICKNAME = bdf_mbist_collar$(if $(filter reduced,$(BDF_COLLAR)),_reduced)
export PLATFORM = ihp-sg13g2

# Sources from the collar's file list
BDF_SOURCES := $(shell grep -v '^[-+]' $(BDF_ROOT)/rtl/bdf_mbist_collar.f)
ifeq ($(strip $(BDF_SOURCES)),)
  $(error no sources read from $(BDF_ROOT)/rtl/bdf_mbist_collar.f)
endif
export VERILOG_FILES = $(addprefix $(BDF_ROOT)/,$(BDF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(BDF_ROOT)/rtl/include

# Collar sizes
# The largest collar is at the top of every parameter range. The reduced collar, which
# make pnr-collar lays out, narrows DATA_WIDTH alone. At 80 bits it has 31,765 cells after
# synthesis and routes in about an hour and a half on four threads, where 108 bits (39,014
# cells) did not finish its detailed routing in two attempts.
BDF_COLLAR_LARGEST := BUS_ADDR_WIDTH=16 ADDR_WIDTH=16 DATA_WIDTH=128 COL_MUX=8 \
  READ_LATENCY=2 SPARE_ROWS=4 SPARE_COLS=2
BDF_COLLAR_REDUCED := DATA_WIDTH=80
BDF_COLLAR_OVERRIDES := $(if $(filter reduced,$(BDF_COLLAR)),$(BDF_COLLAR_REDUCED))
BDF_COLLAR_SIZES := $(foreach p,$(BDF_COLLAR_LARGEST),\
  $(or $(filter $(firstword $(subst =, ,$(p)))=%,$(BDF_COLLAR_OVERRIDES)),$(p)))
ifneq ($(filter-out $(BDF_COLLAR_SIZES),$(BDF_COLLAR_OVERRIDES)),)
  $(error reduced sizes name a parameter missing from the largest collar)
endif
export VERILOG_TOP_PARAMS = $(strip $(subst =, ,$(BDF_COLLAR_SIZES)))

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(BDF_ROOT)/syn/bdf_mbist_collar.sdc
export TMPDIR = /tmp

# Global routing, as for the block (see config.mk)
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT ?= 0.5

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# test_en reaches every memory and CUT logic port through the test multiplexers within
# 1.3 ns of setup budget, and the routed wires add to the estimate of placement, so
# setup is repaired with a margin too.
export SETUP_SLACK_MARGIN = 0.3

# Floorplan
export CORE_MARGIN = 20
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Layout run time
export NUM_CORES ?= 4
