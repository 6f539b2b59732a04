# ============================================================================
# pipe.mk : slice pipeline tests
# ============================================================================

SLICE_TESTS := slice_smoke slice_stall slice_axi_err slice_put_race slice_victim_replay \
               slice_victim_recall_wb slice_victim_stale_park slice_dma_mask slice_dma_shared \
               slice_dma_evict slice_dma_poison slice_buf_parity_poison slice_buf_parity_port3 \
               slice_maint_flush slice_set_recall_data slice_set_recall_foreign \
               slice_proto_err_port3 slice_cpl_tag_double slice_cpl_tag_double_peer \
               slice_flush_tag_double slice_merge_tag_double_peer slice_fill_tag_double \
               slice_fill_tag_double_dma slice_fill_tag_double_peer slice_fill_tag_double_peer_poison \
               slice_fill_tag_double_wb_full \
               slice_lost_tag_double_peer slice_cpl_park_recall \
               slice_cpl_park_wb slice_fill_restart_recall \
               slice_arb_aged_full slice_arb_maint_full \
               slice_lb_owner_parity slice_lb_victim_parity slice_cfg_reset slice_fb_late_parity \
               slice_buf_parity_patch slice_fb_late_patch

# tests that flip bits in the line buffer model, which the macro build lacks
SLICE_LB_ERR_TESTS := slice_lb_owner_parity slice_lb_victim_parity

SLICE_MACRO_TESTS := $(addsuffix _macro,$(filter-out $(SLICE_LB_ERR_TESTS),$(SLICE_TESTS)))

TESTS += $(SLICE_TESTS) $(SLICE_MACRO_TESTS)

SLICE_TB_DIR := $(BUILD)/slice/slice_tb
SLICE_TB_BIN := $(SLICE_TB_DIR)/Vslice_tb
SLICE_MACRO_DIR := $(BUILD)/slice/slice_macro
SLICE_MACRO_BIN := $(SLICE_MACRO_DIR)/Vslice_tb

$(foreach t,$(SLICE_TESTS),$(eval TEST_BUILD_$(t) := $(SLICE_TB_BIN)))
$(foreach t,$(SLICE_MACRO_TESTS),$(eval TEST_BUILD_$(t) := $(SLICE_MACRO_BIN)))

# the package files first, then interfaces, primitives, units and checkers
SLICE_TB_SRC := rtl/pkg/eyd_pkg.sv \
  $(wildcard rtl/slice/*_pkg.sv) \
  $(wildcard rtl/if/*.sv) \
  $(wildcard rtl/common/*.sv) \
  $(filter-out %_pkg.sv,$(wildcard rtl/slice/*.sv)) \
  $(wildcard rtl/check/*.sv) \
  dv/unit/slice/slice_tb_pkg.sv \
  dv/unit/slice/slice_axi_mem.sv \
  dv/unit/slice/slice_tb.sv

# test groups, included by the testbench module
SLICE_TB_INC := $(wildcard dv/unit/slice/*.svh)

# the testbench keeps unused DUT outputs and assigns its models blocking
SLICE_TB_WAIVE := -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ

# The tests are short, so the C++ is built for compile time, and the long
# testbench functions are split over files that compile side by side.
SLICE_TB_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# slice_tb_build: $(1) binary, $(2) extra sources and defines
define slice_tb_build
$(1): $(SLICE_TB_SRC) $(SLICE_TB_INC) $(filter %.sv,$(2)) $(COV_VLT)
	@mkdir -p $$(@D)
	@{ $$(VERILATE) --main --exe --timing --timescale 1ns/1ps --assert -Wall $$(SLICE_TB_WAIVE) \
	     $$(COV_VFLAGS) \
	     --output-split-cfuncs 200 \
	     --x-initial unique --x-assign unique \
	     -Idv/unit/slice --Mdir $$(@D) -o $$(@F) --top-module slice_tb $(2) $$(SLICE_TB_SRC) \
	   && $$(call VL_MAKE,$$(@D),slice_tb,$$(SLICE_TB_OPT)); } \
	  > $$(@D)/build.txt 2>&1 \
	  || { cat $$(@D)/build.txt; rm -f $$@; exit 1; }
endef

$(eval $(call slice_tb_build,$(SLICE_TB_BIN),))

# The same testbench with the RAM wrappers tiled from the ASAP7 macro
# models, as synthesis maps them at 256 sets
SLICE_MACRO_SRC := +define+EYD_ASAP7_MACROS dv/unit/mem/fakeram7_2048x39.sv dv/unit/mem/fakeregfile_128x64.sv

$(eval $(call slice_tb_build,$(SLICE_MACRO_BIN),$(SLICE_MACRO_SRC)))

# run-<test>: one directed run of a slice testbench binary, with the extra
# plusargs $(2), the binary $(3) and the testbench's own test name $(4)
define slice_tb_run
run-$(1):
	@$$(MAKE) -s --no-print-directory $(3) || { echo "TEST FAILED $(1): build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(3) +verilator+rand+reset+2 +verilator+seed+$$(SEED) +seed=$$(SEED) \
	  +test=$(4) $(2) $$(call COV_RUN,$(1)-$$(SEED)) > $(dir $(3))$(1).txt 2>&1; \
	  status=$$$$?; \
	  grep -v '^TEST ' $(dir $(3))$(1).txt; \
	  result=$$$$(grep '^TEST ' $(dir $(3))$(1).txt | tail -n 1); \
	  if [ $$$$status -eq 0 ] && [ "$$$$result" = "TEST PASSED $(4)" ]; then \
	    echo "TEST PASSED $(1)"; exit 0; \
	  fi; \
	  case "$$$$result" in \
	    "TEST FAILED $(4)"*) echo "TEST FAILED $(1)$$$${result#TEST FAILED $(4)}" ;; \
	    *) reason=$$$$(grep -m1 -E '%Error|Assertion failed' $(dir $(3))$(1).txt); \
	       echo "TEST FAILED $(1): no result line (exit $$$$status) $$$${reason}" ;; \
	  esac; \
	  exit 1
endef

# a test of the behavioral build
slice_test = $(call slice_tb_run,$(1),$(2),$(SLICE_TB_BIN),$(1))

# a test of the macro build, named after the behavioral test with _macro
slice_macro_test = $(call slice_tb_run,$(1)_macro,$(2),$(SLICE_MACRO_BIN),$(1))

# a test of the behavioral build, and of the macro build unless it corrupts the line buffer model
slice_both = $(eval $(call slice_test,$(1),$(2)))$(if $(filter $(1),$(SLICE_LB_ERR_TESTS)),,$(eval $(call slice_macro_test,$(1),$(2))))

$(call slice_both,slice_smoke,)
$(call slice_both,slice_stall,+stall)

# reads of line 0xc28 are answered with SLVERR
$(call slice_both,slice_axi_err,+axi_err +rd_err_line=c28)

# the agent answers in the cycle after its data leaves the slice
$(call slice_both,slice_put_race,+turn=0)

# a woken GetM meets a victim picked in the cycle before, over +-10 cycles, with
# a masked DMA write whose merge slots hold the replay back by two cycles
$(call slice_both,slice_victim_replay,)

# an op behind a victim whose owner answers the recall at once, with 0 to 6
# cycles between requests, then a GetM replayed after a run of replays, whose
# victim's recall is answered 0 to 24 cycles after the run, so that in one
# round it reaches P in the cycle in which the victim of its line retires
$(call slice_both,slice_victim_stale_park,)

# coherent byte-masked DMA writes over an M copy and into a one-way partition
$(call slice_both,slice_dma_mask,)

# a coherent masked DMA write to a line shared by two agents
$(call slice_both,slice_dma_shared,)

# a masked DMA write at offset 16, evicted from a one-way partition 4 cycles later
$(call slice_both,slice_dma_evict,)

# a masked DMA write miss whose memory read returns SLVERR (line 0x3056)
$(call slice_both,slice_dma_poison,+axi_err +rd_err_line=3056)

# a masked DMA write miss with a clean fill and a line buffer group that fails parity
$(call slice_both,slice_buf_parity_poison,)

# the same write from DMA port 3, whose source number is also the no-source value
$(call slice_both,slice_buf_parity_port3,)

# owner Data for a GetS and a victim recall, with one bit of the tracker's
# line buffer row inverted before the completion reads it
$(call slice_both,slice_lb_owner_parity,)
$(call slice_both,slice_lb_victim_parity,)

# a masked DMA write miss whose fill buffer row has one bit inverted after
# dispatch checked it and before stage P reads it again
$(call slice_both,slice_fb_late_parity,)

# full-line DMA writes with a line buffer group that fails parity, each with a
# GetS miss on another line of the set entering A from 2 cycles before to 5
# cycles after it, so that in one round the GetS in P takes the poison found
# in W into its set write
$(call slice_both,slice_buf_parity_patch,)

# the same with masked DMA writes whose fill buffer row flips a bit after
# dispatch, and a GetS miss sent 0 to 5 cycles after the dispatch
$(call slice_both,slice_fb_late_patch,)

# one reset edge while the configuration input holds other values
$(call slice_both,slice_cfg_reset,)

# a range flush over a line dirty in the LLC, a line owned in M and a clean line
$(call slice_both,slice_maint_flush,)

# a dirty victim held in M by its owner is written once, after the recall
$(call slice_both,slice_victim_recall_wb,)

# Inv-Set data of an M line in a set with an unreadable way reaches memory
$(call slice_both,slice_set_recall_data,)

# Inv-Set data of a line of the same set index in another slice is dropped and logged
$(call slice_both,slice_set_recall_foreign,)

# a coherent DMA read from port 3 whose completion misses on a tag double-bit error
# writes the owner's data to memory, recalls the set and runs again
$(call slice_both,slice_proto_err_port3,)

# the same for a GetS of an agent waiting on the owner's Fwd-GetS answer
$(call slice_both,slice_cpl_tag_double,)

# the GetS again, with the error in another way of the set: it completes with the
# owner's data, which also goes to memory
$(call slice_both,slice_cpl_tag_double_peer,)

# the same for a range flush, whose step is issued again after the recall
$(call slice_both,slice_flush_tag_double,)

# a byte-masked DMA write to a shared line, with the error in another way of the set:
# its merged line also goes to memory
$(call slice_both,slice_merge_tag_double_peer,)

# a GetS waits on an owner of a line dirty in the LLC while a clean V line of the set
# takes the error, and the owner is fenced: memory must end with the line poisoned,
# which a read after LOSS_CLEAR sees
$(call slice_both,slice_lost_tag_double_peer,)

# a GetS whose poisoned fill meets its own way made unreadable while the read was
# held, and the same for a byte-masked DMA write whose fill merges under its bytes
$(call slice_both,slice_fill_tag_double,)
$(call slice_both,slice_fill_tag_double_dma,)

# a byte-masked DMA write whose fill merges in a readable way while another way of
# the set has become unreadable, with a clean fill and with memory returning poison:
# memory must end with the merged line, clean or poisoned as the fill was
$(call slice_both,slice_fill_tag_double_peer,)
$(call slice_both,slice_fill_tag_double_peer_poison,)

# the same write while 48 dirty victims of another set hold every writeback entry:
# the fill is dropped, and the write runs again after the recall, acknowledged poisoned
$(call slice_both,slice_fill_tag_double_wb_full,)

# completions whose own way is unreadable park while four other sets fill the recall
# queue, and while 48 dirty victims hold every writeback entry, and a poisoned fill
# whose own way became unreadable restarts its GetS while the recall queue is full
$(call slice_both,slice_cpl_park_recall,)
$(call slice_both,slice_cpl_park_wb,)
$(call slice_both,slice_fill_restart_recall,)

# every request tracker waits on a held forward while a request of a source at its
# quota ages in A, and 44 completions must pass at the rate of their answers
$(call slice_both,slice_arb_aged_full,)

# every request tracker waits on a held forward and a GetS waits in A for one,
# while a line flush offers a step that needs a reserved tracker
$(call slice_both,slice_arb_maint_full,)
