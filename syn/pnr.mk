# Unit layouts

FLOW_HOME ?= /opt/orfs/flow
PNR_BUILD ?= $(abspath $(or $(BUILD),build))/pnr
PNR_CORES ?= $(shell nproc)
PNR_TOP ?= mcb_bridge_2s
PNR_FILELIST ?= rtl/mcb_2s.f

# Prefix for every flow run, such as a job-slot wrapper
PNR_WRAP ?=

# Flow command of one unit
# $(1) unit
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) MCB_PNR=1 \
	  WORK_HOME=$(PNR_BUILD)/$(1) MCB_FILELIST=$(abspath $(PNR_FILELIST))

# Read one setting of the layout build from the config
# $(1) variable name
pnr_setting = $(call pnr_flow,mcb_pnr) -s print-$(1) | sed -n 's/^$(1): //p'

# Lay out one unit and check it
# $(1) unit
define pnr_unit
set -o pipefail; \
	unit=$(1); work=$(PNR_BUILD)/$$unit; \
	test -n "$$unit" || { echo "pnr: no unit named"; exit 1; }; \
	rm -f $$work/check.json; \
	sizes=$$($(call pnr_setting,MCB_PNR_PARAMS)); \
	test -n "$$sizes" || { echo "pnr: no MCB_PNR_PARAMS in syn/config.mk"; exit 1; }; \
	params=$$(python3 syn/pnr_check.py params $$unit --top $(PNR_TOP) --filelist $(PNR_FILELIST) \
	  --sizes "$$sizes" --include rtl/include rtl/common) || exit 1; \
	rm -rf $$work; mkdir -p $$work; \
	echo "pnr: $$unit laid out at $$(date +%T), log $$work/flow.log"; \
	SECONDS=0; \
	$(PNR_WRAP) $(call pnr_flow,$(1)) MCB_TOP_PARAMS="$$params" NUM_CORES=$(PNR_CORES) finish \
	  > $$work/flow.log 2>&1; \
	flow_status=$$?; \
	echo "$$SECONDS" > $$work/runtime.txt; \
	echo "pnr: $$unit flow ended with status $$flow_status after $$SECONDS s"; \
	python3 syn/pnr_check.py check $$unit --work $$work --flow-status $$flow_status
endef

.PHONY: pnr pnr-unit pnr-summary

# Lay out every unit, even past a failing one, then run the gate-level test
pnr:
	@set -o pipefail; status=0; \
	units=$$($(call pnr_setting,MCB_PNR_UNITS)); \
	test -n "$$units" || { echo "pnr: no MCB_PNR_UNITS in syn/config.mk"; exit 1; }; \
	$(MAKE) --no-print-directory $$(printf 'pnr-run-%s ' $$units); \
	python3 syn/pnr_check.py summary --build $(PNR_BUILD) $$units || status=1; \
	echo "pnr: gate-level test"; \
	$(MAKE) --no-print-directory gates || { echo "pnr: gates FAILED"; status=1; }; \
	exit $$status

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT to a module name"; exit 1; }
	@$(call pnr_unit,$(UNIT))

pnr-run-%:
	-@$(call pnr_unit,$*)

# Summarize the layouts already run
pnr-summary:
	@units=$$($(call pnr_setting,MCB_PNR_UNITS)); \
	python3 syn/pnr_check.py summary --build $(PNR_BUILD) $$units

-include syn/gates.mk
