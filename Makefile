# ============================================================================
# Makefile : Eurydome-LLC build, lint, test and elaboration
# ============================================================================

SHELL      := /bin/bash
TEST       ?=
SEED       ?= 1
BUILD      := build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= 4

# lint and elaboration run as tests too, so one command checks everything
TESTS := lint_verilator lint_slang elab_yosys
-include mk/*.mk


.PHONY: all lint lint-verilator lint-slang test elab model help

all: lint test elab

help:
	@echo "make lint | make test [TEST=name SEED=n] | make elab | make model"
	@echo "tests: $(sort $(TESTS))"

# ============================================================================
# Lint
# ============================================================================

# every shipped build: the block at both set counts and the slice as layout top
LINT_BUILDS := eyd_llc:2048 eyd_llc:256 eyd_slice:2048 eyd_slice:256

lint: lint-verilator lint-slang

run-lint_verilator:
	@$(MAKE) --no-print-directory lint-verilator && echo "TEST PASSED lint_verilator" \
	  || { echo "TEST FAILED lint_verilator: see messages above"; exit 1; }

run-lint_slang:
	@$(MAKE) --no-print-directory lint-slang && echo "TEST PASSED lint_slang" \
	  || { echo "TEST FAILED lint_slang: see messages above"; exit 1; }

run-elab_yosys:
	@$(MAKE) --no-print-directory elab && echo "TEST PASSED elab_yosys" \
	  || { echo "TEST FAILED elab_yosys: see messages above"; exit 1; }

lint-verilator:
	@set -e; for b in $(LINT_BUILDS); do \
	  top=$${b%%:*}; sets=$${b##*:}; \
	  echo "verilator -Wall $$top Sets=$$sets"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/$$top.f \
	    --top-module $$top -GSets=$$sets; \
	done

lint-slang:
	@set -e; for b in $(LINT_BUILDS); do \
	  top=$${b%%:*}; sets=$${b##*:}; \
	  echo "slang $$top Sets=$$sets"; \
	  $(SLANG) -q -f rtl/$$top.f --top $$top -GSets=$$sets \
	    -Wextra -Werror; \
	done

# ============================================================================
# Tests
# ============================================================================

test:
ifeq ($(TEST),)
	@dv/run_tests $(sort $(TESTS))
else
	@$(MAKE) --no-print-directory run-$(TEST) SEED=$(SEED)
endif

# ============================================================================
# Elaboration
# ============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(LINT_BUILDS); do \
	  top=$${b%%:*}; sets=$${b##*:}; \
	  echo "yosys elab $$top Sets=$$sets"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$$top-$$sets.log \
	    -p "read_slang --keep-hierarchy -f rtl/$$top.f --top $$top -G Sets=$$sets; script syn/elab.ys"; \
	done
