# Kaimai-PCC synthesis on ASAP7

export PLATFORM        = asap7
export DESIGN_NAME     ?= kpc_top
export DESIGN_NICKNAME = kpc

# Locate the sources
KPC_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
KPC_RTL_DIR ?= $(abspath $(KPC_SYN_DIR)/../rtl)

# Read the file list, whose entries are relative to the repository root
export VERILOG_FILES = $(patsubst rtl/%,$(KPC_RTL_DIR)/%,$(filter %.sv %.v,$(shell cat $(KPC_RTL_DIR)/kpc.f)))
ifeq ($(DESIGN_NAME),kpc_top_pnr)
KPC_PNR_TOP   ?= $(KPC_SYN_DIR)/kpc_top_pnr.sv
VERILOG_FILES += $(KPC_PNR_TOP)
endif
export SDC_FILE      = $(KPC_SYN_DIR)/constraints.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Allow the rail current reciprocal, a 256 x 32 constant table that Yosys
# infers as a read-only memory and maps to logic. Writable arrays below
# 4,096 bits stay on flops, and larger ones are macros.
export SYNTH_MEMORY_MAX_BITS = 8192

# Keep each unit a module of its own, down to the droop front end, so that
# the timing report can name the unit of every cell and path
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100

# RAM macros of the sustained-current ring and the telemetry counters
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout of the reduced top or one of its units
KPC_LAYOUT ?= 0
ifeq ($(KPC_LAYOUT),1)
export CORE_UTILIZATION = 45
# The register read path and the estimator take whole tables in at their
# ports, so their dies are sized for their pins rather than for their cells
ifeq ($(DESIGN_NAME),kpc_cfg_read)
export CORE_UTILIZATION = 17
endif
ifeq ($(DESIGN_NAME),kpc_pwr_est)
export CORE_UTILIZATION = 15
endif
export PLACE_DENSITY    = 0.60
# Repair hold to a small positive margin, so that detailed routing does not
# leave a few picoseconds of negative hold slack on a repaired path
export HOLD_SLACK_MARGIN = 5
endif
