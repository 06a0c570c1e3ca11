# Maunder-CCB build and check targets

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
export TMPDIR ?= /tmp

INCLUDES := -Irtl/include -Irtl/common
FILELIST_2S := rtl/mcb_2s.f
FILELIST_4S := rtl/mcb_4s.f

# Top modules linted and elaborated from each file list
TOPS_2S ?= mcb_bridge_2s
TOPS_4S ?= mcb_bridge_4s

.PHONY: all ci lint lint-verilator lint-slang lint-sva elab test model clean

all: ci

ci: lint test elab mutants

lint: lint-verilator lint-slang lint-sva

lint-verilator:
	@set -e; for top in $(TOPS_2S); do \
	  echo "lint: verilator -Wall $(FILELIST_2S) top $$top"; \
	  verilator --lint-only -Wall $(INCLUDES) -f $(FILELIST_2S) --top-module $$top; \
	done; for top in $(TOPS_4S); do \
	  echo "lint: verilator -Wall $(FILELIST_4S) top $$top"; \
	  verilator --lint-only -Wall $(INCLUDES) -f $(FILELIST_4S) --top-module $$top; \
	done

lint-slang:
	@set -e; for top in $(TOPS_2S); do \
	  echo "lint: slang $(FILELIST_2S) top $$top"; \
	  slang -q $(INCLUDES) -f $(FILELIST_2S) --top $$top; \
	done; for top in $(TOPS_4S); do \
	  echo "lint: slang $(FILELIST_4S) top $$top"; \
	  slang -q $(INCLUDES) -f $(FILELIST_4S) --top $$top; \
	done

# Check the bound checkers with the top-level testbenches, which Verilator alone accepts loosely
lint-sva:
	@set -e; for build in 2s 4s; do \
	  echo "lint: slang dv/sva with dv/tb/mcb_bridge_$${build}_tb.sv"; \
	  slang -q $(INCLUDES) -f rtl/mcb_$${build}.f dv/sva/*.sv dv/tb/mcb_bridge_$${build}_tb.sv \
	    --top mcb_bridge_$${build}_tb; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for top in $(TOPS_2S); do \
	  scripts/elab.sh $(FILELIST_2S) $$top $(BUILD)/elab; \
	done; for top in $(TOPS_4S); do \
	  scripts/elab.sh $(FILELIST_4S) $$top $(BUILD)/elab; \
	done

# Tests spread over one worker per core, sharing each testbench build through dv/tests/simbuild.py,
# which as a plugin also puts the top-level cases first. The slowest cases are listed at the end.
NPROC := $(shell nproc)
TEST_JOBS ?= $(NPROC)

test:
	PYTHONPATH=dv/tests$${PYTHONPATH:+:$$PYTHONPATH} $(PYTHON) -m pytest -p no:cacheprovider -p simbuild \
	  -n $(TEST_JOBS) --dist worksteal --durations=25 dv/tests

-include dv/protocol/model.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
