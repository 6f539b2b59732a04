# ============================================================================
# dv.mk : top-level testbench build and tests
# ============================================================================

SEED       ?= 1
# LENGTH=n runs mesi_random, rogue_agents, dma_modes and fence_release_random
# n times longer, and TIMEOUT=n moves the watchdog from 150,000 cycles
LENGTH     ?=
TIMEOUT    ?=

DV_BUILD   := $(BUILD)/dv
DV_RTL     ?= -f rtl/eyd_llc.f
# a build against other RTL (DV_RTL=file or -f list) is kept apart from the block's own
DV_OBJ     := $(DV_BUILD)/$(if $(filter-out -f rtl/eyd_llc.f,$(DV_RTL)),obj_alt,obj)
DV_BIN     := $(DV_OBJ)/Vtb_eyd_llc
# the block's list brings the package and interfaces, and its bound checkers run too
DV_BASE    := $(if $(filter -f,$(DV_RTL)),,rtl/pkg/eyd_pkg.sv $(wildcard rtl/if/*.sv))
DV_CHECKS  := $(if $(filter -f,$(DV_RTL)),$(wildcard rtl/check/*.sv))
# port interfaces of the testbench, which no RTL module uses
DV_IFS     := dv/tb/eyd_apb_if.sv dv/tb/eyd_axi_if.sv dv/tb/eyd_beat_if.sv
DV_TOP     := dv/top/tb_eyd_llc.sv
DV_PKG     := dv/tb/eyd_tb_pkg.sv
DV_REF     := dv/ref/eyd_ref.c
DV_SOURCES := $(shell find rtl dv/ref dv/tb dv/top dv/tests -type f \
                \( -name '*.sv' -o -name '*.svh' -o -name '*.c' -o -name '*.h' -o -name '*.f' \) \
                2>/dev/null)

# class code of the testbench is not held to the RTL lint rules
DV_VFLAGS := --main --exe --timing --assert -Wno-fatal --timescale 1ns/1ps --output-split-cfuncs 500 \
             $(VL_UNROLL) $(COV_VFLAGS) \
             --x-initial unique --x-assign unique \
             -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNOPTFLAT -Wno-CASEINCOMPLETE \
             +incdir+dv/tb +incdir+dv/tests \
             -CFLAGS "-I$(CURDIR)/dv/ref" --top-module tb_eyd_llc

# The generated C++ is large, so only the per-cycle code is optimized, and
# long functions are split over files that compile side by side.
DV_MAKEFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

DV_TESTS := smoke_reset mesi_random dma_modes reset_mid_traffic \
            putm_races_fwd_getm evict_m_with_putm_in_flight miss_all_ways_transient \
            dr05_write_slverr_reread dr07_inv_overtakes_data dr08_dirty_victim_reread \
            dr09_masked_dma_to_m dr15_duplicate_request dr16_forbidden_partition \
            perf_hit_latency perf_hit_throughput perf_stream_miss perf_stream_warm \
            perf_stream_dirty rogue_agents dr01_two_forwards_silent_owner dr02_data_from_sharer \
            dr03_masked_write_one_way_partition dr04_fence_release_first_access \
            dr06_bypass_under_stall dr14_putm_and_owner_data_same_cycle \
            dr17_full_load_no_timeout model_bypass_stall model_isdi_second_inv \
            model_victim_replay model_victim_stale_park

# each test group lists its tests in a fragment of its own
-include mk/dv/*.mk

TESTS += ref_model_selftest $(DV_TESTS)

$(foreach t,$(DV_TESTS),$(eval TEST_BUILD_$(t) := dv-build))

.PHONY: dv-build run-ref_model_selftest $(addprefix run-,$(DV_TESTS))

# ============================================================================
# Reference model on its own
# ============================================================================

run-ref_model_selftest:
	@mkdir -p $(DV_BUILD)
	@cc -std=c11 -O2 -Wall -Wextra -Werror -Idv/ref dv/ref/eyd_ref.c dv/ref/eyd_ref_selftest.c \
	  -o $(DV_BUILD)/ref_selftest \
	  || { echo "TEST FAILED ref_model_selftest: build error"; exit 1; }
	@$(DV_BUILD)/ref_selftest

# ============================================================================
# Testbench build, one binary for every test
# ============================================================================

$(DV_BIN): $(DV_SOURCES) $(COV_VLT) $(wildcard $(filter-out -f,$(DV_RTL)))
	@mkdir -p $(DV_BUILD)
	@{ $(VERILATE) $(DV_VFLAGS) --Mdir $(DV_OBJ) -o Vtb_eyd_llc \
	     $(DV_BASE) $(DV_RTL) $(DV_CHECKS) $(DV_IFS) $(DV_PKG) $(DV_TOP) $(CURDIR)/$(DV_REF) \
	   && $(call VL_MAKE,$(DV_OBJ),tb_eyd_llc,$(DV_MAKEFLAGS)); } \
	  > $(DV_BUILD)/build.txt 2>&1 \
	  || { grep -E '%Error|error:' $(DV_BUILD)/build.txt | head -n 30; rm -f $@; exit 1; }

# parallel test runs share the binary, so the build takes a lock
dv-build:
	@mkdir -p $(DV_BUILD)
	@flock $(DV_BUILD)/.lock $(MAKE) --no-print-directory $(DV_BIN)

# ============================================================================
# Tests
# ============================================================================

$(addprefix run-,$(DV_TESTS)): run-%:
	@$(MAKE) --no-print-directory dv-build \
	  || { echo "TEST FAILED $*: testbench build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@log=$(DV_OBJ)-$*-$(SEED).txt; \
	  $(DV_BIN) +TEST=$* +SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(if $(LENGTH),+LENGTH=$(LENGTH)) $(if $(TIMEOUT),+TIMEOUT=$(TIMEOUT)) \
	    $(call COV_RUN,$*-$(SEED)) > $$log 2>&1; \
	  status=$$?; \
	  grep -E '^RESULT ' $$log; \
	  result=$$(grep -E '^TEST (PASSED|FAILED) ' $$log | tail -n 1); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED $*" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  grep -E 'ERROR|%Error|%Fatal|Assertion' $$log | head -n 10; \
	  case "$$result" in \
	    "TEST FAILED $*"*) echo "$$result" ;; \
	    *) stop=$$(grep -m 1 -E '%Error|%Fatal' $$log); \
	       echo "TEST FAILED $*: $${stop:-no result line} (exit $$status, log $$log)" ;; \
	  esac; \
	  exit 1

# ============================================================================
# Extra fixed seeds of the random tests
# ============================================================================

# each seed is reported as a test of its own, name_s<seed>
DV_SEEDS_mesi_random  := 2 3 5 7
DV_SEEDS_rogue_agents := 2 3 4 5 52
DV_SEED_RANDOM        += mesi_random rogue_agents
DV_SEED_TESTS := $(foreach t,$(DV_SEED_RANDOM),$(addprefix $(t)_s,$(DV_SEEDS_$(t))))

TESTS += $(DV_SEED_TESTS)

$(foreach t,$(DV_SEED_TESTS),$(eval TEST_BUILD_$(t) := dv-build))

.PHONY: $(addprefix run-,$(DV_SEED_TESTS))

# $(1) test, $(2) seed
define dv_seed_run
run-$(1)_s$(2):
	@set -o pipefail; $$(MAKE) --no-print-directory run-$(1) SEED=$(2) \
	  | sed -e 's/^TEST \(PASSED\|FAILED\) $(1)\b/TEST \1 $(1)_s$(2)/'
endef

$(foreach t,$(DV_SEED_RANDOM),$(foreach s,$(DV_SEEDS_$(t)),$(eval $(call dv_seed_run,$(t),$(s)))))
