# ============================================================================
# syn.mk : slice synthesis and timing on ASAP7
# ============================================================================

SYN_BUILD   := $(BUILD)/syn
SYN_SETS    ?= 256 2048
SYN_CORES   ?= 2
SYN_RTL     := $(shell grep -v '^//' rtl/eyd_slice.f) $(SYN_EXTRA)
SYN_LIBS    := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeregfile_128x64.lib)
SYN_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(CURDIR)/$(SYN_BUILD)/sets$(1) \
               SETS=$(1) NUM_CORES=$(SYN_CORES)

.PHONY: synth area $(addprefix synth-,256 2048)

synth: $(addprefix synth-,$(SYN_SETS))

# flat elaboration, flow synthesis, then WC timing of the mapped netlist
$(addprefix synth-,256 2048): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_BUILD)/sets$*
	@TMPDIR=/tmp $(YOSYS) -q -l $(SYN_BUILD)/sets$*/elab.log \
	  -p "$(foreach lib,$(SYN_LIBS),read_liberty -lib $(lib);) \
	      read_slang -D SYNTHESIS -D EYD_ASAP7_MACROS --ignore-assertions \
	        --unroll-limit=1000000 --top eyd_slice -G Sets=$* $(SYN_RTL); \
	      proc; memory_collect; memory_map; bwmuxmap; opt_clean; \
	      write_verilog -noattr $(SYN_BUILD)/sets$*/eyd_slice_flat.v" \
	  || { echo "synth: elaboration failed at Sets=$*"; exit 1; }
	@cd $(SYN_BUILD)/sets$* && TMPDIR=/tmp $(call SYN_FLOW,$*) synth > flow.log 2>&1 \
	  || { tail -n 30 flow.log; echo "synth: flow failed at Sets=$*"; exit 1; }
	@rm -f $(SYN_BUILD)/sets$*/timing.rpt
	@cd $(SYN_BUILD)/sets$* && $(call SYN_FLOW,$*) run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing > timing.log 2>&1; \
	  grep -q '^SUMMARY' timing.rpt 2>/dev/null \
	  || { tail -n 30 timing.log; echo "synth: timing failed at Sets=$*"; exit 1; }
	@cat $(SYN_BUILD)/sets$*/timing.rpt

# ----------------------------------------------------------------------------
# Generic gate count per unit
# ----------------------------------------------------------------------------

# Quick size check before a flow run: hierarchy kept, no optimization, no
# cell library, macros counted as one cell each.
AREA_SETS ?= 256

area:
	@mkdir -p $(SYN_BUILD)/area
	@TMPDIR=/tmp $(YOSYS) -q -l $(SYN_BUILD)/area/area.log \
	  -p "$(foreach lib,$(SYN_LIBS),read_liberty -lib $(lib);) \
	      read_slang -D SYNTHESIS -D EYD_ASAP7_MACROS --ignore-assertions --keep-hierarchy \
	        --unroll-limit=1000000 --top eyd_slice -G Sets=$(AREA_SETS) $(SYN_RTL); \
	      hierarchy -top eyd_slice; proc; memory_collect; memory_map; techmap; \
	      tee -q -o $(SYN_BUILD)/area/stat.json stat -json" \
	  || { echo "area: elaboration failed at Sets=$(AREA_SETS)"; exit 1; }
	@python3 syn/area_table.py $(SYN_BUILD)/area/stat.json eyd_slice | tee $(SYN_BUILD)/area/area.rpt
