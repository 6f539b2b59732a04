# ============================================================================
# gls.mk : gate-level simulation of the synthesized slice
# ============================================================================

GLS_BUILD    := $(BUILD)/gls
GLS_NETLIST  ?= $(BUILD)/syn/sets256/results/asap7/eyd_slice_256/base/1_2_yosys.v
GLS_CELLS    ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GLS_MACROS   := dv/unit/mem/fakeram7_2048x39.sv dv/unit/mem/fakeregfile_128x64.sv
GLS_SIMCELLS ?= $(shell $(YOSYS)-config --datdir 2> /dev/null)/simcells.v
GLS_RESET    ?= 1
IVERILOG     ?= iverilog
VVP          ?= vvp

# The cell files are read as libraries, so only the cells that the netlist
# instantiates are elaborated. Their specify blocks are left out, because
# Icarus rejects the conditional edge paths of the flip-flops. The Yosys
# gate models serve the generic netlist.
GLS_SOURCES   = rtl/pkg/eyd_pkg.sv dv/unit/slice/slice_tb_pkg.sv $(GLS_MACROS) dv/gls/gls_tb.sv \
                $(GLS_NETLIST) \
                $(addprefix -l ,$(GLS_CELLS) $(GLS_SIMCELLS))

.PHONY: gls gls-netlist

gls:
	@mkdir -p $(GLS_BUILD)
	@test -f "$(GLS_NETLIST)" \
	  || { echo "TEST FAILED gls: netlist $(GLS_NETLIST) not found"; exit 1; }
	@rm -f $(GLS_BUILD)/gls.vvp
	@echo "iverilog $(GLS_NETLIST)"
	@$(IVERILOG) -g2012 -o $(GLS_BUILD)/gls.vvp -s gls_tb $(GLS_SOURCES) \
	  > $(GLS_BUILD)/compile.log 2>&1 \
	  || { grep -v 'warning\|sorry: ifnone' $(GLS_BUILD)/compile.log | head -n 30; \
	       echo "TEST FAILED gls: compile"; exit 1; }
	@$(VVP) -n $(GLS_BUILD)/gls.vvp +reset_cycles=$(GLS_RESET) 2>&1 | tee $(GLS_BUILD)/gls.log
	@grep -q '^TEST PASSED gls' $(GLS_BUILD)/gls.log

# ----------------------------------------------------------------------------
# Generic netlist without a cell library
# ----------------------------------------------------------------------------

# Flat, mapped to Yosys internal gates, and the macros left as instances.
# make gls GLS_NETLIST=build/gls/eyd_slice_generic.v simulates it. Every
# gate is written as an instance of the Yosys models, because Icarus had
# not compiled the flat module with one always block per flip-flop after
# 25 CPU minutes.
GLS_GENERIC  := $(GLS_BUILD)/eyd_slice_generic.v
GLS_RTL      := $(shell grep -v '^//' rtl/eyd_slice.f)
GLS_LIBS     := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeregfile_128x64.lib)

gls-netlist: $(GLS_GENERIC)

$(GLS_GENERIC): $(GLS_RTL)
	@mkdir -p $(GLS_BUILD)
	@TMPDIR=/tmp $(YOSYS) -q -l $(GLS_BUILD)/generic.log \
	  -p "$(foreach lib,$(GLS_LIBS),read_liberty -lib $(lib);) \
	      read_slang -D SYNTHESIS -D EYD_ASAP7_MACROS --ignore-assertions \
	        --unroll-limit=1000000 --top eyd_slice -G Sets=256 $(GLS_RTL); \
	      proc; flatten; opt_expr; opt_clean; memory; opt -fast; techmap; opt -fast; opt_clean; \
	      tee -q -o $(GLS_BUILD)/generic_stat.txt stat; write_verilog -noattr -noexpr $@" \
	  || { rm -f $@; echo "gls-netlist: synthesis failed"; exit 1; }
