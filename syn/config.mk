# =============================================================================
# config.mk : OpenROAD flow settings for one unit at the reduced size
# =============================================================================
# Run from the repository with: make pnr PNR_UNITS=pmt_csr (or a partition of
# syn/partitions.tsv, PNR_UNITS=pmt_box.core)
# (make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk PMT_UNIT=pmt_csr)

PMT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PMT_UNIT ?= pmt_csr

export PLATFORM        = asap7
export DESIGN_NAME     = $(firstword $(subst ., ,$(PMT_UNIT)))
export DESIGN_NICKNAME = $(PMT_UNIT)

# A layout partition (pmt_box.core) is cut out of its unit after elaboration
# and keeps the unit's module name, so the same SDC applies to its ports
ifneq ($(DESIGN_NAME),$(PMT_UNIT))
export PMT_PARTITION          = $(PMT_UNIT)
export SYNTH_CANONICALIZE_TCL = $(PMT_ROOT)/syn/partition.tcl
endif

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# The unit tops keep their interface ports, which slang flattens into ports
# named interface.signal (fine.valid).
PMT_FILE_LIST := $(shell cd $(PMT_ROOT) && syn/flatten_filelist.sh rtl/pmt_reduced.f)

export VERILOG_FILES      = $(addprefix $(PMT_ROOT)/,$(filter-out +%,$(PMT_FILE_LIST)))
export VERILOG_DEFINES    = -D PMT_SIZE_REDUCED -D PMT_USE_MACROS
export SDC_FILE           = $(PMT_ROOT)/syn/unit.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Every RAM wrapper over 4,096 bits is tiled onto macros, and so is a smaller
# one whose instance lowers MACRO_MIN_BITS (the queues of pmt_mem). Three larger arrays
# remain in logic at this size: the 2,048 x 25 zero-DM reciprocal ROM of
# pmt_nrm, the two-entry accumulator bank of pmt_sb2 and the beat FIFO of the
# pmt_sb1 writer. The flow's memory limit is raised so that they map to cells,
# and make synth lists every array left outside the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 65536

# -----------------------------------------------------------------------------
# Platform macros
# -----------------------------------------------------------------------------
PMT_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
              fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
              fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28

export ADDITIONAL_LEFS  = $(foreach macro,$(PMT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PMT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The macro placer packs macros edge to edge at the halo distance. A halo of
# 4 um with a placement blockage of 2 um leaves rows, with their power rails,
# between packed macros for the tie cells of unused macro inputs, which
# legalization could not place when pmt_rob's macros were packed at 2 um.
export MACRO_PLACE_HALO    = 4 4
export MACRO_BLOCKAGE_HALO = 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Setup and hold slack of each corner, written next to the final report
export POST_FINAL_REPORT_TCL = $(PMT_ROOT)/syn/corner_report.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40

# Blocks whose macros with their halos would take more than about half of a
# floorplan at 40 % get a lower utilization, because the macro placer finds
# no packing for them (pmt_box.core 85 %, pmt_sb2 80 %, pmt_sb1.tiles 92 %,
# pmt_sb1.lanes 87 %, pmt_sb1.core 88 % at 40 %)
PMT_UTILIZATION_pmt_box.core   = 25
PMT_UTILIZATION_pmt_sb2        = 25
PMT_UTILIZATION_pmt_sb1.tiles  = 22
PMT_UTILIZATION_pmt_sb1.lanes  = 23
PMT_UTILIZATION_pmt_sb1.core   = 24
ifneq ($(PMT_UTILIZATION_$(PMT_UNIT)),)
export CORE_UTILIZATION  = $(PMT_UTILIZATION_$(PMT_UNIT))
endif
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60

# Hold is repaired at CTS and global routing with estimated wires; the margin
# covers what the routed wires take back at BC (22 ps on pmt_rob without it)
export HOLD_SLACK_MARGIN = 50

# Setup is repaired with a margin as well, because the hold buffers on input
# paths and the routed wires took 3.3 ps more than pmt_rob's slack at WC
export SETUP_SLACK_MARGIN = 40
export NUM_CORES        := $(shell nproc)
