GATE_BUILD = $(BUILD_DIR)/gate
GATE_NETLIST = $(SYN_BUILD)/results/asap7/hk_tdec/$(PNR_VARIANT)/1_2_yosys.v
GATE_PARAMS = -GNUM_MAP=$(PNR_NUM_MAP) -GKMAX=$(PNR_KMAX) -GLLR_W=$(PNR_LLR_W)
GATE_RESET_TB := dv/gate/hk_gate_reset_tb.sv
GATE_MACROS = $(shell sed '/^-/d' $(MACRO_FILES))
IVERILOG ?= iverilog
VVP ?= vvp

# standard-cell models of the PDK, taken from the flow and never copied
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

# the cell models carry specify blocks that Verilator ignores, and the netlist top has no parameters
GATE_VL_FLAGS := -Wno-SPECIFYIGN -Wno-PINNOTFOUND

define gate_inputs
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS); do \
	  test -f $$file || { echo "FAIL gate: $$file is missing"; exit 1; }; \
	done
endef

.PHONY: gate gate-synth gate-sim gate-reset

gate: gate-sim gate-reset

# hk_tdec at the layout build, synthesis only
gate-synth:
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_flow,hk_tdec,hk_tdec,rtl/hk_tdec.f,$(SYN_TOP_FILE),$(PNR_NUM_MAP),$(PNR_KMAX),$(PNR_LLR_W),synth)

# top_directed on the netlist; the unit checkers stay out because the hierarchy is flattened
gate-sim: gate-synth
	$(gate_inputs)
	@command -v $(VERILATOR) >/dev/null || { echo "FAIL gate: $(VERILATOR) is not on the path"; exit 1; }
	@mkdir -p $(GATE_BUILD)/sim
	time $(VERILATOR) $(VL_TEST_FLAGS) $(GATE_VL_FLAGS) --timescale 1ns/1ps --top-module hk_tb_top \
	  $(GATE_PARAMS) --Mdir $(GATE_BUILD)/sim/obj -o sim \
	  -f rtl/pkg/pkg.f -f $(MACRO_FILES) $(GATE_NETLIST) $(GATE_CELLS) -f $(TOP_TB_LIST)
	time $(GATE_BUILD)/sim/obj/sim +verilator+seed+1 +verilator+rand+reset+2 +TEST=directed +SEED=1

# From X, through reset, in Icarus. Icarus skips the edge-sensitive ifnone paths of the
# sequential cells with a note per cell type, which is filtered out.
gate-reset: gate-synth
	$(gate_inputs)
	@command -v $(IVERILOG) >/dev/null || { echo "FAIL gate: $(IVERILOG) is not on the path"; exit 1; }
	@mkdir -p $(GATE_BUILD)/reset
	set -o pipefail; time $(IVERILOG) -g2012 -o $(GATE_BUILD)/reset/reset.vvp -s hk_gate_reset_tb \
	  rtl/pkg/hk_pkg.sv $(GATE_RESET_TB) $(GATE_MACROS) $(GATE_NETLIST) $(GATE_CELLS) \
	  2>&1 | { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }
	set -o pipefail; time $(VVP) -n $(GATE_BUILD)/reset/reset.vvp | tee $(GATE_BUILD)/reset/reset.out
	grep -q '^PASS gate reset' $(GATE_BUILD)/reset/reset.out
	! grep -q '^FAIL' $(GATE_BUILD)/reset/reset.out
