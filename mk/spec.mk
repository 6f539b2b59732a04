# ============================================================================
# spec.mk : register header check and document build
# ============================================================================

TESTS += regs_header

REGS_HEADER_DIR := $(BUILD)/spec/regs_header

# the check reads only part of the shared package, so its unused items are waived
REGS_HEADER_WAIVE := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

run-regs_header:
	@mkdir -p $(REGS_HEADER_DIR)
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -Isw dv/unit/regs_header/regs_header_dpi.c \
	  || { echo "TEST FAILED regs_header: header does not compile as C99"; exit 1; }
	@$(VERILATOR) --binary --timing --assert -Wall $(REGS_HEADER_WAIVE) -j $(JOBS) \
	  --x-initial unique --x-assign unique \
	  --Mdir $(REGS_HEADER_DIR) -o Vregs_header --top-module regs_header_tb \
	  -CFLAGS "-I$(CURDIR)/sw" \
	  rtl/pkg/eyd_pkg.sv dv/unit/regs_header/regs_header_tb.sv \
	  dv/unit/regs_header/regs_header_dpi.c > $(REGS_HEADER_DIR)/build.txt 2>&1 \
	  || { cat $(REGS_HEADER_DIR)/build.txt; echo "TEST FAILED regs_header: build error"; exit 1; }
	@$(REGS_HEADER_DIR)/Vregs_header +verilator+rand+reset+2 +verilator+quiet \
	  > $(REGS_HEADER_DIR)/run.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(REGS_HEADER_DIR)/run.txt; \
	  result=$$(grep '^TEST ' $(REGS_HEADER_DIR)/run.txt); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED regs_header" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED regs_header"*) echo "$$result" | tail -n 1 ;; \
	    *) echo "TEST FAILED regs_header: no single result line (exit $$status)" ;; \
	  esac; \
	  exit 1

# ============================================================================
# Documents
# ============================================================================

SPEC_DOCS := doc/interface.rst doc/registers.rst doc/architecture.rst doc/design_review.rst

.PHONY: doc-check
doc-check:
	@mkdir -p $(BUILD)/spec/doc
	@set -e; for d in $(SPEC_DOCS); do \
	  python3 -m docutils --halt=warning $$d $(BUILD)/spec/doc/$$(basename $$d .rst).html; \
	  echo "docutils clean: $$d"; \
	done
