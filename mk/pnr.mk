# ============================================================================
# pnr.mk : block-by-block layout of one Sets=256 slice on ASAP7
# ============================================================================

PNR_BUILD   := $(BUILD)/pnr
PNR_CORES   ?= 4
# The detailed route of tag_p took 21.4 GB with two threads and over 24 GB
# with four.
PNR_CORES_tag_p := 2
PNR_CARVED  ?= $(BUILD)/syn/sets256/eyd_slice_carved.v
PNR_BUDGETS := syn/pnr/budgets.txt
PNR_SLICE   := $(PNR_BUILD)/slice_blocks.json
PNR_LIBS    := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeregfile_128x64.lib)
# The flow's goals run in order, because its floorplan files have no rule of
# their own and a parallel make stops on them. Blocks may run side by side.
PNR_FLOW     = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
               WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$(1) \
               PNR_UNIT=$(1) NUM_CORES=$(or $(PNR_CORES_$(1)),$(PNR_CORES))

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------

# A block takes the carved instance u_<unit> of each unit listed, with its
# carved children (u_<unit>_u_*). A unit written -<child> drops that child.
PNR_BLOCKS  ?= tag_p arb_maint pipe_wd out_err trk_file wb_buf axi_master data_array glue

# The set bypass from stage P back into the tag pipeline is one cycle, so
# both units share a block rather than split that cycle into two budgets.
PNR_UNITS_tag_p       := tag_pipe pipe_p
PNR_UNITS_arb_maint   := arb maint wb_buf_u_lost
PNR_UNITS_pipe_wd     := pipe_wd
PNR_UNITS_out_err     := out err
PNR_UNITS_trk_file    := trk_file
PNR_UNITS_wb_buf      := wb_buf -wb_buf_u_lost
PNR_UNITS_axi_master  := axi_master
PNR_UNITS_data_array  := data_array

# The slice module's own logic (configuration copy, busy and reservation
# counters) is every cell of eyd_slice that is no unit instance.
PNR_GLUE_SELECT       := eyd_slice/c:* eyd_slice/t:eyd_slice_* %d eyd_slice/t:eyd_pnr_* %d

# blocks cut from the slice of reduced size
PNR_SMALL_BLOCKS      := trk_file wb_buf

.PHONY: pnr pnr-netlists pnr-status pnr-budgets

# Every block is laid out, a failing one included, and the target then
# fails unless each has a valid pass.
pnr: pnr-netlists
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_BLOCKS)); \
	  $(PNR_STATUS) check --table $(PNR_TABLE) --build $(PNR_BUILD) $(PNR_BLOCKS)

pnr-netlists: $(foreach block,$(PNR_BLOCKS),$(PNR_BUILD)/$(block)/eyd_pnr.v) $(PNR_BUILD)/budget_check.txt

# ----------------------------------------------------------------------------
# Slice of reduced size
# ----------------------------------------------------------------------------

# The tracker file and the writeback buffer are over 40,000 cells at full
# size. They are cut from a Sets=256 slice whose package has 8 trackers
# (4 for requests, 4 reserved) and 24 writeback entries. The copy must
# differ from the package in exactly those three lines.
PNR_SMALL     := $(PNR_BUILD)/small
PNR_SMALL_PKG := $(PNR_SMALL)/eyd_pkg.sv
PNR_SMALL_RTL  = $(patsubst rtl/pkg/eyd_pkg.sv,$(PNR_SMALL_PKG),$(SYN_RTL))

$(PNR_SMALL_PKG): rtl/pkg/eyd_pkg.sv mk/pnr.mk
	@mkdir -p $(dir $@)
	@sed -E -e 's/^(  localparam int unsigned NumTrackers +=) 64;/\1 8;/' \
	        -e 's/^(  localparam int unsigned NumReqTrk +=) 60;/\1 4;/' \
	        -e 's/^(  localparam int unsigned NumWbEntries +=) 48;/\1 24;/' $< > $@.tmp
	@test "$$(diff $< $@.tmp | grep -c '^>')" = 3 \
	  || { echo "pnr: the size constants of rtl/pkg/eyd_pkg.sv were not found"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# The carving rule of syn.mk, run on the package copy in its own folder
$(PNR_SMALL)/eyd_slice_carved.v: $(PNR_SMALL_PKG) $(SYN_RTL) syn/carve.py syn/carve_ports.py syn/carve_check.py
	@$(MAKE) --no-print-directory SYN_BUILD=$(PNR_SMALL)/syn SYN_RTL="$(PNR_SMALL_RTL)" \
	  $(PNR_SMALL)/syn/sets256/eyd_slice_carved.v
	@cp $(PNR_SMALL)/syn/sets256/eyd_slice_carved.v $@

# ----------------------------------------------------------------------------
# Block netlist
# ----------------------------------------------------------------------------

# Yosys submod moves the block's carved instances into one module whose
# ports are the nets that cross its edge in the slice. A port tied to a
# constant in the slice keeps the constant inside the block.
pnr_carved = $(if $(filter $(1),$(PNR_SMALL_BLOCKS)),$(PNR_SMALL)/eyd_slice_carved.v,$(PNR_CARVED))
pnr_units  = $(if $(PNR_UNITS_$(1)),$(PNR_UNITS_$(1)),$(1))
pnr_select = $(if $(filter glue,$(1)),$(PNR_GLUE_SELECT),$(pnr_unit_select))
pnr_unit_select = $(foreach unit,$(filter-out -%,$(call pnr_units,$(1))),eyd_slice/c:u_$(unit) eyd_slice/c:u_$(unit)_u_*) %% \
             $(foreach child,$(patsubst -%,%,$(filter -%,$(call pnr_units,$(1)))),eyd_slice/c:u_$(child) %d)
pnr_assert = $(if $(filter glue,$(1)),select -assert-min 1 $(PNR_GLUE_SELECT);,\
             $(foreach unit,$(patsubst -%,%,$(call pnr_units,$(1))),select -assert-min 1 eyd_slice/c:u_$(unit);))
PNR_STATUS = python3 syn/pnr/pnr_status.py
PNR_TABLE  := syn/pnr/verdicts.txt

define PNR_BLOCK_RULE
.PRECIOUS: $(PNR_BUILD)/$(1)/eyd_pnr.v

$(PNR_BUILD)/$(1)/eyd_pnr.v: $(call pnr_carved,$(1)) syn/pnr/block_ports.py mk/pnr.mk
	@test -n "$$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$(1)
	@rm -f $$@
	@cd $(PNR_BUILD)/$(1) && TMPDIR=/tmp $$(YOSYS) -q -l block.log \
	  -p "$$(foreach lib,$$(PNR_LIBS),read_liberty -lib $$(lib);) \
	      read_verilog $$(abspath $(call pnr_carved,$(1))); hierarchy -top eyd_slice; proc; opt_clean; \
	      $(call pnr_assert,$(1)) \
	      submod -name eyd_pnr_$(1) $(call pnr_select,$(1)); \
	      hierarchy -top eyd_pnr_$(1); tee -q -o block_stat.txt stat; write_json block.json" \
	  || { echo "pnr: no block $(1) (units $(call pnr_units,$(1)))"; exit 1; }
	@python3 syn/pnr/block_ports.py $(PNR_BUILD)/$(1)/block.json eyd_pnr_$(1) \
	  $(PNR_BUILD)/$(1)/block_ports.json $(PNR_BUILD)/$(1)/port_map.json \
	  || { echo "pnr: port renaming failed for $(1)"; exit 1; }
	@cd $(PNR_BUILD)/$(1) && TMPDIR=/tmp $$(YOSYS) -q \
	  -p "read_json block_ports.json; write_verilog -noattr eyd_pnr.v" \
	  || { echo "pnr: block netlist failed for $(1)"; exit 1; }
	@$$(PNR_STATUS) stamp > $(PNR_BUILD)/$(1)/commit.txt \
	  || { rm -f $$@; echo "pnr: no source commit for $(1)"; exit 1; }

$(PNR_BUILD)/$(1)/port_budgets.txt: $(PNR_BUILD)/$(1)/eyd_pnr.v $(PNR_BUDGETS) syn/pnr/budgets.py
	@python3 syn/pnr/budgets.py ports --table $(PNR_BUDGETS) --port-map $(PNR_BUILD)/$(1)/port_map.json \
	  $(if $(filter $(1),$(PNR_SMALL_BLOCKS)),--reduced) --output $$@ \
	  || { rm -f $$@; echo "pnr: no port budgets for $(1)"; exit 1; }
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call PNR_BLOCK_RULE,$(block))))

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Every block is moved out of the full-size slice into its own module, as
# for its netlist, so that the slice module shows each net between blocks
# under the name of the block ports on it.

$(PNR_SLICE): $(PNR_CARVED) mk/pnr.mk
	@mkdir -p $(PNR_BUILD)
	@rm -f $@
	@TMPDIR=/tmp $(YOSYS) -q -l $(PNR_BUILD)/slice_blocks.log \
	  -p "$(foreach lib,$(PNR_LIBS),read_liberty -lib $(lib);) \
	      read_verilog $(abspath $(PNR_CARVED)); hierarchy -top eyd_slice; proc; opt_clean; \
	      $(foreach block,$(PNR_BLOCKS),submod -name eyd_pnr_$(block) $(call pnr_select,$(block));) \
	      select -module eyd_slice; write_json -selected $(abspath $@)" \
	  || { rm -f $@; echo "pnr: blocks of the slice not separated"; exit 1; }

# The two budgets of every net between blocks must sum to the period, the
# blocks of the reduced slice matched by signal name
$(PNR_BUILD)/budget_check.txt: $(PNR_SLICE) $(PNR_BUDGETS) syn/eyd_slice.sdc syn/pnr/budgets.py \
                               $(foreach block,$(PNR_BLOCKS),$(PNR_BUILD)/$(block)/port_budgets.txt)
	@python3 syn/pnr/budgets.py check --slice $(PNR_SLICE) --sdc syn/eyd_slice.sdc --table $(PNR_BUDGETS) \
	  $(foreach block,$(PNR_BLOCKS),--ports $(block) $(PNR_BUILD)/$(block)/port_budgets.txt) \
	  --reduced $(filter $(PNR_SMALL_BLOCKS),$(PNR_BLOCKS)) > $@.tmp \
	  || { cat $@.tmp; rm -f $@.tmp; echo "pnr: block port budgets do not sum to the period"; exit 1; }
	@mv $@.tmp $@
	@cat $@

# The flow's synthesis of each block, which its layout reuses, is timed
# without wires against the budgets until the worst slack of the sender of
# every signal equals that of its receivers.
pnr_synth_netlist = $(PNR_BUILD)/$(1)/results/asap7/eyd_pnr_$(1)/base/1_2_yosys.v

define PNR_SYNTH_RULE
$(call pnr_synth_netlist,$(1)): $(PNR_BUILD)/$(1)/eyd_pnr.v syn/pnr/config.mk
	@rm -rf $(PNR_BUILD)/$(1)/results $(PNR_BUILD)/$(1)/logs $(PNR_BUILD)/$(1)/reports $(PNR_BUILD)/$(1)/objects
	@cd $(PNR_BUILD)/$(1) && TMPDIR=/tmp $$(call PNR_FLOW,$(1)) $(CURDIR)/$$@ > synth.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/$(1)/synth.log; echo "pnr: synthesis failed for $(1)"; exit 1; }
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call PNR_SYNTH_RULE,$(block))))

pnr-budgets: $(PNR_SLICE) $(foreach block,$(PNR_BLOCKS),$(call pnr_synth_netlist,$(block)))
	@libs=$$($(call PNR_FLOW,$(firstword $(PNR_BLOCKS))) -s --eval 'pnr-libs: ; @echo $$(LIB_FILES)' pnr-libs) \
	  && python3 syn/pnr/budgets.py table --slice $(PNR_SLICE) --sdc syn/eyd_slice.sdc \
	  $(foreach block,$(PNR_BLOCKS),--block $(block) $(call pnr_synth_netlist,$(block)) $(PNR_BUILD)/$(block)/port_map.json) \
	  --reduced $(filter $(PNR_SMALL_BLOCKS),$(PNR_BLOCKS)) --libs $$libs \
	  --output $(PNR_BUDGETS) --output-report $(PNR_BUILD)/budget_balance.txt \
	  --source "the block netlists of commit $$($(PNR_STATUS) stamp)"

# ----------------------------------------------------------------------------
# Flow, then routing and timing checks
# ----------------------------------------------------------------------------

# $(1) run folder, $(2) block, $(3) layout key
PNR_JUDGE = python3 syn/pnr/pnr_check.py $(1)/pnr.rpt $(1)/run_seconds.txt \
              --logs $(1)/logs/asap7/eyd_pnr_$(2)/base --record $(PNR_TABLE) \
              --block $(2) --commit $(1)/commit.txt --key $(3)

# The key is taken before the flow and again after it, because every flow
# step reads config.mk anew.
pnr-%: $(PNR_BUILD)/%/eyd_pnr.v $(PNR_BUILD)/%/port_budgets.txt $(PNR_BUILD)/budget_check.txt
	@echo "pnr: $* from $(shell git rev-parse --short HEAD), started $$(date -u +%H:%M)"
	@$(PNR_STATUS) key $* --netlist $(PNR_BUILD)/$*/eyd_pnr.v > $(PNR_BUILD)/$*/key.txt \
	  || { rm -f $(PNR_BUILD)/$*/key.txt; echo "pnr: no layout key for $*"; exit 1; }
	@$(MAKE) --no-print-directory $(call pnr_synth_netlist,$*)
	@# The flow writes the port delays into 1_synth.sdc once, so every step
	@# after the synthesis that made the budgets is run again.
	@rm -f $(dir $(call pnr_synth_netlist,$*))1_synth.* $(dir $(call pnr_synth_netlist,$*))[2-6]_*
	@cd $(PNR_BUILD)/$* && start=$$(date +%s) \
	  && TMPDIR=/tmp $(call PNR_FLOW,$*) synth floorplan place cts route finish > flow.log 2>&1 \
	  && echo $$(( $$(date +%s) - start )) > run_seconds.txt \
	  || { tail -n 30 flow.log; echo "pnr: flow failed for $*"; exit 1; }
	@rm -f $(PNR_BUILD)/$*/pnr.rpt
	@cd $(PNR_BUILD)/$* && $(call PNR_FLOW,$*) run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=pnr_report > report.log 2>&1; \
	  test -s pnr.rpt || { tail -n 30 report.log; echo "pnr: report failed for $*"; exit 1; }
	@$(PNR_STATUS) key $* --netlist $(PNR_BUILD)/$*/eyd_pnr.v | cmp -s - $(PNR_BUILD)/$*/key.txt \
	  || { echo "pnr: netlist or settings of $* changed during the run, no verdict"; exit 1; }
	@$(call PNR_JUDGE,$(PNR_BUILD)/$*,$*,$(PNR_BUILD)/$*/key.txt) \
	  || { echo "pnr: $* fails the layout checks"; exit 1; }

# A finished run of another checkout or of an older target, judged anew:
# make pnr-record-<block> PNR_RUN=<run folder> PNR_ROOT=<its checkout>.
# The key is that of the run's netlist and of the checkout's settings as
# they are now, so the checkout must not have changed since the run.
PNR_ROOT ?= .

pnr-record-%:
	@test -s "$(PNR_RUN)/pnr.rpt" || { echo "pnr: no pnr.rpt in PNR_RUN ($(PNR_RUN))"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$*
	@$(PNR_STATUS) key $* --root $(PNR_ROOT) --netlist $(PNR_RUN)/eyd_pnr.v > $(PNR_BUILD)/$*/record_key.txt \
	  || { rm -f $(PNR_BUILD)/$*/record_key.txt; echo "pnr: no layout key for $*"; exit 1; }
	@$(call PNR_JUDGE,$(PNR_RUN),$*,$(PNR_BUILD)/$*/record_key.txt) \
	  || { echo "pnr: $* fails the layout checks"; exit 1; }

# ----------------------------------------------------------------------------
# Verdict of every block at the current checkout
# ----------------------------------------------------------------------------

# A verdict stays valid while the block netlist and the block's flow
# settings have the key recorded with it.
pnr-status: pnr-netlists
	@$(PNR_STATUS) check --table $(PNR_TABLE) --build $(PNR_BUILD) $(PNR_BLOCKS)
