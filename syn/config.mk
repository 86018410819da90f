# =============================================================================
# config.mk : ASAP7 flow settings for Crewel-HN
# =============================================================================

# Source root, which run_flow.sh can point at a frozen copy of the tree
ifeq ($(CRW_ROOT),)
  CRW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export CRW_ROOT

export PLATFORM = asap7

# =============================================================================
# Top
# =============================================================================

# SYNTH_TOP selects the design:
#   full    crw_hn at CrwCfgFull, eight slices sharing one slice module
#   small   crw_hn at CrwCfgSmall, the netlist of make gate-test
#   layout  one slice at CrwCfgLayout, the layout partition
#   slice   one slice at CrwCfgFull
#   xbar    the crossbar at CrwCfgFull
SYNTH_TOP ?= full

CRW_TOP_full   = crw_hn_full
CRW_TOP_small  = crw_hn_small
CRW_TOP_layout = crw_slice_layout
CRW_TOP_slice  = crw_slice_full
CRW_TOP_xbar   = crw_xbar_full

# PNR_UNIT names one unit of the layout slice instead, built from its own
# wrapper crw_<unit>_layout.sv at CrwCfgLayout
ifneq ($(PNR_UNIT),)
  export DESIGN_NAME = crw_$(PNR_UNIT)_layout
  ifeq ($(wildcard $(CRW_ROOT)/syn/$(DESIGN_NAME).sv),)
    $(error PNR_UNIT '$(PNR_UNIT)' has no wrapper syn/$(DESIGN_NAME).sv)
  endif
else
  export DESIGN_NAME = $(CRW_TOP_$(SYNTH_TOP))
  ifeq ($(DESIGN_NAME),)
    $(error SYNTH_TOP must be full, small, layout, slice or xbar, not '$(SYNTH_TOP)')
  endif
endif

# =============================================================================
# Sources
# =============================================================================

# Nested .f lists are expanded here because VERILOG_FILES must name files
CRW_RTL_FILES := $(shell cd $(CRW_ROOT) && awk ' \
  function list(name, line, word) { \
    while ((getline line < name) > 0) { \
      if (line ~ /^[ \t]*-f[ \t]/) { split(line, word, " "); list(word[2]) } \
      else if (line ~ /[^ \t]/ && line !~ /^[ \t]*\/\//) print line \
    } \
    close(name) \
  } \
  BEGIN { list("rtl/crw_hn.f") }')

export VERILOG_FILES = $(addprefix $(CRW_ROOT)/,$(CRW_RTL_FILES)) \
                       $(CRW_ROOT)/syn/asap7_macros_bb.v \
                       $(CRW_ROOT)/syn/$(DESIGN_NAME).sv
export SDC_FILE      = $(CRW_ROOT)/syn/constraints.sdc

# The flow already reads with -D SYNTHESIS and --ignore-assertions
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   =
export SYNTH_ARGS         = -noabc

# Full adders are left to abc, so no adder map
export ADDER_MAP_FILE =

# The small top maps with the flow's area script of abc, because the speed
# script ran for hours on the crossbar's retry managers at full size, and the
# small top has the same 16 core ports and 8 slices
ifeq ($(DESIGN_NAME),crw_hn_small)
  export ABC_AREA ?= 1
endif

# Every unit above 1,000 gates keeps its own module, so the report gives cells
# by unit
export SYNTH_HIERARCHICAL ?= 1

# The reader builds one module per slice instance. The whole-block tops retype
# the eight slices to one module before synthesis, so the slice is mapped once.
ifneq ($(filter crw_hn_full crw_hn_small,$(DESIGN_NAME)),)
  export SYNTH_CANONICALIZE_TCL = $(CRW_ROOT)/syn/share_slices.tcl
endif

# =============================================================================
# Macros
# =============================================================================

# Every kind that the RAM wrappers choose at CrwCfgFull or CrwCfgLayout, and
# at CrwCfgSmall
ifeq ($(DESIGN_NAME),crw_hn_small)
  CRW_MACROS = fakeram7_64x28 \
               fakeregfile_64x64 \
               fakeregfile_32x46
else
  CRW_MACROS = fakeram7_2048x39 \
               fakeram7_256x256 \
               fakeregfile_64x64 \
               fakeregfile_32x46
endif

export ADDITIONAL_LEFS = $(foreach macro,$(CRW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CRW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Corners
# =============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

# A tracker unit takes the line address of every entry as a port, so its pins
# need a longer die edge than its cells. Those units are floorplanned at a lower
# utilization, and pins are placed on M6 and M7 as well as M4 and M5.
CRW_UTILIZATION_trk_queue = 25
CRW_UTILIZATION_trk_state = 30
CRW_UTILIZATION_trk_issue = 30

# The merge buffer's 27 register files with their 6 um halos take about
# 14,000 um2, twice its standard cells at placement density. At 40% the macro
# placer found no room for the cells (MPL-0065).
CRW_UTILIZATION_dat_mbuf  = 20

export CORE_UTILIZATION  = $(or $(CRW_UTILIZATION_$(PNR_UNIT)),40)
export IO_PLACER_H       = M4 M6
export IO_PLACER_V       = M5 M7
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 6 6

# Rows stop 3 um short of each macro. Between two halos a channel is then at
# least 12 um wide and holds 6 um of rows, which the power grid can strap. With
# the small register-file macros of the error rings a 2 um halo left channels
# too narrow to strap (PDN-0179).
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# =============================================================================
# Clock-tree synthesis
# =============================================================================

# The reset exceptions of constraints.sdc are removed here, so that recovery
# and removal are repaired and timed from this stage on
export PRE_CTS_TCL = $(CRW_ROOT)/syn/cts_reset.tcl

# The port delays move to sinks of the built tree before timing is repaired,
# so the flow's repair is run from the hook after clock-tree synthesis
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(CRW_ROOT)/syn/cts_io.tcl
