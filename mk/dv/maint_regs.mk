# ============================================================================
# maint_regs.mk : top-level tests of the maintenance and register group
# ============================================================================

DV_TESTS += maint_flush_range maint_invalidate_range maint_flush_all maint_invalidate_all \
            maint_all_cycles dir_read_compare part_way_masks src_quota_parts \
            regs_reset_access err_log_irq reset_all_traffic \
            maint_flush_all_installs maint_invalidate_all_installs

# ============================================================================
# Whole-cache maintenance at 2,048 sets
# ============================================================================

# maint_all_cycles on the full-size block, a second testbench binary. It is
# not in TESTS, so CI does not build or run it.
DV_FULL_OBJ := $(DV_BUILD)/obj_full
DV_FULL_BIN := $(DV_FULL_OBJ)/Vtb_eyd_llc

$(DV_FULL_BIN): $(DV_SOURCES) $(COV_VLT)
	@mkdir -p $(DV_FULL_OBJ)
	@{ $(VERILATOR) $(DV_VFLAGS) +define+EYD_TB_FULL_SIZE --Mdir $(DV_FULL_OBJ) -o Vtb_eyd_llc \
	     $(DV_BASE) $(DV_RTL) $(DV_CHECKS) $(DV_IFS) $(DV_PKG) $(DV_TOP) $(CURDIR)/$(DV_REF) \
	   && $(call VL_MAKE,$(DV_FULL_OBJ),tb_eyd_llc,$(DV_MAKEFLAGS)); } \
	  > $(DV_FULL_OBJ)/build.txt 2>&1 \
	  || { grep -E '%Error|error:' $(DV_FULL_OBJ)/build.txt | head -n 30; rm -f $@; exit 1; }

# run-<test>_full runs a test of the full-size binary with the watchdog of
# DV_FULL_TIMEOUT_<test>. A pattern rule cannot be phony.
DV_FULL_TIMEOUT_maint_all_cycles := 4000000

run-%_full:
	@mkdir -p $(DV_FULL_OBJ)
	@flock $(DV_FULL_OBJ)/.lock $(MAKE) --no-print-directory $(DV_FULL_BIN) \
	  || { echo "TEST FAILED $*_full: testbench build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@log=$(DV_FULL_OBJ)-$*-$(SEED).txt; \
	  $(DV_FULL_BIN) +TEST=$* +SEED=$(SEED) +TIMEOUT=$(DV_FULL_TIMEOUT_$*) \
	    +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COV_RUN,$*_full-$(SEED)) > $$log 2>&1; \
	  status=$$?; \
	  grep -E '^RESULT ' $$log | sed 's/^RESULT $*:/RESULT $*_full:/'; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $*$$' $$log; then \
	    echo "TEST PASSED $*_full"; exit 0; \
	  fi; \
	  grep -E 'ERROR|%Error|%Fatal' $$log | head -n 10; \
	  echo "TEST FAILED $*_full: see $$log"; exit 1
