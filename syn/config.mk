# a unit of the top level
BLOCK ?= csr
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)

# UNITS
# module and the top-level parameters that it takes
MODULE_core_if := lvl_core_if
MODULE_alloc := lvl_alloc
MODULE_share_ctrl := lvl_share_ctrl
MODULE_ld_pipe0 := lvl_ld_pipe
MODULE_ld_pipe1 := lvl_ld_pipe
MODULE_st_pipe := lvl_st_pipe
MODULE_dtlb := lvl_dtlb
MODULE_lq := lvl_lq
MODULE_sq := lvl_sq
MODULE_mdp := lvl_mdp
MODULE_dcache := lvl_dcache
MODULE_miss := lvl_miss
MODULE_amo := lvl_amo
MODULE_pf := lvl_pf
MODULE_csr := lvl_csr
MODULE_ras := lvl_ras

PARAMS_core_if := THREADS
PARAMS_alloc := THREADS LQ_ENTRIES SQ_ENTRIES
PARAMS_share_ctrl := THREADS LQ_ENTRIES
PARAMS_st_pipe := SQ_ENTRIES
PARAMS_dtlb := THREADS
PARAMS_lq := THREADS LQ_ENTRIES
PARAMS_sq := THREADS SQ_ENTRIES
PARAMS_mdp := THREADS
PARAMS_miss := THREADS MSHR_ENTRIES
PARAMS_amo := THREADS
PARAMS_pf := THREADS
PARAMS_csr := THREADS MSHR_ENTRIES

# SIZES
# the shipped builds of the top-level make file
THREADS_default := 4
LQ_ENTRIES_default := 72
SQ_ENTRIES_default := 48
MSHR_ENTRIES_default := 16
THREADS_t2 := 2
LQ_ENTRIES_t2 := 32
SQ_ENTRIES_t2 := 16
MSHR_ENTRIES_t2 := 4

# The load and store queues are laid out at the reduced build, because at
# the default build they hold 222,000 and 144,000 cells (make synth).
SIZE_lq := t2
SIZE_sq := t2
SIZE ?= $(or $(SIZE_$(BLOCK)),default)

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(MODULE_$(BLOCK))
export DESIGN_NICKNAME = $(BLOCK)
export FLOW_VARIANT = $(SIZE)
# Only the block's own files are read, because the run record of synthesis,
# from which the block's RTL record is taken, lists at most 64 inputs.
export VERILOG_FILES := $(shell python3 $(SYN_DIR)/block_files.py $(ROOT_DIR)/rtl/lvl_top.f $(DESIGN_NAME))
$(if $(VERILOG_FILES),,$(error no files found for block $(BLOCK)))
export VERILOG_INCLUDE_DIRS = $(ROOT_DIR)/rtl
export VERILOG_TOP_PARAMS = $(foreach name,$(PARAMS_$(BLOCK)),$(name) $($(name)_$(SIZE))) \
  $(if $(filter ld_pipe%,$(BLOCK)),PIPE $(patsubst ld_pipe%,%,$(BLOCK)))
export SDC_FILE = $(SYN_DIR)/lvl_block.sdc
export SYNTH_HIERARCHICAL = 0

# MACROS
MACROS := fakeram7_256x32 fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Blocks with many ports for their logic get a larger die, because the pins
# need the perimeter. The pins take every track for the same reason.
UTILIZATION_core_if := 10
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(BLOCK)),50)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/port_buffers.tcl
export PLACE_DENSITY_LB_ADDON = 0.1
export NUM_CORES ?= 4
