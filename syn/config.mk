AJK_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM      = asap7
export DESIGN_NAME  ?= ajk_top
export SDC_FILE      = $(AJK_SYN_DIR)/ajk.sdc

# CELLS AND MACROS
# Synthesis maps to all three threshold voltages, so layout loads them all.
export ASAP7_USE_VT  = RVT LVT SLVT
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2

# The sequencer and the output unit take whole configuration or posterior
# words on their ports (about 1,500 and 6,300 pins at four lanes), and the
# host unit drives the whole configuration and takes the soft record (about
# 7,500 pins at four lanes), so their dies are sized by the pins rather than
# the cells.
ifeq ($(DESIGN_NAME),ajk_seq)
export CORE_UTILIZATION  = 25
endif
ifeq ($(DESIGN_NAME),ajk_out)
export CORE_UTILIZATION  = 20
endif
ifeq ($(DESIGN_NAME),ajk_host)
export CORE_UTILIZATION  = 12
endif

# The post-processor's output unit takes the column of every chain stage and
# gives the whole correction (about 2,500 pins at full size), and its
# sequencer has about 700 pins for 950 cells.
ifeq ($(DESIGN_NAME),ajk_osd_out)
export CORE_UTILIZATION  = 10
endif
ifeq ($(DESIGN_NAME),ajk_osd_seq)
export CORE_UTILIZATION  = 25
endif

# Hold is over-repaired by 10 ps so that the parasitics of the routed wires
# do not undo it.
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0

# Share of new cells that the second hold repair may add (percent).
export AJK_HOLD_BUFFER_PERCENT = 40

# HOOKS
export POST_CTS_TCL          = $(AJK_SYN_DIR)/cts_hold.tcl
export POST_DETAIL_ROUTE_TCL = $(AJK_SYN_DIR)/route_report.tcl
export POST_FINAL_REPORT_TCL = $(AJK_SYN_DIR)/signoff_report.tcl
