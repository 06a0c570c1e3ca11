# Mutant targets

PYTHON ?= python3
BUILD ?= build
MUTANTS_TABLE ?= dv/mutants/table.tsv
MUTANTS_COUNT ?= 30
MUTANTS_SEED ?= 1
MUTANTS_JOBS ?= $(shell nproc)
MUTANTS_BUILD_JOBS ?= 1
MUTANTS_SHARED_BUILD_JOBS ?= $(MUTANTS_JOBS)
MUTANTS_TIMEOUT ?= 3600
MUTANTS_IDS ?=

# Keep the including makefile's default goal, as this file may be read before its first rule
mutants_default_goal := $(.DEFAULT_GOAL)

.PHONY: mutants-draw mutants

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANTS_TABLE) --count $(MUTANTS_COUNT) --seed $(MUTANTS_SEED)

mutants:
	$(PYTHON) scripts/mutants.py run --table $(MUTANTS_TABLE) --build $(BUILD)/mutants \
	  --jobs $(MUTANTS_JOBS) --build-jobs $(MUTANTS_BUILD_JOBS) --schema-build-jobs $(MUTANTS_SHARED_BUILD_JOBS) \
	  --timeout $(MUTANTS_TIMEOUT) $(MUTANTS_IDS)

.DEFAULT_GOAL := $(mutants_default_goal)
