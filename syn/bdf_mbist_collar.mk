# Memory BIST collar OpenROAD flow configuration, largest collar

BDF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = bdf_mbist_collar
export DESIGN_NICKNAME = bdf_mbist_collar
export PLATFORM = ihp-sg13g2

# Sources from the collar's file list
BDF_SOURCES := $(shell grep -v '^[-+]' $(BDF_ROOT)/rtl/bdf_mbist_collar.f)
ifeq ($(strip $(BDF_SOURCES)),)
  $(error no sources read from $(BDF_ROOT)/rtl/bdf_mbist_collar.f)
endif
export VERILOG_FILES = $(addprefix $(BDF_ROOT)/,$(BDF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(BDF_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = BUS_ADDR_WIDTH 16 ADDR_WIDTH 16 DATA_WIDTH 128 COL_MUX 8 \
  READ_LATENCY 2 SPARE_ROWS 4 SPARE_COLS 2

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(BDF_ROOT)/syn/bdf_mbist_collar.sdc
export TMPDIR = /tmp

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Floorplan
export CORE_MARGIN = 20
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
