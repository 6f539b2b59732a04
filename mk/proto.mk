# ============================================================================
# proto.mk : protocol engine and maintenance sequencer unit tests
# ============================================================================

TESTS += proto_table proto_corner proto_maint

PROTO_DIR := $(BUILD)/proto

PROTO_RTL := rtl/pkg/eyd_pkg.sv rtl/slice/eyd_proto_pkg.sv rtl/slice/eyd_proto_req.sv \
             rtl/slice/eyd_proto_cpl.sv rtl/slice/eyd_proto_mnt.sv rtl/slice/eyd_proto.sv \
             rtl/check/eyd_proto_chk.sv

PROTO_TB  := dv/unit/proto/proto_tb.sv dv/unit/proto/proto_cells.svh \
             dv/unit/proto/proto_corner.svh

MAINT_RTL := rtl/pkg/eyd_pkg.sv rtl/if/eyd_chan_if.sv rtl/slice/eyd_proto_pkg.sv \
             rtl/slice/eyd_maint.sv rtl/check/eyd_maint_chk.sv

MAINT_TB  := dv/unit/proto/maint_tb.sv

# The testbench C++ is built without optimization, because the long cell
# tables take many minutes at -Os and run in well under a second at -O0.
# The testbenches read only part of the shared package.
PROTO_VFLAGS := --main --exe --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                --x-initial unique --x-assign unique -Idv/unit/proto \
                --output-split-cfuncs 200 $(COV_VFLAGS)
PROTO_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0

# one binary serves the table and corner tests
$(PROTO_DIR)/tb/Vproto_tb: $(PROTO_RTL) $(PROTO_TB) $(COV_VLT)
	@mkdir -p $(PROTO_DIR)/tb
	@{ $(VERILATE) $(PROTO_VFLAGS) --Mdir $(PROTO_DIR)/tb -o Vproto_tb --top-module proto_tb \
	     $(PROTO_RTL) dv/unit/proto/proto_tb.sv \
	   && $(call VL_MAKE,$(PROTO_DIR)/tb,proto_tb,$(PROTO_OPT)); } > $(PROTO_DIR)/tb/build.txt 2>&1 \
	  || { cat $(PROTO_DIR)/tb/build.txt; rm -f $@; exit 1; }

$(PROTO_DIR)/maint/Vmaint_tb: $(MAINT_RTL) $(MAINT_TB) $(COV_VLT)
	@mkdir -p $(PROTO_DIR)/maint
	@{ $(VERILATE) $(PROTO_VFLAGS) --Mdir $(PROTO_DIR)/maint -o Vmaint_tb --top-module maint_tb \
	     $(MAINT_RTL) $(MAINT_TB) \
	   && $(call VL_MAKE,$(PROTO_DIR)/maint,maint_tb,$(PROTO_OPT)); } > $(PROTO_DIR)/maint/build.txt 2>&1 \
	  || { cat $(PROTO_DIR)/maint/build.txt; rm -f $@; exit 1; }

TEST_BUILD_proto_table  := $(PROTO_DIR)/tb/Vproto_tb
TEST_BUILD_proto_corner := $(PROTO_DIR)/tb/Vproto_tb
TEST_BUILD_proto_maint  := $(PROTO_DIR)/maint/Vmaint_tb

# $(1) test, $(2) binary
define proto_run
	@$(MAKE) --no-print-directory $(2) || { echo "TEST FAILED $(1): build error"; exit 1; }
	@mkdir -p $(PROTO_DIR)/$(1) $(COV_DATA)
	@$(2) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +test=$(1) \
	  $(call COV_RUN,$(1)-$(SEED)) > $(PROTO_DIR)/$(1)/run.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(PROTO_DIR)/$(1)/run.txt; \
	  result=$$(grep '^TEST ' $(PROTO_DIR)/$(1)/run.txt); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED $(1)" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED $(1)"*) echo "$$result" | tail -n 1 ;; \
	    *) echo "TEST FAILED $(1): no single result line (exit $$status)" ;; \
	  esac; \
	  exit 1
endef

run-proto_table:
	$(call proto_run,proto_table,$(PROTO_DIR)/tb/Vproto_tb)

run-proto_corner:
	$(call proto_run,proto_corner,$(PROTO_DIR)/tb/Vproto_tb)

run-proto_maint:
	$(call proto_run,proto_maint,$(PROTO_DIR)/maint/Vmaint_tb)
