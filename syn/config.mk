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
# The macro models are for simulation only, the flow takes the macros from their views
export VERILOG_FILES = $(addprefix $(QPH_ROOT)/,$(filter-out rtl/macro/%,$(filter %.sv %.v,$(QPH_LIST_ENTRIES))))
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

# Memory macros that the RAM wrappers instantiate
QPH_MACROS = fakeram7_128x64 fakeram7_256x32 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(QPH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(QPH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The elastic buffer of qph_msd2 (64 x 88 bits in qph_async_fifo) has two
# clocks and a read without a register, which no macro offers, so it stays in
# flops. Raise the flow limit for the blocks that contain it.
ifneq ($(filter qph_msd2 qph_gmii_top qph_axis_top,$(DESIGN_NAME)),)
  export SYNTH_MEMORY_MAX_BITS = 5632
endif
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# A unit laid out alone can have more port bits than there are pin positions
# on the edge of its core at 45 % utilization (qph_link 2,565 bits on 1,122 um2,
# qph_eq_bank 2,535 on 1,282 um2, qph_eq_train 1,005 on 351 um2). The pin
# placer puts a pin on every second M4 or M5 track, about ten pins per um of
# edge. Lower the utilization of these units so that the edge is long enough,
# because their ports are internal nets in the top. qph_mgmt_eq_cfg has 1,009
# port bits on 53 um2, where even 20 % leaves about 700 positions, so it goes
# at 6 %.
QPH_PIN_LIMITED = qph_link qph_eq_bank qph_eq_train
QPH_PIN_BOUND = qph_mgmt_eq_cfg
ifneq ($(filter $(QPH_PIN_LIMITED),$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 20
endif
ifneq ($(filter $(QPH_PIN_BOUND),$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 6
endif

# A fakeregfile_128x64 with its halo is 37.6 um tall, more than the side of
# the square core of qph_ram_1r1w at 45 % (35.4 um), so the wrapper alone goes
# at 25 %.
QPH_MACRO_BOUND = qph_ram_1r1w
ifneq ($(filter $(QPH_MACRO_BOUND),$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 25
endif
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
