# Synthesis and pre-placement timing

SHELL := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= $(abspath $(or $(BUILD),build))/syn

# Full build top and its file list
SYN_TOP ?= mcb_bridge_4s
SYN_FILELIST ?= $(if $(filter mcb_bridge_2s,$(SYN_TOP)),rtl/mcb_2s.f,rtl/mcb_4s.f)
UNIT_FILELIST ?= rtl/mcb_2s.f

# Flow command and result folder of one design
# $(1) design, $(2) file list
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
	  WORK_HOME=$(SYN_BUILD)/$(1) MCB_FILELIST=$(abspath $(2))
syn_results = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base

# Run the flow's synthesis up to the netlist
# $(1) design, $(2) file list
define syn_run
	@set -eo pipefail; \
	design=$(1); work=$(SYN_BUILD)/$$design; \
	test -n "$$design" || { echo "synth: no design named"; exit 1; }; \
	test -f $(2) || { echo "synth: file list $(2) not found"; exit 1; }; \
	rm -rf $$work; mkdir -p $$work; \
	echo "synth: $$design from $(2), log $$work/flow.log"; \
	SECONDS=0; \
	TMPDIR=/tmp $(call syn_flow,$(1),$(2)) $(call syn_results,$(1))/1_2_yosys.v \
	  > $$work/flow.log 2>&1 || \
	  { echo "synth: $$design FAILED"; tail -n 15 $$work/flow.log; exit 1; }; \
	echo "synth: $$design synthesized in $$SECONDS s"
endef

# Time the netlist with OpenSTA at the slow corner and summarize it
# $(1) design, $(2) file list
define syn_time
	@set -eo pipefail; \
	design=$(1); work=$(SYN_BUILD)/$$design; results=$(call syn_results,$(1)); \
	test -f $$results/1_2_yosys.v || { echo "sta: no netlist for $$design"; exit 1; }; \
	SECONDS=0; \
	libs=$$($(call syn_flow,$(1),$(2)) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	echo "sta: timing $$design, log $$work/sta.log"; \
	STA_DESIGN=$$design STA_LIBS="$$libs" STA_NETLIST=$$results/1_2_yosys.v \
	  STA_SDC=$(CURDIR)/syn/constraint.sdc STA_SUMMARY=$$work/sta_summary.txt \
	  STA_PATHS=$$work/sta_paths.txt \
	  sta -no_splash -exit $(CURDIR)/syn/sta.tcl > $$work/sta.log 2>&1 || \
	  { echo "sta: $$design FAILED"; tail -n 15 $$work/sta.log; exit 1; }; \
	echo "sta: $$design timed in $$SECONDS s, paths in $$work/sta_paths.txt"; \
	python3 $(CURDIR)/syn/report.py $$work/sta_summary.txt \
	  $$work/reports/asap7/$$design/base/synth_stat.txt $$results/1_2_yosys.v
endef

.PHONY: synth synth-unit synth-time

synth:
	$(call syn_run,$(SYN_TOP),$(SYN_FILELIST))
	$(call syn_time,$(SYN_TOP),$(SYN_FILELIST))

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT to a module name"; exit 1; }
	$(call syn_run,$(UNIT),$(UNIT_FILELIST))
	$(call syn_time,$(UNIT),$(UNIT_FILELIST))

# Time an existing netlist again, of UNIT if set, else of SYN_TOP
synth-time:
	$(if $(UNIT),$(call syn_time,$(UNIT),$(UNIT_FILELIST)),$(call syn_time,$(SYN_TOP),$(SYN_FILELIST)))
