# ============================================================================
# config.mk : OpenROAD flow setup for one slice on ASAP7
# ============================================================================

SETS         ?= 256

export PLATFORM           = asap7
export DESIGN_NAME        = eyd_slice
export DESIGN_NICKNAME    = eyd_slice_$(SETS)

# The flow reads the slice as carved by mk/syn.mk, one module per unit
export VERILOG_FILES      = $(WORK_HOME)/eyd_slice_carved.v
export SDC_FILE           = $(abspath $(dir $(DESIGN_CONFIG)))/eyd_slice.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
# FSM extraction did not finish within 8 minutes on the slice, so it is off
export SYNTH_ARGS         = -noabc -nofsm
# every carved unit is kept, so ABC maps one unit at a time
export SYNTH_KEEP_MODULES = $(shell cat $(WORK_HOME)/keep_modules.txt)
# adders take the Kogge-Stone map instead of the platform's full-adder cells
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
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------

export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.55
