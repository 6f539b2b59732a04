# ============================================================================
# mem.mk : data array, writeback buffer and AXI master unit tests
# ============================================================================

MEM_BUILD   := $(BUILD)/mem
MEM_SEED    ?= $(if $(SEED),$(SEED),1)
MEM_VFLAGS  := --main --exe --timing --assert --x-initial unique --x-assign unique \
               -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS)
MEM_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
MEM_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(MEM_SEED)

MEM_COMMON  := rtl/pkg/eyd_pkg.sv \
               rtl/common/eyd_fifo.sv \
               rtl/common/eyd_secded_enc.sv \
               rtl/common/eyd_secded_dec.sv \
               rtl/common/eyd_ram_1rw.sv \
               rtl/common/eyd_ram_1r1w.sv \
               rtl/common/eyd_ram_1r1w_mask.sv

MEM_IFS     := rtl/if/eyd_data_if.sv \
               rtl/if/eyd_wb_if.sv \
               rtl/if/eyd_mem_if.sv \
               rtl/if/eyd_trk_if.sv \
               rtl/if/eyd_chan_if.sv \
               rtl/if/eyd_err_if.sv

MEM_RTL     := rtl/slice/eyd_data_array.sv \
               rtl/slice/eyd_data_dec.sv \
               rtl/slice/eyd_lost_lines.sv \
               rtl/slice/eyd_wb_buf.sv \
               rtl/slice/eyd_fill_out.sv \
               rtl/slice/eyd_axi_fill.sv \
               rtl/slice/eyd_axi_read.sv \
               rtl/slice/eyd_axi_master.sv

MEM_CHK     := rtl/check/eyd_data_array_chk.sv \
               rtl/check/eyd_wb_buf_chk.sv \
               rtl/check/eyd_axi_master_chk.sv \
               rtl/check/eyd_axi_read_chk.sv \
               rtl/check/eyd_axi_fill_chk.sv \
               rtl/check/eyd_lost_lines_chk.sv \
               rtl/check/eyd_fill_out_chk.sv \
               rtl/check/eyd_fifo_chk.sv

MEM_MACROS  := dv/unit/mem/fakeram7_2048x39.sv \
               dv/unit/mem/fakeregfile_128x64.sv

MEM_AXI_TB  := dv/unit/mem/eyd_mem_dut.sv \
               dv/unit/mem/eyd_tb_axi_mem.sv \
               dv/unit/mem/tb_mem_axi.sv

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

$(MEM_BUILD)/data_array/sim: $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) $(MEM_CHK) dv/unit/mem/tb_mem_data_array.sv $(COV_VLT)
	@mkdir -p $(@D)
	$(VERILATE) $(MEM_VFLAGS) $(MEM_COMMON) rtl/if/eyd_data_if.sv rtl/slice/eyd_data_array.sv rtl/slice/eyd_data_dec.sv \
	  rtl/check/eyd_data_array_chk.sv dv/unit/mem/tb_mem_data_array.sv \
	  --top-module tb_mem_data_array -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  && $(call VL_MAKE,$(@D),tb_mem_data_array,$(MEM_OPT)) >> $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

$(MEM_BUILD)/data_array_full/sim: $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) $(MEM_CHK) dv/unit/mem/tb_mem_data_array.sv $(COV_VLT)
	@mkdir -p $(@D)
	$(VERILATE) $(MEM_VFLAGS) $(MEM_COMMON) rtl/if/eyd_data_if.sv rtl/slice/eyd_data_array.sv rtl/slice/eyd_data_dec.sv \
	  rtl/check/eyd_data_array_chk.sv dv/unit/mem/tb_mem_data_array.sv \
	  --top-module tb_mem_data_array -GSets=2048 -GName='"mem_data_array_full"' \
	  -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  && $(call VL_MAKE,$(@D),tb_mem_data_array,$(MEM_OPT)) >> $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

$(MEM_BUILD)/axi/sim: $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) $(MEM_CHK) $(MEM_AXI_TB) $(COV_VLT)
	@mkdir -p $(@D)
	$(VERILATE) $(MEM_VFLAGS) $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) $(MEM_CHK) $(MEM_AXI_TB) \
	  --top-module tb_mem_axi -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  && $(call VL_MAKE,$(@D),tb_mem_axi,$(MEM_OPT)) >> $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# the same testbench with the RAM wrappers tiled from ASAP7 macro models
$(MEM_BUILD)/axi_macro/sim: $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) $(MEM_CHK) $(MEM_AXI_TB) $(MEM_MACROS) $(COV_VLT)
	@mkdir -p $(@D)
	$(VERILATE) $(MEM_VFLAGS) +define+EYD_ASAP7_MACROS $(MEM_MACROS) $(MEM_COMMON) $(MEM_IFS) \
	  $(MEM_RTL) $(MEM_CHK) $(MEM_AXI_TB) \
	  --top-module tb_mem_axi -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  && $(call VL_MAKE,$(@D),tb_mem_axi,$(MEM_OPT)) >> $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# The verdict is the test's own TEST line, and a simulator stop without one
# (an assertion, the watchdog, a crash) is a failure.
define mem_run
	@mkdir -p $(MEM_BUILD) $(COV_DATA)
	@$(2) $(MEM_RUNARGS) $(3) $(call COV_RUN,$(1)-$(MEM_SEED)) > $(MEM_BUILD)/$(1).log 2>&1; rc=$$?; \
	grep -v '^TEST ' $(MEM_BUILD)/$(1).log | grep -v '^- ' | tail -n 20; \
	line=$$(grep -E '^TEST (PASSED|FAILED) $(1)' $(MEM_BUILD)/$(1).log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$line" = "TEST PASSED $(1)" ]; then echo "$$line"; \
	elif [ -n "$$line" ] && [ "$$line" != "TEST PASSED $(1)" ]; then echo "$$line"; exit 1; \
	else echo "TEST FAILED $(1): simulator exit $$rc without a verdict, see $(MEM_BUILD)/$(1).log"; exit 1; fi
endef

MEM_TESTS := mem_data_array mem_data_array_full mem_axi mem_stream mem_wb mem_dr08 mem_retry mem_lost mem_lost_clear \
             mem_reset mem_axi_macro mem_fence mem_loss mem_wb_order mem_op_queue mem_fb_parity \
             mem_fb_late_parity mem_set_drop mem_rd_err_beat mem_exokay

TESTS += $(MEM_TESTS)

TEST_BUILD_mem_data_array      := $(MEM_BUILD)/data_array/sim
TEST_BUILD_mem_data_array_full := $(MEM_BUILD)/data_array_full/sim
TEST_BUILD_mem_axi_macro       := $(MEM_BUILD)/axi_macro/sim
$(foreach t,$(filter-out mem_data_array mem_data_array_full mem_axi_macro,$(MEM_TESTS)),\
  $(eval TEST_BUILD_$(t) := $(MEM_BUILD)/axi/sim))

.PHONY: $(addprefix run-,$(MEM_TESTS)) test-mem lint-mem

run-mem_data_array: $(MEM_BUILD)/data_array/sim
	$(call mem_run,mem_data_array,$<,)

run-mem_data_array_full: $(MEM_BUILD)/data_array_full/sim
	$(call mem_run,mem_data_array_full,$<,)

run-mem_axi run-mem_stream run-mem_wb run-mem_dr08 run-mem_retry run-mem_lost run-mem_lost_clear run-mem_reset \
run-mem_fence run-mem_loss run-mem_wb_order run-mem_op_queue run-mem_fb_parity run-mem_fb_late_parity \
run-mem_set_drop run-mem_rd_err_beat run-mem_exokay: run-%: $(MEM_BUILD)/axi/sim
	$(call mem_run,$*,$<,+test=$*)

run-mem_axi_macro: $(MEM_BUILD)/axi_macro/sim
	$(call mem_run,mem_axi_macro,$<,+test=mem_axi +name=mem_axi_macro)

test-mem: $(addprefix run-,$(MEM_TESTS))

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

MEM_LINT_SRC := $(MEM_COMMON) $(MEM_IFS) $(MEM_RTL) dv/unit/mem/eyd_mem_dut.sv

lint-mem:
	verilator --lint-only -Wall dv/unit/mem/lint.vlt $(MEM_LINT_SRC) --top-module eyd_mem_dut
	verilator --lint-only -Wall dv/unit/mem/lint.vlt $(MEM_LINT_SRC) --top-module eyd_mem_dut -GSets=2048
	slang --quiet -Wextra -Werror $(MEM_LINT_SRC) $(MEM_CHK) --top eyd_mem_dut
