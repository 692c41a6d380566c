LBN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export UNIT            ?= lbn_d2d
export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

# sources
# The full build list serves every unit, because slang elaborates only the top
# it is given.
LBN_FILE_LIST ?= $(LBN_ROOT)/rtl/lbn_d2d.f
export VERILOG_FILES = $(addprefix $(LBN_ROOT)/,$(filter %.sv %.v,$(shell cat $(LBN_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(LBN_ROOT)/rtl
export VERILOG_DEFINES      = -D LBN_RAM_MACROS
export VERILOG_TOP_PARAMS  ?=
export SDC_FILE             = $(LBN_ROOT)/syn/constraints.sdc

# synthesis
# ABC maps each module above the platform keep size on its own. Flat, the
# tracker alone was still in ABC after 30 minutes.
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE    :=

# The four-host tracker and the full top are mapped with ABC's area script.
# The speed script computes structural choices six times per module, and in
# lbn_trk_host half of the SAT calls behind them separate the index decodes of
# its 512 entries. One host then took over 8 minutes of CPU in ABC, and the full
# top did not finish within the hour. The area script computes choices once.
ifneq ($(filter lbn_d2d lbn_cpl_tracker,$(UNIT)),)
export ABC_AREA ?= 1
endif

# The flit FIFOs (6,144 bits) and the packer beat buffer (4,104 bits) are shallow
# flop arrays by choice, so the memory guard is raised to one tile (8,192 bits).
export SYNTH_MEMORY_MAX_BITS = 8192

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# host
export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp
