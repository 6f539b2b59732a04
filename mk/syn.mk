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

# units mapped one level deeper, because ABC time grows fast with module size
SYN_SPLIT   ?= u_pipe_p,u_pipe_p.u_proto,u_trk_file,u_axi_master,u_axi_master.u_read,u_axi_master.u_fill,u_wb_buf
SYN_YOSYS    = cd $(SYN_BUILD)/sets$(1) && TMPDIR=/tmp $(YOSYS) -q
SYN_READ     = $(foreach lib,$(SYN_LIBS),read_liberty -lib $(lib);) \
               read_slang -D SYNTHESIS -D EYD_ASAP7_MACROS --ignore-assertions \
                 --unroll-limit=1000000 --top eyd_slice -G Sets=$(1) \
                 $(abspath $(SYN_RTL))

.PHONY: synth area $(addprefix synth-,256 2048)

synth: $(addprefix synth-,$(SYN_SETS))

# ----------------------------------------------------------------------------
# Flat elaboration carved into one module per unit
# ----------------------------------------------------------------------------

# The slice is elaborated flat, because a hierarchical read ties undriven
# modport outputs to x. Cells are then moved back into one module per unit
# so that ABC maps each unit on its own. splitnets -driver comes first,
# because submod turns a net driven in two units into an inout port.
# submod numbers the unit ports of unnamed nets in memory order, so
# carve_ports.py deals the numbers out again in the order of the unit's
# cells. read_json gives every alias of a net a wire of its own, and
# opt_clean joins them again.
.PRECIOUS: $(SYN_BUILD)/sets%/eyd_slice_carved.v

$(SYN_BUILD)/sets%/eyd_slice_carved.v: $(SYN_RTL) syn/carve.py syn/carve_ports.py syn/carve_check.py
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_BUILD)/sets$*
	@rm -f $@
	@$(call SYN_YOSYS,$*) -l elab.log \
	  -p "$(call SYN_READ,$*); \
	      proc; memory_collect; memory_map; bwmuxmap; bmuxmap; demuxmap; opt_clean; \
	      tee -q -o flat_stat.txt stat; tee -q -o flat_check.txt check; \
	      write_json eyd_slice_flat.json" \
	  || { echo "synth: elaboration failed at Sets=$*"; exit 1; }
	@$(call SYN_YOSYS,$*) -l hier.log \
	  -p "$(call SYN_READ,$*) --keep-hierarchy; hierarchy -top eyd_slice; tee -q -o hier.txt ls" \
	  || { echo "synth: hierarchy read failed at Sets=$*"; exit 1; }
	@python3 syn/carve.py $(SYN_BUILD)/sets$*/eyd_slice_flat.json $(SYN_BUILD)/sets$*/hier.txt \
	  $(SYN_BUILD)/sets$*/eyd_slice_units.json --split $(SYN_SPLIT) \
	  --report $(SYN_BUILD)/sets$*/units.rpt --script $(SYN_BUILD)/sets$*/rename.ys \
	  || { echo "synth: unit carving failed at Sets=$*"; exit 1; }
	@$(call SYN_YOSYS,$*) -l carve.log \
	  -p "read_json eyd_slice_units.json; opt_clean -purge; splitnets -driver; submod; \
	      write_json eyd_slice_submod.json" \
	  || { echo "synth: submod failed at Sets=$*"; exit 1; }
	@python3 syn/carve_ports.py $(SYN_BUILD)/sets$*/eyd_slice_submod.json \
	  $(SYN_BUILD)/sets$*/eyd_slice_ports.json > $(SYN_BUILD)/sets$*/ports.log \
	  || { echo "synth: unit port numbering failed at Sets=$*"; exit 1; }
	@$(call SYN_YOSYS,$*) -l carved.log \
	  -p "read_json eyd_slice_ports.json; opt_clean; script rename.ys; tee -q -o carved_check.txt check; \
	      write_verilog -noattr eyd_slice_carved.v; \
	      flatten; opt_clean; tee -q -o reflat_stat.txt stat; tee -q -o reflat_check.txt check" \
	  || { echo "synth: carved netlist failed at Sets=$*"; exit 1; }
	@cd $(SYN_BUILD)/sets$* && python3 $(CURDIR)/syn/carve_check.py flat_stat.txt flat_check.txt \
	  carved_check.txt reflat_stat.txt reflat_check.txt eyd_slice_carved.v \
	  || { rm -f $@; echo "synth: carved design differs from the flat one at Sets=$*"; exit 1; }
	@sed -n 's/^module eyd_slice_\([A-Za-z0-9_]*\)(.*/eyd_slice_\1$$eyd_slice.\1/p' \
	  $(SYN_BUILD)/sets$*/eyd_slice_carved.v > $(SYN_BUILD)/sets$*/keep_modules.txt

# ----------------------------------------------------------------------------
# Flow synthesis, then WC timing of the mapped netlist
# ----------------------------------------------------------------------------

$(addprefix synth-,256 2048): synth-%: $(SYN_BUILD)/sets%/eyd_slice_carved.v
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

# ============================================================================
# Top-level logic, slices as black boxes
# ============================================================================

# The slices are read as black boxes, and their pins are then cut out into
# ports of eyd_llc (expose -evert), so that the SDC can give each pin the
# slice's own budget. The top is carved per unit as the slice is.
SYN_TOP       := $(SYN_BUILD)/top
SYN_TOP_RTL   := $(SYN_RTL) $(shell sed -e '/^-f /d' -e '/^\/\//d' rtl/eyd_llc.f)
SYN_TOP_SPLIT ?= u_outbound,u_inbound
SYN_TOP_YOSYS  = cd $(SYN_TOP) && TMPDIR=/tmp $(YOSYS) -q
SYN_TOP_READ   = $(foreach lib,$(SYN_LIBS),read_liberty -lib $(lib);) \
                 read_slang -D SYNTHESIS -D EYD_ASAP7_MACROS --ignore-assertions \
                   --unroll-limit=1000000 --top eyd_llc --blackboxed-module eyd_slice \
                   $(abspath $(SYN_TOP_RTL))
SYN_TOP_FLOW   = TIMING_UNITS=$(CURDIR)/syn/top_units.tcl \
                 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config_top.mk \
                 WORK_HOME=$(CURDIR)/$(SYN_TOP) NUM_CORES=$(SYN_CORES)

.PHONY: synth-top
synth: synth-top

.PRECIOUS: $(SYN_TOP)/eyd_llc_carved.v

$(SYN_TOP)/eyd_llc_carved.v: $(SYN_TOP_RTL) syn/carve.py syn/carve_ports.py syn/carve_check.py
	@test -n "$(FLOW_HOME)" || { echo "synth-top: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_TOP)
	@rm -f $@
	@$(SYN_TOP_YOSYS) -l elab.log \
	  -p "$(SYN_TOP_READ); \
	      proc; memory_collect; memory_map; bwmuxmap; bmuxmap; demuxmap; opt_clean; \
	      expose -evert -sep __ eyd_llc/t:eyd_slice; hierarchy -top eyd_llc; \
	      tee -q -o flat_stat.txt stat; tee -q -o flat_check.txt check; \
	      write_json eyd_llc_flat.json" \
	  || { echo "synth-top: elaboration failed"; exit 1; }
	@$(SYN_TOP_YOSYS) -l hier.log \
	  -p "$(SYN_TOP_READ) --keep-hierarchy; hierarchy -top eyd_llc; tee -q -o hier.txt ls" \
	  || { echo "synth-top: hierarchy read failed"; exit 1; }
	@python3 syn/carve.py $(SYN_TOP)/eyd_llc_flat.json $(SYN_TOP)/hier.txt \
	  $(SYN_TOP)/eyd_llc_units.json --top eyd_llc --split "$(SYN_TOP_SPLIT)" --cut \
	  --report $(SYN_TOP)/units.rpt --script $(SYN_TOP)/rename.ys \
	  || { echo "synth-top: unit carving failed"; exit 1; }
	@$(SYN_TOP_YOSYS) -l carve.log \
	  -p "read_json eyd_llc_units.json; opt_clean -purge; splitnets -driver; submod; \
	      write_json eyd_llc_submod.json" \
	  || { echo "synth-top: submod failed"; exit 1; }
	@python3 syn/carve_ports.py $(SYN_TOP)/eyd_llc_submod.json $(SYN_TOP)/eyd_llc_ports.json \
	  --top eyd_llc > $(SYN_TOP)/ports.log \
	  || { echo "synth-top: unit port numbering failed"; exit 1; }
	@$(SYN_TOP_YOSYS) -l carved.log \
	  -p "read_json eyd_llc_ports.json; opt_clean; script rename.ys; tee -q -o carved_check.txt check; \
	      write_verilog -noattr eyd_llc_carved.v; \
	      flatten; opt_clean; tee -q -o reflat_stat.txt stat; tee -q -o reflat_check.txt check" \
	  || { echo "synth-top: carved netlist failed"; exit 1; }
	@cd $(SYN_TOP) && python3 $(CURDIR)/syn/carve_check.py flat_stat.txt flat_check.txt \
	  carved_check.txt reflat_stat.txt reflat_check.txt eyd_llc_carved.v \
	  || { rm -f $@; echo "synth-top: carved design differs from the flat one"; exit 1; }
	@sed -n 's/^module eyd_llc_\([A-Za-z0-9_]*\)(.*/eyd_llc_\1$$eyd_llc.\1/p' \
	  $(SYN_TOP)/eyd_llc_carved.v > $(SYN_TOP)/keep_modules.txt

synth-top: $(SYN_TOP)/eyd_llc_carved.v
	@cd $(SYN_TOP) && TMPDIR=/tmp $(SYN_TOP_FLOW) synth > flow.log 2>&1 \
	  || { tail -n 30 flow.log; echo "synth-top: flow failed"; exit 1; }
	@rm -f $(SYN_TOP)/timing.rpt
	@cd $(SYN_TOP) && $(SYN_TOP_FLOW) run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing > timing.log 2>&1; \
	  grep -q '^SUMMARY' timing.rpt 2>/dev/null \
	  || { tail -n 30 timing.log; echo "synth-top: timing failed"; exit 1; }
	@cat $(SYN_TOP)/timing.rpt
