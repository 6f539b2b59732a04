# ============================================================================
# formal.mk : SymbiYosys proofs and their concurrent assertion runs
# ============================================================================

FORMAL_BUILD := $(BUILD)/formal
FORMAL_LIMIT ?= 600
SBY          ?= sby

FORMAL_TRK_RTL := rtl/if/eyd_trk_if.sv rtl/if/eyd_err_if.sv \
                  rtl/common/eyd_fifo.sv rtl/common/eyd_ram_1r1w.sv \
                  rtl/common/eyd_ram_1r1w_mask.sv rtl/slice/eyd_line_buf.sv \
                  rtl/slice/eyd_trk_pick.sv rtl/slice/eyd_trk_alloc.sv \
                  rtl/slice/eyd_trk_rsp.sv rtl/slice/eyd_trk_wake.sv \
                  rtl/slice/eyd_trk_err.sv rtl/slice/eyd_trk_state.sv \
                  rtl/slice/eyd_trk_issue.sv rtl/slice/eyd_trk_file.sv

FORMAL_PROTO_RTL := rtl/slice/eyd_proto_pkg.sv rtl/slice/eyd_proto_req.sv \
                    rtl/slice/eyd_proto_cpl.sv rtl/slice/eyd_proto_mnt.sv \
                    rtl/slice/eyd_proto.sv

# proof name, then its sby file and task, the longest first
FORMAL_PROOFS := \
  trk_life_parts:eyd_trk_formal:life_parts \
  trk_bound:eyd_trk_formal:bound \
  trk_deep:eyd_trk_formal:order_deep \
  trk_deep_cover:eyd_trk_formal:order_cover \
  trk_cover:eyd_trk_formal:cover \
  trk_bmc:eyd_trk_formal:bmc \
  wake_prove:eyd_trk_wake_formal:prove \
  wake_cover:eyd_trk_wake_formal:cover \
  fifo_d2:eyd_fifo_formal:d2 \
  fifo_d3:eyd_fifo_formal:d3 \
  fifo_d4:eyd_fifo_formal:d4 \
  peek_d2:eyd_fifo_peek_formal:d2 \
  peek_d3:eyd_fifo_peek_formal:d3 \
  peek_d4:eyd_fifo_peek_formal:d4 \
  proto_prove:eyd_proto_formal:prove \
  proto_cover:eyd_proto_formal:cover \
  trk_life:eyd_trk_formal:life

# The unbounded order proof took from 50 to more than 150 CPU-seconds on
# netlists that differ only in unused logic, and past 600 s wall on a busy
# machine, so it runs outside the test (make formal-unbounded).
FORMAL_EXTRA := trk_order:eyd_trk_formal:order

FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(p))))
FORMAL_ALL   := $(FORMAL_PROOFS) $(FORMAL_EXTRA)

# the 24-step bound proof and the life parts take the longest, every other
# proof gets the default
FORMAL_LIMIT_trk_bound      ?= 1200
FORMAL_LIMIT_trk_life_parts ?= 1200
formal_limit = $(or $(FORMAL_LIMIT_$(1)),$(FORMAL_LIMIT))
formal_file   = $(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_ALL))))
formal_task   = $(word 3,$(subst :, ,$(filter $(1):%,$(FORMAL_ALL))))

TESTS += formal formal_sva

.PHONY: formal formal-unbounded run-formal run-formal_sva formal-lists
.PHONY: $(addprefix formal-,$(FORMAL_NAMES) trk_order)

# ============================================================================
# Proofs
# ============================================================================

# The tracker count is a package constant, so the tracker proofs read copies
# of the package with 8 trackers (4 for requests) and with 6 (2 for
# requests), both with the 4 reserved trackers of the package, and the life
# proofs a copy with 4 (2 for requests, 2 reserved). Each copy must differ
# from the package in exactly the lines of the counts it changes.
FORMAL_PKG       := $(FORMAL_BUILD)/pkg/eyd_pkg.sv
FORMAL_PKG_SMALL := $(FORMAL_BUILD)/pkg_small/eyd_pkg.sv
FORMAL_PKG_TINY  := $(FORMAL_BUILD)/pkg_tiny/eyd_pkg.sv

formal_pkg_trk  = $(if $(filter $(FORMAL_PKG_TINY),$(1)),4,$(if $(filter $(FORMAL_PKG_SMALL),$(1)),6,8))
formal_pkg_req  = $(if $(filter $(FORMAL_PKG_TINY) $(FORMAL_PKG_SMALL),$(1)),2,4)
formal_pkg_rsv  = $(if $(filter $(FORMAL_PKG_TINY),$(1)),2,4)
formal_pkg_diff = $(if $(filter $(FORMAL_PKG_TINY),$(1)),3,2)

$(FORMAL_PKG) $(FORMAL_PKG_SMALL) $(FORMAL_PKG_TINY): rtl/pkg/eyd_pkg.sv mk/formal.mk
	@mkdir -p $(dir $@)
	@sed -E -e 's/^(  localparam int unsigned NumTrackers +=) 64;/\1 $(call formal_pkg_trk,$@);/' \
	        -e 's/^(  localparam int unsigned NumReqTrk +=) 60;/\1 $(call formal_pkg_req,$@);/' \
	        -e 's/^(  localparam int unsigned NumRsvTrk +=) 4;/\1 $(call formal_pkg_rsv,$@);/' $< > $@.tmp
	@test "$$(diff $< $@.tmp | grep -c '^>')" = $(call formal_pkg_diff,$@) \
	  || { echo "formal: the tracker counts of rtl/pkg/eyd_pkg.sv were not found"; rm -f $@.tmp; exit 1; }
	@grep -q '^  localparam int unsigned NumRsvTrk *= $(call formal_pkg_rsv,$@);' $@.tmp \
	  || { echo "formal: the package no longer reserves 4 trackers"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

formal-lists: $(FORMAL_PKG) $(FORMAL_PKG_SMALL) $(FORMAL_PKG_TINY)
	@printf '%s\n' $(abspath $(FORMAL_PKG) $(FORMAL_TRK_RTL) dv/formal/eyd_trk_formal.sv) \
	  > $(FORMAL_BUILD)/trk_files.f
	@printf '%s\n' $(abspath $(FORMAL_PKG_SMALL) $(FORMAL_TRK_RTL) dv/formal/eyd_trk_formal.sv) \
	  > $(FORMAL_BUILD)/trk_small_files.f
	@printf '%s\n' $(abspath $(FORMAL_PKG_TINY) $(FORMAL_TRK_RTL) dv/formal/eyd_trk_formal.sv) \
	  > $(FORMAL_BUILD)/trk_tiny_files.f
	@printf '%s\n' $(abspath $(FORMAL_PKG_SMALL) rtl/slice/eyd_trk_pick.sv rtl/slice/eyd_trk_wake.sv \
	  dv/formal/eyd_trk_wake_formal.sv) > $(FORMAL_BUILD)/wake_files.f
	@printf '%s\n' $(abspath rtl/common/eyd_fifo.sv dv/formal/eyd_fifo_formal.sv) \
	  > $(FORMAL_BUILD)/fifo_files.f
	@printf '%s\n' $(abspath rtl/common/eyd_fifo_peek.sv dv/formal/eyd_fifo_peek_formal.sv) \
	  > $(FORMAL_BUILD)/peek_files.f
	@printf '%s\n' $(abspath rtl/pkg/eyd_pkg.sv $(FORMAL_PROTO_RTL) dv/formal/eyd_proto_formal.sv) \
	  > $(FORMAL_BUILD)/proto_files.f

# An undecided or timed-out proof is a failure, never a pass. Each proof
# leaves one line in its result file: PASS or FAIL, seconds, reason.
$(addprefix formal-,$(FORMAL_NAMES) trk_order): formal-%: formal-lists
	@for tool in $(SBY) yosys yosys-abc yices-smt2 bitwuzla; do \
	  command -v $$tool > /dev/null \
	    || { echo "FAIL 0 missing tool $$tool" > $(FORMAL_BUILD)/$*.result; exit 1; }; \
	done
	@start=$$(date +%s); \
	  ( cd dv/formal && timeout $(call formal_limit,$*) $(SBY) -f -d $(CURDIR)/$(FORMAL_BUILD)/$* \
	    $(call formal_file,$*).sby $(call formal_task,$*) ) > $(FORMAL_BUILD)/$*.txt 2>&1; \
	  status=$$?; secs=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.txt; then \
	    echo "PASS $$secs" > $(FORMAL_BUILD)/$*.result; \
	  elif [ $$status -eq 124 ]; then \
	    echo "FAIL $$secs no result within $(call formal_limit,$*) s" > $(FORMAL_BUILD)/$*.result; exit 1; \
	  else \
	    echo "FAIL $$secs $$(grep -m 1 -oE 'DONE \([A-Z]+' $(FORMAL_BUILD)/$*.txt || echo 'sby exit') $$status" \
	      > $(FORMAL_BUILD)/$*.result; exit 1; \
	  fi

# every proof runs, even after a failure, and the test passes only if all pass
formal run-formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	+@$(MAKE) $(SUB_JOBS) -k --no-print-directory $(addprefix formal-,$(FORMAL_NAMES)) || true
	@bad=0; \
	  for p in $(FORMAL_NAMES); do \
	    if [ -f $(FORMAL_BUILD)/$$p.result ]; then read -r verdict secs reason < $(FORMAL_BUILD)/$$p.result; \
	    else verdict=FAIL; secs=0; reason="no result"; fi; \
	    printf '%-15s %-4s %4s s %s\n' $$p $$verdict $$secs "$$reason"; \
	    [ "$$verdict" = PASS ] || bad=1; \
	  done; \
	  if [ $$bad -eq 0 ]; then echo "TEST PASSED formal"; \
	  else echo "TEST FAILED formal: see $(FORMAL_BUILD)/<proof>.txt"; exit 1; fi

formal-unbounded:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/trk_order.result
	+@$(MAKE) --no-print-directory formal-trk_order || true
	@read -r verdict secs reason < $(FORMAL_BUILD)/trk_order.result; \
	  echo "trk_order $$verdict $$secs s $$reason"; [ "$$verdict" = PASS ]

# ============================================================================
# Concurrent assertions in Verilator
# ============================================================================

FORMAL_SVA_TOPS := tb_eyd_trk_formal tb_eyd_formal_units

$(FORMAL_BUILD)/sva/Vtb_eyd_trk_formal: rtl/pkg/eyd_pkg.sv $(FORMAL_TRK_RTL) \
    dv/formal/eyd_trk_formal.sv dv/formal/tb_eyd_trk_formal.sv mk/formal.mk
	@mkdir -p $(FORMAL_BUILD)/sva
	@{ $(VERILATE) --main --exe --timing --assert $(VL_UNROLL) \
	     --x-initial unique --x-assign unique \
	     --top-module tb_eyd_trk_formal -Mdir $(FORMAL_BUILD)/sva/trk -o ../Vtb_eyd_trk_formal \
	     $(filter %.sv,$^) \
	   && $(call VL_MAKE,$(FORMAL_BUILD)/sva/trk,tb_eyd_trk_formal,); } \
	  > $(FORMAL_BUILD)/sva/trk_build.log 2>&1 \
	  || { tail -n 30 $(FORMAL_BUILD)/sva/trk_build.log; echo "TEST FAILED formal_sva: build error"; exit 1; }

# The occupancy check compares against Depth, which is constant at depth 3.
$(FORMAL_BUILD)/sva/Vtb_eyd_formal_units: rtl/pkg/eyd_pkg.sv rtl/common/eyd_fifo.sv \
    rtl/common/eyd_fifo_peek.sv $(FORMAL_PROTO_RTL) rtl/slice/eyd_trk_pick.sv \
    rtl/slice/eyd_trk_wake.sv dv/formal/eyd_fifo_formal.sv \
    dv/formal/eyd_fifo_peek_formal.sv dv/formal/eyd_proto_formal.sv \
    dv/formal/eyd_trk_wake_formal.sv dv/formal/tb_eyd_formal_units.sv mk/formal.mk
	@mkdir -p $(FORMAL_BUILD)/sva
	@{ $(VERILATE) --main --exe --timing --assert -Wno-CMPCONST $(VL_UNROLL) \
	     --x-initial unique --x-assign unique \
	     --top-module tb_eyd_formal_units -Mdir $(FORMAL_BUILD)/sva/units -o ../Vtb_eyd_formal_units \
	     $(filter %.sv,$^) \
	   && $(call VL_MAKE,$(FORMAL_BUILD)/sva/units,tb_eyd_formal_units,); } \
	  > $(FORMAL_BUILD)/sva/units_build.log 2>&1 \
	  || { tail -n 30 $(FORMAL_BUILD)/sva/units_build.log; echo "TEST FAILED formal_sva: build error"; exit 1; }

TEST_BUILD_formal_sva := $(addprefix $(FORMAL_BUILD)/sva/V,$(FORMAL_SVA_TOPS))

# Both benches must print their pass line, and no assertion may fire.
run-formal_sva: $(TEST_BUILD_formal_sva)
	@bad=0; \
	  for top in $(FORMAL_SVA_TOPS); do \
	    status=0; \
	    $(FORMAL_BUILD)/sva/V$$top +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	      > $(FORMAL_BUILD)/sva/$$top.log 2>&1 || status=$$?; \
	    grep -E '^(chain|longest|requests|fifo|peek|protocol|wake|restarts|life)' $(FORMAL_BUILD)/sva/$$top.log; \
	    if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(FORMAL_BUILD)/sva/$$top.log \
	       || grep -q 'Assertion failed' $(FORMAL_BUILD)/sva/$$top.log; then \
	      grep -m 5 -E '^TEST FAILED|%Error' $(FORMAL_BUILD)/sva/$$top.log; bad=1; \
	    fi; \
	  done; \
	  if [ $$bad -eq 0 ]; then echo "TEST PASSED formal_sva"; \
	  else echo "TEST FAILED formal_sva: see $(FORMAL_BUILD)/sva/*.log"; exit 1; fi
