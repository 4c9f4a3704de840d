# Sawfish-LSU flow configuration (ASAP7)

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

# Design. SYNTH_TOP names one unit to synthesize it alone from the same
# build list and constraints, with its own ports taken as block ports.
export PLATFORM = asap7
SYNTH_TOP ?= sfl_lsu
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)
SYNTH_BUILD ?= default
export SYNTH_BUILD

# Read the build list through slang. Only the black-box stubs go in
# VERILOG_FILES, because the macro simulation models must never be read.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(sort $(wildcard $(PROJECT_DIR)/rtl/common/macros/synth_stubs/*.v))
export SYNTH_SLANG_ARGS = -F $(PROJECT_DIR)/rtl/builds/$(SYNTH_BUILD).f

# Raise the slang loop limit, because the 64-entry age and CAM matrices
# unroll 4,096 times and the default stops at 4,000
export SYNTH_SLANG_ARGS += --unroll-limit=65536

export SYNTH_ARGS = -noabc
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Memory macros behind the RAM wrappers
MACROS = fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Corners. The macro Liberty files have one corner, so both corners use it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep the Kogge-Stone adder mapping, with no full-adder cell extraction
export ADDER_MAP_FILE :=

export NUM_CORES := $(shell nproc)

# Keep the unit hierarchy, so that ABC maps each large module on its own.
# Flat, ABC gets the whole design as one netlist and does not finish.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000

# Layout. A unit has a few hundred to a few thousand ports on a small core,
# so a low utilization leaves the edge long enough for the pins.
export CORE_UTILIZATION ?= 40

# Place the cache at 30% with a 5 um halo round its macros. At 40% and 2 um
# the power grid could not connect the M2 channels left between the macros
# (PDN-0179), and a 10 um halo at 40% left the macro placer no legal spot
# (MPL-0065).
ifeq ($(SYNTH_TOP),sfl_dcache)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 5 5
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Take 70% of M2 and 60% of M3 from global routing in the units of about
# 28,000 cells and more, against 25% on every layer in the platform. At 25%
# the sfl_sq run (sq12) loaded M2 to 44% and M3 to 39% and left M6 and M7
# below 1%, and 11,895 of the 15,265 violations after the first detailed
# routing pass were on M2. At 70% and 60% global routing of the same
# placement moves 58% of the M2 wiring and 36% of the M3 wiring up to M4 to
# M7, with no overflow and 1% more wire.
PNR_DERATED_UNITS := sfl_mdp sfl_sb sfl_sq sfl_dtlb sfl_mshr sfl_dcache sfl_lq
ifneq ($(filter $(SYNTH_TOP),$(PNR_DERATED_UNITS)),)
export FASTROUTE_TCL = $(SYN_DIR)/pnr/fastroute.tcl
export SFL_GRT_ADJUST_M2 = 0.7
export SFL_GRT_ADJUST_M3 = 0.6
endif

# Fix hold with 10 ps to spare at CTS and global route, because the
# extracted parasitics of the routed design differ from the estimates that
# the repair works on.
export HOLD_SLACK_MARGIN = 10
