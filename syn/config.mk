# ============================================================================
# config.mk : ORFS synthesis settings for Omey-QPE
# ============================================================================

# A flat run of omq_top spends well over 100 minutes in the pre-mapping abc
# pass alone. The block is therefore synthesized as its units, each at full
# size and in its own run, plus the glue of omq_top with every unit read as a
# black box (SYNTH_BLACKBOXES). Each run is timed alone, so a path that
# crosses a unit boundary is checked against the port budget of
# constraints.sdc on both sides.
SYNTH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
SYNTH_TOP  ?= omq_top

export DESIGN_NAME     = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)
export PLATFORM        = asap7

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------

# Every unit is elaborated from the full file list, and slang keeps only the
# modules under DESIGN_NAME. The macro models in rtl/macros are never read.
# A block run points SYNTH_RTL at a copy of rtl taken when it starts, so that
# units started later read the same sources.
SYNTH_RTL ?= $(SYNTH_ROOT)/rtl

# The latch model of omq_cg is replaced by the ICG cell, because the flow's
# clock-gate map ties SE low and the model would become a latch and an AND
# that clock-tree synthesis does not treat as a clock gate. The pass-through
# model of omq_dly is replaced by hold buffer cells, which are on the
# platform's dont-use list and so are only placed by hand. omq_buf becomes
# one buffer cell a bit, which synthesis keeps as it is.
export VERILOG_FILES        = $(addprefix $(SYNTH_RTL)/, \
                                $(filter-out common/omq_cg.v common/omq_dly.v common/omq_buf.v, \
                                  $(shell sed -n 's/^rtl\/\(.*\.v\)$$/\1/p' $(SYNTH_RTL)/omq_top.f))) \
                              $(SYNTH_ROOT)/syn/omq_cg.v \
                              $(SYNTH_ROOT)/syn/omq_dly.v \
                              $(SYNTH_ROOT)/syn/omq_buf.v
export VERILOG_INCLUDE_DIRS = $(SYNTH_RTL)/include
export SYNTH_HDL_FRONTEND   = slang
export SDC_FILE             = $(SYNTH_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# Cells of ADDITIONAL_LIBS are black boxes in the slang frontend
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The platform adder map fixes extracted full adders as FAx1 and HAxp5 cells,
# which abc cannot restructure. Left empty, carries take the flow's
# Kogge-Stone map and abc maps the result for speed.
export ADDER_MAP_FILE =

# Large submodules are kept so that the cell count can be attributed inside
# a unit. slang names each module after its instance
# (omq_rd_req$omq_rd.u_eng.u_req).
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000

# The glue run is flat, because keep_hierarchy has no cost for the units it
# reads as black boxes and stops
ifeq ($(SYNTH_TOP),omq_top)
export SYNTH_HIERARCHICAL = 0
endif

# Constants still cross the kept boundaries, so that a multiplier by a
# constant port is reduced as it would be in a flat netlist
export SYNTH_OPT_HIER = 1

# The limit is raised from 4,096 to the 6,489 bits of u_side_fifo (9 x 721)
# in omq_hsh, so that it and u_buf.buf_data_q (16 x 327) stay flops, because
# both are too shallow and wide to fill a macro.
export SYNTH_MEMORY_MAX_BITS = 6489

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# make pnr continues the flow from the netlist of each part (SYNTH_NETLIST_FILES)
# and lays the part out alone, with the same SDC as its synthesis run.

# Half the core is left to the clock tree, the hold buffers of CTS and the
# routing of the wide unit interfaces. The density is the platform's.
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The glue alone has a port for every unit pin (29,778 bits), so its die is
# set by its pins instead, at two tracks of M4 or M5 (96 nm) per pin
ifeq ($(SYNTH_TOP),omq_top)
undefine CORE_UTILIZATION
export DIE_AREA  = 0 0 800 800
export CORE_AREA = 2 2 798 798
endif

# Platform advice for asap7, so that the placer may pack the RAM macros
export MACRO_PLACE_HALO = 2 2

# The hold buffers of omq_dly and the buffers of omq_buf are not marked
# dont_touch, because the placer's timing repair then stops with an error
# at their input pins (RSZ-3006). The floorplan does not remove synthesis
# buffers (REMOVE_ABC_BUFFERS is off), and hold is repaired after CTS.
