# ============================================================================
# Makefile : Eurydome-LLC build, lint, test and elaboration
# ============================================================================

SHELL      := /bin/bash
TEST       ?=
SEED       ?= 1
BUILD      := build
VERILATOR  ?= verilator
VERILATE   ?= mk/verilate
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc 2> /dev/null || echo 2)

# A make run under a parallel make (dv/run_tests, make -j) shares its job
# slots with the sub-makes of the builds, which otherwise take JOBS.
SUB_JOBS    = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# C++ of a verilated model, built by make so that it joins those job slots.
# The Verilator runtime objects are compiled once into VL_RUNTIME and copied
# into each model folder. $(1) object folder, $(2) top module, $(3) extra
# make variables
VL_RUNTIME ?= $(abspath $(BUILD))/vlrt
VL_MAKE     = mk/vl_make $(1) V$(2) $(VL_RUNTIME) $(MAKE) $(SUB_JOBS) --no-print-directory \
                -C $(1) -f V$(2).mk $(3)
export VERILATOR

# Loops of more than 16 turns stay loops in the C++. The 64-tracker loops of
# the tracker checker otherwise unroll into most of the C++ of a whole-block
# testbench (221 MB against 61 MB for top_llc).
VL_UNROLL  := --unroll-count 16

# Every simulation build counts line and branch coverage of the RTL and the
# cover points of the bound cover modules, and each run writes its own data
# file, named after the test and seed in $(1).
COV_DIR    := $(BUILD)/cov
COV_DATA   := $(abspath $(COV_DIR))/data
COV_VLT    := dv/cov/coverage.vlt
COV_VFLAGS := --coverage-line --coverage-user $(COV_VLT)
COV_RUN     = +verilator+coverage+file+$(COV_DATA)/$(1).dat

# lint and elaboration run as tests too, so one command checks everything
TESTS := lint_verilator lint_slang elab_yosys
-include mk/*.mk


.PHONY: all lint lint-verilator lint-slang test elab model help test-plan

all: lint test elab

help:
	@echo "make lint | make test [TEST=name SEED=n] | make elab | make coverage | make model"
	@echo "tests: $(sort $(TESTS))"

# ============================================================================
# Lint
# ============================================================================

# every shipped build: the block at both set counts and the slice as layout top
LINT_BUILDS := eyd_llc-2048 eyd_llc-256 eyd_slice-2048 eyd_slice-256

lint: lint-verilator lint-slang

# the builds of one check run side by side, and every build runs even after a failure
run-lint_verilator:
	@$(MAKE) $(SUB_JOBS) -k --no-print-directory lint-verilator && echo "TEST PASSED lint_verilator" \
	  || { echo "TEST FAILED lint_verilator: see messages above"; exit 1; }

run-lint_slang:
	@$(MAKE) $(SUB_JOBS) -k --no-print-directory lint-slang && echo "TEST PASSED lint_slang" \
	  || { echo "TEST FAILED lint_slang: see messages above"; exit 1; }

run-elab_yosys:
	@$(MAKE) $(SUB_JOBS) -k --no-print-directory elab && echo "TEST PASSED elab_yosys" \
	  || { echo "TEST FAILED elab_yosys: see messages above"; exit 1; }

LINT_TOP  = $(firstword $(subst -, ,$*))
LINT_SETS = $(lastword $(subst -, ,$*))

lint-verilator: $(addprefix lint-verilator-,$(LINT_BUILDS))
lint-slang: $(addprefix lint-slang-,$(LINT_BUILDS))

.PHONY: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	@echo "verilator -Wall $(LINT_TOP) Sets=$(LINT_SETS)"
	@$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/$(LINT_TOP).f \
	  --top-module $(LINT_TOP) -GSets=$(LINT_SETS)

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	@echo "slang $(LINT_TOP) Sets=$(LINT_SETS)"
	@$(SLANG) -q -f rtl/$(LINT_TOP).f --top $(LINT_TOP) -GSets=$(LINT_SETS) \
	  -Wextra -Werror

# ============================================================================
# Tests
# ============================================================================

test:
ifeq ($(TEST),)
	@dv/run_tests -j $(JOBS) $(sort $(TESTS))
else
	@$(MAKE) --no-print-directory run-$(TEST) SEED=$(SEED)
endif

# one line per test: its name, then the build it needs first (or -)
test-plan:
	@$(foreach t,$(sort $(TESTS)),echo "$(t) $(or $(TEST_BUILD_$(t)),-)";)

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(LINT_BUILDS))

.PHONY: $(addprefix elab-,$(LINT_BUILDS))

$(addprefix elab-,$(LINT_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab $(LINT_TOP) Sets=$(LINT_SETS)"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(LINT_TOP)-$(LINT_SETS).log \
	  -p "read_slang --keep-hierarchy -f rtl/$(LINT_TOP).f --top $(LINT_TOP) -G Sets=$(LINT_SETS); script syn/elab.ys"
