# Bideford-LBIST OpenROAD flow configuration

BDF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BDF_BUILD ?= large
BDF_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
BDF_MACRO := RM_IHPSG13_1P_256x64_c2_bm_bist

ifeq ($(filter $(BDF_BUILD),small large reduced),)
  $(error BDF_BUILD must be small, large or reduced, not '$(BDF_BUILD)')
endif

export DESIGN_NAME = bdf_lbist_top
export DESIGN_NICKNAME = bdf_lbist_$(BDF_BUILD)
export PLATFORM = ihp-sg13g2

# Sources from the shipped file list, with the IHP RAM wrapper
BDF_SOURCES := $(shell grep -v '^[-+]' $(BDF_ROOT)/rtl/bdf_lbist.f)
ifeq ($(strip $(BDF_SOURCES)),)
  $(error no sources read from $(BDF_ROOT)/rtl/bdf_lbist.f)
endif
BDF_SOURCES := $(patsubst rtl/tech/bdf_ram_1p.v,rtl/tech/ihp/bdf_ram_1p.v,$(BDF_SOURCES))
export VERILOG_FILES = $(addprefix $(BDF_ROOT)/,$(BDF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(BDF_ROOT)/rtl/include

# Top parameters from the build's file list
# The reduced build is the large build with 16 chains, one session, one seed, two test
# points of each kind and the first two memories of its table. It keeps the 64-bit ring
# and MISR, 16 channels, 8 domains, 1024-cell chains, the golden RAM macro, MBIST_PIPE 2
# and the stream ports. It synthesizes to 43,611 cells, 11,936 of them buffers that the
# floorplan removes.
BDF_REDUCED := NUM_CHAINS=16 NUM_SESSIONS=1 NUM_SEEDS=1 NUM_TP_CTRL=2 NUM_TP_OBS=2 NUM_MEMS=2
BDF_LIST := $(BDF_ROOT)/rtl/bdf_lbist_$(if $(filter reduced,$(BDF_BUILD)),large,$(BDF_BUILD)).f
# BDF_SET_PARAMS replaces more of them, NAME=VALUE each, after the reduced sizes
BDF_OVERRIDES := $(if $(filter reduced,$(BDF_BUILD)),$(BDF_REDUCED)) $(BDF_SET_PARAMS)
BDF_BAD_OVERRIDES := $(strip $(foreach p,$(BDF_OVERRIDES),$(if $(findstring =,$(p)),,$(p))))
ifneq ($(BDF_BAD_OVERRIDES),)
  $(error parameter overrides must be NAME=VALUE, not '$(BDF_BAD_OVERRIDES)')
endif
# The file list escapes the quote of a sized literal for slang, so drop the backslash
BDF_PARAMS := $(shell sed -n $(foreach p,$(BDF_OVERRIDES),-e 's/^-G$(firstword $(subst =, ,$(p)))=.*$$/-G$(p)/') \
  -e 's/\\//g' -e 's/^-G\([A-Za-z_0-9]*\)=\(.*\)$$/\1 \2/p' $(BDF_LIST))
ifeq ($(strip $(BDF_PARAMS)),)
  $(error no parameters read from $(BDF_LIST))
endif
ifneq ($(filter-out $(BDF_PARAMS),$(foreach p,$(BDF_OVERRIDES),$(firstword $(subst =, ,$(p))))),)
  $(error parameter overrides name a parameter missing from $(BDF_LIST))
endif
export VERILOG_TOP_PARAMS = $(BDF_PARAMS)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(BDF_ROOT)/syn/bdf_lbist.sdc
export TMPDIR = /tmp

# Golden RAM macro
export ADDITIONAL_LEFS = $(BDF_SRAM)/lef/$(BDF_MACRO).lef
export ADDITIONAL_SLOW_LIBS = $(BDF_SRAM)/lib/$(BDF_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(BDF_SRAM)/lib/$(BDF_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(BDF_SRAM)/lib/$(BDF_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(BDF_SRAM)/gds/$(BDF_MACRO).gds

# The slang front end blackboxes Liberty cells only when ADDITIONAL_LIBS is set.
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Global routing
# The platform's script derates every routing layer by only 5%, which left Metal2
# with more wire than the detailed router could place without spacing violations.
# The flow's own rule derates Metal2 to Metal5 by ROUTING_LAYER_ADJUSTMENT instead.
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT ?= 0.5

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The golden RAM macro's data inputs lost up to 0.29 ns of hold slack from global to
# detailed routing, so the builds with the macro repair hold with a wider margin.
ifneq ($(filter large reduced,$(BDF_BUILD)),)
  export HOLD_SLACK_MARGIN = 0.35
endif

# Floorplan
# The core ring needs 20 um between die and core and a core of at least 100 um.
export CORE_MARGIN = 20
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Layout run time
export NUM_CORES ?= 4

# Power grid, with straps for the golden RAM macro where the build has one
ifneq ($(filter large reduced,$(BDF_BUILD)),)
  export PDN_TCL = $(BDF_ROOT)/syn/pdn.tcl
endif
