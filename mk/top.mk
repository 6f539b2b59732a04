# ============================================================================
# top.mk : top-level port unit tests
# ============================================================================

TESTS += top_ingress top_egress top_dma top_regs top_xbar top_llc top_llc_traffic \
  top_llc_fence top_regs_release_queue

TOP_DIR := $(BUILD)/top

# shared sources of every top unit test, checkers bound in
TOP_BASE := rtl/pkg/eyd_pkg.sv \
  rtl/top/eyd_top_pkg.sv \
  rtl/common/eyd_fifo.sv \
  rtl/common/eyd_fifo_peek.sv \
  rtl/common/eyd_ram_1r1w.sv \
  rtl/common/eyd_ram_1r1w_mask.sv \
  rtl/top/eyd_rr_arb.sv \
  rtl/check/eyd_fifo_chk.sv \
  rtl/check/eyd_fifo_peek_chk.sv

TOP_SRC_ingress := rtl/top/eyd_ingress.sv rtl/check/eyd_ingress_chk.sv \
  rtl/check/eyd_ingress_drop_chk.sv
TOP_SRC_egress  := rtl/top/eyd_fwd_fanout.sv rtl/top/eyd_egress.sv \
  rtl/check/eyd_fwd_fanout_chk.sv rtl/check/eyd_egress_chk.sv
TOP_SRC_dma     := rtl/top/eyd_dma_port.sv rtl/check/eyd_dma_port_chk.sv
TOP_SRC_regs    := rtl/top/eyd_err_agg.sv rtl/top/eyd_regs.sv \
  rtl/check/eyd_err_agg_chk.sv rtl/check/eyd_regs_chk.sv
TOP_SRC_xbar    := rtl/top/eyd_xbar.sv rtl/check/eyd_xbar_chk.sv rtl/check/eyd_xbar_rsp_chk.sv

# testbenches assign their models blocking and leave some DUT outputs open
TOP_WAIVE := -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS)

# short runs, so the C++ is built for compile time
TOP_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# $(1): unit name; the test is top_$(1), its bench dv/unit/top/tb_top_$(1).sv
define top_test
$(TOP_DIR)/$(1)/sim: $(TOP_BASE) $(TOP_SRC_$(1)) dv/unit/top/tb_top_$(1).sv dv/unit/top/tb_common.svh $(COV_VLT)
	@mkdir -p $(TOP_DIR)/$(1)
	@{ $(VERILATE) --main --exe --timing --assert $(TOP_WAIVE) \
	     --x-initial unique --x-assign unique -Idv/unit/top \
	     --Mdir $(TOP_DIR)/$(1) -o sim --top-module tb_top_$(1) \
	     $(TOP_BASE) $(TOP_SRC_$(1)) dv/unit/top/tb_top_$(1).sv \
	   && $$(call VL_MAKE,$(TOP_DIR)/$(1),tb_top_$(1),$(TOP_OPT)); } \
	  > $(TOP_DIR)/$(1)/build.txt 2>&1 \
	  || { cat $(TOP_DIR)/$(1)/build.txt; rm -f $$@; exit 1; }

TEST_BUILD_top_$(1) := $(TOP_DIR)/$(1)/sim

run-top_$(1):
	@$$(MAKE) --no-print-directory $(TOP_DIR)/$(1)/sim || { echo "TEST FAILED top_$(1): build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(TOP_DIR)/$(1)/sim +verilator+rand+reset+2 +verilator+seed+$$(SEED) \
	  $$(call COV_RUN,top_$(1)-$$(SEED)) > $(TOP_DIR)/$(1)/run.txt 2>&1; \
	  status=$$$$?; \
	  grep -v '^TEST ' $(TOP_DIR)/$(1)/run.txt | grep -v '^- ' ; \
	  result=$$$$(grep '^TEST ' $(TOP_DIR)/$(1)/run.txt | tail -n 1); \
	  if [ $$$$status -eq 0 ] && [ "$$$$result" = "TEST PASSED top_$(1)" ]; then \
	    echo "$$$$result"; exit 0; \
	  fi; \
	  case "$$$$result" in \
	    "TEST FAILED top_$(1)"*) echo "$$$$result" ;; \
	    *) echo "TEST FAILED top_$(1): no result line (exit $$$$status)" ;; \
	  esac; \
	  exit 1
endef

$(foreach u,ingress egress dma regs xbar,$(eval $(call top_test,$(u))))

# register bench, a release written in the cycle a waiting release starts
TEST_BUILD_top_regs_release_queue := $(TOP_DIR)/regs/sim

run-top_regs_release_queue:
	@$(MAKE) --no-print-directory $(TOP_DIR)/regs/sim || { echo "TEST FAILED top_regs_release_queue: build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(TOP_DIR)/regs/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +release_queue \
	  $(call COV_RUN,top_regs_release_queue-$(SEED)) > $(TOP_DIR)/regs/release_queue.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(TOP_DIR)/regs/release_queue.txt | grep -v '^- ' ; \
	  result=$$(grep '^TEST ' $(TOP_DIR)/regs/release_queue.txt | tail -n 1); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED top_regs_release_queue" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED top_regs_release_queue"*) echo "$$result" ;; \
	    *) echo "TEST FAILED top_regs_release_queue: no result line (exit $$status)" ;; \
	  esac; \
	  exit 1

# ============================================================================
# Block smoke test through the top-level ports, layout set count
# ============================================================================

TOP_LLC_SRC := $(shell sed -e 's|^-f ||' -e '/^\/\//d' rtl/eyd_slice.f 2>/dev/null) \
  $(shell sed -e '/^-f /d' -e '/^\/\//d' rtl/eyd_llc.f 2>/dev/null) \
  $(wildcard rtl/check/*.sv) dv/unit/top/tb_top_llc.sv

$(TOP_DIR)/llc/sim: $(TOP_LLC_SRC) dv/unit/top/tb_common.svh $(COV_VLT)
	@mkdir -p $(TOP_DIR)/llc
	@{ $(VERILATE) --main --exe --timing --assert $(TOP_WAIVE) $(VL_UNROLL) \
	     --x-initial unique --x-assign unique -Idv/unit/top \
	     --Mdir $(TOP_DIR)/llc -o sim --top-module tb_top_llc \
	     -f rtl/eyd_llc.f $(wildcard rtl/check/*.sv) dv/unit/top/tb_top_llc.sv \
	   && $(call VL_MAKE,$(TOP_DIR)/llc,tb_top_llc,$(TOP_OPT)); } \
	  > $(TOP_DIR)/llc/build.txt 2>&1 \
	  || { cat $(TOP_DIR)/llc/build.txt; rm -f $@; exit 1; }

TEST_BUILD_top_llc         := $(TOP_DIR)/llc/sim
TEST_BUILD_top_llc_traffic := $(TOP_DIR)/llc/sim
TEST_BUILD_top_llc_fence   := $(TOP_DIR)/llc/sim

run-top_llc:
	@$(MAKE) --no-print-directory $(TOP_DIR)/llc/sim || { echo "TEST FAILED top_llc: build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(TOP_DIR)/llc/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(call COV_RUN,top_llc-$(SEED)) > $(TOP_DIR)/llc/run.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(TOP_DIR)/llc/run.txt | grep -v '^- ' ; \
	  result=$$(grep '^TEST ' $(TOP_DIR)/llc/run.txt | tail -n 1); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED top_llc" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED top_llc"*) echo "$$result" ;; \
	    *) echo "TEST FAILED top_llc: no result line (exit $$status)" ;; \
	  esac; \
	  exit 1

# same build, with every agent and DMA port running at once
run-top_llc_traffic:
	@$(MAKE) --no-print-directory $(TOP_DIR)/llc/sim || { echo "TEST FAILED top_llc_traffic: build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(TOP_DIR)/llc/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +traffic \
	  $(call COV_RUN,top_llc_traffic-$(SEED)) > $(TOP_DIR)/llc/traffic.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(TOP_DIR)/llc/traffic.txt | grep -v '^- ' ; \
	  result=$$(grep '^TEST ' $(TOP_DIR)/llc/traffic.txt | tail -n 1); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED top_llc_traffic" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED top_llc_traffic"*) echo "$$result" ;; \
	    *) echo "TEST FAILED top_llc_traffic: no result line (exit $$status)" ;; \
	  esac; \
	  exit 1

# same build, fence edge and the release of a reset agent
run-top_llc_fence:
	@$(MAKE) --no-print-directory $(TOP_DIR)/llc/sim || { echo "TEST FAILED top_llc_fence: build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@$(TOP_DIR)/llc/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +fence \
	  $(call COV_RUN,top_llc_fence-$(SEED)) > $(TOP_DIR)/llc/fence.txt 2>&1; \
	  status=$$?; \
	  grep -v '^TEST ' $(TOP_DIR)/llc/fence.txt | grep -v '^- ' ; \
	  result=$$(grep '^TEST ' $(TOP_DIR)/llc/fence.txt | tail -n 1); \
	  if [ $$status -eq 0 ] && [ "$$result" = "TEST PASSED top_llc_fence" ]; then \
	    echo "$$result"; exit 0; \
	  fi; \
	  case "$$result" in \
	    "TEST FAILED top_llc_fence"*) echo "$$result" ;; \
	    *) echo "TEST FAILED top_llc_fence: no result line (exit $$status)" ;; \
	  esac; \
	  exit 1
