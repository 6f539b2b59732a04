# ============================================================================
# config.mk : OpenROAD flow setup for one slice unit on ASAP7
# ============================================================================

ifeq ($(PNR_UNIT),)
$(error PNR_UNIT is not set)
endif

export PLATFORM           = asap7
export DESIGN_NAME        = eyd_pnr_$(PNR_UNIT)
export DESIGN_NICKNAME    = eyd_pnr_$(PNR_UNIT)

# The block is the unit's carved modules of the Sets=256 slice
export VERILOG_FILES      = $(WORK_HOME)/eyd_pnr.v
export SDC_FILE           = $(abspath $(dir $(DESIGN_CONFIG)))/eyd_pnr.sdc

# Port budgets of the block, read by the SDC
export PNR_PORT_BUDGETS   = $(WORK_HOME)/port_budgets.txt

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc -nofsm
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

MACROS                    = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Every signal pin of the data macro lies on its left edge in M4. The data
# array's first detailed route left 43 pins unroutable in a 4 um gap in
# front of such an edge, so that block keeps 10 um clear beside each macro,
# as the platform does, and 2 um above and below, where no pin lies.
HALO_data_array           = 10 2
export MACRO_PLACE_HALO   = $(or $(HALO_$(PNR_UNIT)),2 2)
export GDS_ALLOW_EMPTY    = fake.*

# The macro placer turned every data macro so that its clock pin lay on the
# die edge, about 165 um from the nearest free site, and the cts step left
# those pins 760 ps behind the flip-flops at BC. The data macros are
# mirrored so that their clock pins face the channel between the two macro
# rows, where the clock buffers are placed. The same hook then moves each
# data macro in x, by the smallest step, so that the M5 track nearest its pin
# edge runs just outside the macro and no M5 power stripe comes within
# 0.5 um of that edge. The second detailed route found no path to the pins
# of a column whose M5 track crossed the pins inside the macro outline
# (DRT-0255), and a stripe beside the edge shorted the pin vias.
export POST_MACRO_PLACE_TCL = $(if $(filter data_array,$(PNR_UNIT)),$(abspath $(dir $(DESIGN_CONFIG)))/macro_clock_side.tcl)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# A block with many ports needs a die perimeter that holds every pin, so
# its utilization is lowered until the pins fit (PPL-0024 at 40 %). The
# tag pipeline's 30 macros left no free site near a clock buffer of the cts
# step at 40 % (DPL-0036), so the block of the tag pipeline and stage P
# keeps the 30 % of the tag pipeline alone. Its 2,221 port bits are fewer
# than the 2,747 that fit the smaller core of the tag pipeline at 30 %. The
# data array's three rows of ten macros with their 20 um pin channels fit
# a core of 35 %. The slice's own logic (glue) has about 930 port bits for
# 1,500 cells, so its core is set by its pins. The first detailed routes of
# the AXI master and of the arbiter block left thousands of M2 end-of-line
# and spacing violations between closely packed cells, so both get a larger
# core and every block but the data array a lower placement density than
# the platform's 0.60.
UTILIZATION_tag_p         = 30
UTILIZATION_arb_maint     = 30
UTILIZATION_axi_master    = 30
UTILIZATION_pipe_wd       = 14
UTILIZATION_out_err       = 15
UTILIZATION_data_array    = 35
UTILIZATION_glue          = 4

export CORE_UTILIZATION   = $(or $(UTILIZATION_$(PNR_UNIT)),40)
DENSITY_data_array        = 0.60

export PLACE_DENSITY      = $(or $(DENSITY_$(PNR_UNIT)),0.45)

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------

# No dummy loads, because one placed among the AXI master's macros found no
# legal site (DPL-0036).
export CTS_ARGS           = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
export SKIP_CTS_REPAIR_TIMING = 0

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# The hold repair after global routing closed the paths into the write data
# pins of the tag, line buffer and writeback macros to within a fraction of
# a picosecond, and the incremental route that follows it reopened them by
# up to 30 ps at BC. Every block is repaired for hold to 40 ps above 0, so
# the route's change stays inside the margin.
export HOLD_SLACK_MARGIN  = 40

# The setup repair after cts and after global routing works to 50 ps above
# 0, and the hold repair keeps that much setup slack, because the detailed
# route and the extracted parasitics of the final report add delay that the
# estimates of those steps do not show.
export SETUP_SLACK_MARGIN = 50
