# Bideford-LBIST OpenROAD flow configuration

BDF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BDF_BUILD ?= large
BDF_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
BDF_MACRO := RM_IHPSG13_1P_256x64_c2_bm_bist

ifeq ($(filter $(BDF_BUILD),small large),)
  $(error BDF_BUILD must be small or large, not '$(BDF_BUILD)')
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
BDF_PARAMS := $(shell sed -n 's/^-G\([A-Za-z_0-9]*\)=\(.*\)$$/\1 \2/p' $(BDF_ROOT)/rtl/bdf_lbist_$(BDF_BUILD).f)
ifeq ($(strip $(BDF_PARAMS)),)
  $(error no parameters read from $(BDF_ROOT)/rtl/bdf_lbist_$(BDF_BUILD).f)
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

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
