# ============================================================================
# config_top.mk : OpenROAD flow setup for the top-level logic on ASAP7
# ============================================================================

include $(dir $(DESIGN_CONFIG))config.mk

# The top is read as carved by mk/syn.mk, with the slices cut out
export DESIGN_NAME        = eyd_llc
export DESIGN_NICKNAME    = eyd_llc_top
export VERILOG_FILES      = $(WORK_HOME)/eyd_llc_carved.v
export SDC_FILE           = $(abspath $(dir $(DESIGN_CONFIG)))/eyd_llc_top.sdc
