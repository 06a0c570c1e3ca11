# Gate-level checks of the 2S netlist

GATES_TOP := mcb_bridge_2s
GATES_FILELIST := rtl/mcb_2s.f
GATES_BUILD ?= $(abspath $(or $(BUILD),build))/gates
GATES_NETLIST ?= $(GATES_BUILD)/syn/$(GATES_TOP)/results/asap7/$(GATES_TOP)/base/1_2_yosys.v
GATES_CASE ?= test_writeback
GATES_CHECK_CYCLES ?= 1000
GATES_PYTHON ?= $(or $(PYTHON),python3)

# Simulation models of the ASAP7 cells and of the RAM macros
GATES_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_MODELS = $(sort $(wildcard $(GATES_CELL_DIR)/*RVT*.v)) $(GATES_CELL_DIR)/empty.v \
	$(sort $(wildcard rtl/common/sim/fakeram7_*.v))

.PHONY: gates gates-netlist gates-xstart gates-test

# Take the layout sizes from the flow config and run every step at them
gates:
	@set -eo pipefail; SECONDS=0; \
	echo "gates: started at $$(date +%T)"; \
	sizes=$$($(call syn_flow,$(GATES_TOP),$(GATES_FILELIST)) -s print-MCB_PNR_PARAMS | sed -n 's/^MCB_PNR_PARAMS: //p'); \
	test -n "$$sizes" || { echo "gates: no MCB_PNR_PARAMS in syn/config.mk"; exit 1; }; \
	echo "gates: $(GATES_TOP) at $$sizes"; \
	$(MAKE) --no-print-directory --keep-going -f $(firstword $(MAKEFILE_LIST)) gates-netlist gates-xstart gates-test GATES_PARAMS="$$sizes"; \
	echo "gates: passed in $$SECONDS s"

# Synthesize the top apart from the build of make synth, with the same flow and config
gates-netlist: SYN_BUILD = $(GATES_BUILD)/syn
gates-netlist: export MCB_TOP_PARAMS = $(GATES_PARAMS)
gates-netlist:
	@test -n "$(GATES_PARAMS)" || { echo "gates: set GATES_PARAMS to the top parameters"; exit 1; }
	$(call syn_run,$(GATES_TOP),$(GATES_FILELIST))

# Start every register at X, hold reset and check the control outputs after it
gates-xstart:
	@set -eo pipefail; work=$(GATES_BUILD)/xstart; \
	test -f $(GATES_NETLIST) || { echo "xstart: no netlist at $(GATES_NETLIST)"; exit 1; }; \
	for model in $(GATES_MODELS); do \
	  test -f $$model || { echo "xstart: model $$model not found"; exit 1; }; \
	done; \
	rm -rf $$work; mkdir -p $$work; SECONDS=0; \
	echo "xstart: compiling $(GATES_NETLIST) in Icarus, log $$work/compile.log"; \
	iverilog -g2005 -s mcb_bridge_2s_xstart_tb \
	  -Pmcb_bridge_2s_xstart_tb.CHECK_CYCLES=$(GATES_CHECK_CYCLES) -o $$work/xstart.vvp \
	  $(GATES_NETLIST) $(GATES_MODELS) dv/tb/mcb_bridge_2s_xstart_tb.v > $$work/compile.log 2>&1 || \
	  { echo "xstart: compile FAILED"; grep -v '^.*: sorry: ifnone' $$work/compile.log | tail -n 15; exit 1; }; \
	echo "xstart: compiled in $$SECONDS s, running, log $$work/xstart.log"; \
	SECONDS=0; \
	vvp -n $$work/xstart.vvp 2>&1 | tee $$work/xstart.log || { echo "xstart: FAILED"; exit 1; }; \
	grep -q '^xstart: PASS' $$work/xstart.log || { echo "xstart: FAILED, no pass line"; exit 1; }; \
	echo "xstart: ran in $$SECONDS s"

# Run one top-level case on two instances of the netlist
gates-test:
	@test -n "$(GATES_PARAMS)" || { echo "gates: set GATES_PARAMS to the top parameters"; exit 1; }
	$(GATES_PYTHON) dv/tests/gates_2s.py --netlist $(GATES_NETLIST) --build $(GATES_BUILD) \
	  --params "$(GATES_PARAMS)" --case $(GATES_CASE)
