# Quince-PHY flow configuration

QPH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= qph_thp
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources from the top's own file list, or the unit list
QPH_FILE_LIST ?= $(firstword $(wildcard $(QPH_ROOT)/rtl/$(DESIGN_NAME).f) $(QPH_ROOT)/rtl/qph_units.f)
QPH_LIST_ENTRIES := $(shell sed -e 's://.*$$::' $(QPH_FILE_LIST))
QPH_LIST_OTHER := $(filter-out %.sv %.svh %.v,$(QPH_LIST_ENTRIES))
ifneq ($(QPH_LIST_OTHER),)
  $(error $(QPH_FILE_LIST): cannot read entries $(QPH_LIST_OTHER))
endif
export VERILOG_FILES = $(addprefix $(QPH_ROOT)/,$(filter %.sv %.v,$(QPH_LIST_ENTRIES)))
export VERILOG_INCLUDE_DIRS = $(QPH_ROOT)/rtl/common
export SDC_FILE = $(QPH_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export ABC_CLOCK_PERIOD_IN_PS = 3077

# Corners, slow first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
