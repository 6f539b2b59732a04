# ============================================================================
# mut.mk : mutant runs and the tracker file proof
# ============================================================================

MUT_BUILD    := $(BUILD)/mut
FORMAL_BUILD := $(MUT_BUILD)/formal

# the mutants of every unit whose own tests pass run with the tests
TESTS += mutants

.PHONY: run-mutants formal formal-bmc formal-cover formal-sva

# ============================================================================
# Mutants
# ============================================================================

# tests of the enabled mutant rows and of the fix removals
MUT_TESTS := $(sort $(shell \
  awk -F'\t' 'NR == FNR { sub(/[ \t]+$$/, ""); on[$$0] = 1; next } \
               !/^\#/ && ($$2 in on) { print $$6 }' dv/mutants/enabled.txt dv/mutants/table.tsv; \
  awk -F'\t' '!/^\#/ && $$1 != "id" { print $$3 }' dv/mutants/removals.tsv))

# Each mutant copy starts from the tree's own build of its test binary, so
# these builds come first. A failed build leaves the copies to build alone.
TEST_BUILD_mutants = $(sort $(foreach t,$(MUT_TESTS),$(TEST_BUILD_$(t))))

# as many mutants at once as make test has job slots
run-mutants:
	+@$(MAKE) -k --no-print-directory $(TEST_BUILD_mutants) > /dev/null 2>&1 \
	  || echo "some test binaries did not build, their mutants build from the start"
	+@MUT_JOBS=$(JOBS) VL_RUNTIME=$(VL_RUNTIME) dv/mutants/run --enabled

# ============================================================================
# Formal
# ============================================================================

FORMAL_RTL := rtl/pkg/eyd_pkg.sv rtl/if/eyd_trk_if.sv rtl/if/eyd_err_if.sv \
              rtl/common/eyd_fifo.sv rtl/common/eyd_ram_1r1w.sv \
              rtl/common/eyd_ram_1r1w_mask.sv \
              rtl/slice/eyd_line_buf.sv $(sort $(wildcard rtl/slice/eyd_trk_*.sv))

FORMAL_LIMIT ?= 600

formal: formal-bmc formal-cover formal-sva

# An undecided or timed-out proof is a failure, never a pass.
formal-bmc formal-cover: formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(abspath $(FORMAL_RTL) dv/formal/eyd_trk_formal.sv) > $(FORMAL_BUILD)/files.f
	@start=$$(date +%s); \
	  ( cd dv/formal && timeout $(FORMAL_LIMIT) sby -f -d $(CURDIR)/$(FORMAL_BUILD)/$* \
	    eyd_trk_formal.sby $* ) > $(FORMAL_BUILD)/$*.txt 2>&1; \
	  status=$$?; secs=$$(( $$(date +%s) - start )); \
	  grep -E 'summary|DONE|Assert failed|Unreached|Reached' $(FORMAL_BUILD)/$*.txt | tail -n 20; \
	  echo "trk_formal_$*: $${secs} s"; \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.txt; then \
	    echo "TEST PASSED trk_formal_$*"; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TEST FAILED trk_formal_$*: no result within $(FORMAL_LIMIT)s"; exit 1; \
	  else \
	    echo "TEST FAILED trk_formal_$*: see $(FORMAL_BUILD)/$*.txt"; exit 1; \
	  fi

formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva
	@$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal \
	  --x-initial unique --x-assign unique \
	  --Mdir $(FORMAL_BUILD)/sva -o Vtb --top-module tb_eyd_trk_formal \
	  $(FORMAL_RTL) dv/formal/eyd_trk_formal.sv dv/formal/tb_eyd_trk_formal.sv \
	  > $(FORMAL_BUILD)/sva/build.txt 2>&1 \
	  || { tail -n 30 $(FORMAL_BUILD)/sva/build.txt; echo "TEST FAILED trk_formal_sva: build error"; exit 1; }
	@$(FORMAL_BUILD)/sva/Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  > $(FORMAL_BUILD)/sva/run.txt 2>&1; \
	  status=$$?; \
	  grep -E 'chain replays|Assertion|%Error' $(FORMAL_BUILD)/sva/run.txt | head -n 10; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED trk_formal_sva$$' $(FORMAL_BUILD)/sva/run.txt \
	     && ! grep -q 'Assertion failed' $(FORMAL_BUILD)/sva/run.txt; then \
	    echo "TEST PASSED trk_formal_sva"; \
	  else \
	    reason=$$(grep -m 1 '^TEST FAILED' $(FORMAL_BUILD)/sva/run.txt | sed 's/^TEST FAILED trk_formal_sva: //'); \
	    echo "TEST FAILED trk_formal_sva: $${reason:-assertion or simulator exit $$status}"; exit 1; \
	  fi
