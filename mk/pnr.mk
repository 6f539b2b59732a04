# ============================================================================
# pnr.mk : unit-by-unit layout of one Sets=256 slice on ASAP7
# ============================================================================

PNR_BUILD   := $(BUILD)/pnr
PNR_UNITS   ?= data_array axi_master
PNR_CORES   ?= 2
PNR_CARVED  := $(BUILD)/syn/sets256/eyd_slice_carved.v
PNR_LIBS    := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeregfile_128x64.lib)
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
               WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$(1) \
               PNR_UNIT=$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))

# ----------------------------------------------------------------------------
# Block netlist
# ----------------------------------------------------------------------------

# A block holds the carved instance u_<unit> and its carved children
# (u_<unit>_u_*), moved into one module whose ports are the nets that cross
# its edge in the slice. A port tied to a constant in the slice keeps the
# constant inside the block.
.PRECIOUS: $(PNR_BUILD)/%/eyd_pnr.v

$(PNR_BUILD)/%/eyd_pnr.v: $(PNR_CARVED) syn/pnr/block_ports.py
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$*
	@rm -f $@
	@cd $(PNR_BUILD)/$* && TMPDIR=/tmp $(YOSYS) -q -l block.log \
	  -p "$(foreach lib,$(PNR_LIBS),read_liberty -lib $(lib);) \
	      read_verilog $(CURDIR)/$(PNR_CARVED); hierarchy -top eyd_slice; proc; opt_clean; \
	      select -assert-min 1 eyd_slice/c:u_$* eyd_slice/c:u_$*_u_*; \
	      submod -name eyd_pnr_$* eyd_slice/c:u_$* eyd_slice/c:u_$*_u_*; \
	      hierarchy -top eyd_pnr_$*; tee -q -o block_stat.txt stat; write_json block.json" \
	  || { echo "pnr: no block for unit $*"; exit 1; }
	@python3 syn/pnr/block_ports.py $(PNR_BUILD)/$*/block.json eyd_pnr_$* \
	  $(PNR_BUILD)/$*/block_ports.json || { echo "pnr: port renaming failed for $*"; exit 1; }
	@cd $(PNR_BUILD)/$* && TMPDIR=/tmp $(YOSYS) -q \
	  -p "read_json block_ports.json; write_verilog -noattr eyd_pnr.v" \
	  || { echo "pnr: block netlist failed for $*"; exit 1; }

# ----------------------------------------------------------------------------
# Flow, then routing and timing checks
# ----------------------------------------------------------------------------

pnr-%: $(PNR_BUILD)/%/eyd_pnr.v
	@echo "pnr: $* from $(shell git rev-parse --short HEAD), started $$(date -u +%H:%M)"
	@cd $(PNR_BUILD)/$* && start=$$(date +%s) \
	  && TMPDIR=/tmp $(call PNR_FLOW,$*) synth floorplan place cts route finish > flow.log 2>&1 \
	  && echo $$(( $$(date +%s) - start )) > run_seconds.txt \
	  || { tail -n 30 flow.log; echo "pnr: flow failed for $*"; exit 1; }
	@rm -f $(PNR_BUILD)/$*/pnr.rpt
	@cd $(PNR_BUILD)/$* && $(call PNR_FLOW,$*) run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=pnr_report > report.log 2>&1; \
	  test -s pnr.rpt || { tail -n 30 report.log; echo "pnr: report failed for $*"; exit 1; }
	@python3 syn/pnr/pnr_check.py $(PNR_BUILD)/$*/pnr.rpt $(PNR_BUILD)/$*/run_seconds.txt \
	  || { echo "pnr: $* fails the layout checks"; exit 1; }
