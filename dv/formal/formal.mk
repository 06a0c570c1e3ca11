# Formal proofs

EQY ?= eqy

# FIFO shapes that take the RAM branch, from the common-library tests (the bridge builds use none)
M27_SHAPES ?= 72x64 160x32 600x16
M27_LIMIT ?= 14400

.PHONY: prove-m27 prove-m30 prove-m21

# Prove M27 equivalent at every shape, after checking that M19 in the same branch is refuted
prove-m27:
	@set -e; mkdir -p $(BUILD)/formal; \
	for run in M19:72x64:refuted:600 $(foreach shape,$(M27_SHAPES),M27:$(shape):proved:$(M27_LIMIT)); do \
	  row=$${run%%:*}; rest=$${run#*:}; shape=$${rest%%:*}; rest=$${rest#*:}; expect=$${rest%%:*}; limit=$${rest#*:}; \
	  work=$(BUILD)/formal/$$row-$$shape; rm -rf $$work; mkdir -p $$work; \
	  $(PYTHON) scripts/mutants.py apply $$row $$work/mcb_fifo.v; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$(CURDIR)/$$work/mcb_fifo.v|" \
	    -e "s|@WIDTH@|$${shape%x*}|" -e "s|@DEPTH@|$${shape#*x}|" dv/formal/m27_fifo.eqy > $$work/fifo.eqy; \
	  echo "prove-m27: $$row at WIDTH x DEPTH $$shape, expected $$expect within $$limit s"; \
	  timeout $$limit $(EQY) -f $$work/fifo.eqy -d $$work/eqy > $$work/eqy.log 2>&1 || true; \
	  if grep -q "partitions not equivalent" $$work/eqy.log; then result=refuted; \
	  elif grep -q "Successfully proved designs equivalent" $$work/eqy.log; then result=proved; else result=undecided; fi; \
	  echo "prove-m27: $$row $$shape $$result, log $$work/eqy.log"; \
	  [ $$result = $$expect ] || { tail -n 20 $$work/eqy.log; exit 1; }; \
	done

# Link layer and outbound tracker proofs, their planted faults and their cover runs
FORMAL_JOBS ?= 2

.PHONY: formal formal-faults formal-cover

# Prove every property and fail on any failing or undecided one
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) $(PYTHON) dv/formal/formal.py prove --build $(BUILD)/formal

# Plant each fault of dv/formal/faults.tsv and check that its proof fails on the named assertion
formal-faults:
	@FORMAL_JOBS=$(FORMAL_JOBS) $(PYTHON) dv/formal/formal.py faults --build $(BUILD)/formal

# Show the depth at which each proof reaches its cover points
formal-cover:
	@FORMAL_JOBS=$(FORMAL_JOBS) $(PYTHON) dv/formal/formal.py cover --build $(BUILD)/formal

# Prove M30 equivalent with Yosys at the 2S and 4S link counts
prove-m30:
	@set -e; for links in 1 3; do \
	  work=$(abspath $(BUILD))/formal/M30-$$links; rm -rf $$work; mkdir -p $$work; \
	  $(PYTHON) scripts/mutants.py apply M30 $$work/mutant.v; \
	  sed -i 's/^module mcb_csr /module mcb_csr_mutant /' $$work/mutant.v; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$$work/mutant.v|" -e "s|@LINKS@|$$links|" \
	    dv/formal/m30_csr.ys > $$work/equiv.ys; \
	  echo "prove-m30: NUM_LINKS $$links, log $$work/equiv.log"; \
	  yosys -q -l $$work/equiv.log $$work/equiv.ys > /dev/null || { tail -n 20 $$work/equiv.log; exit 1; }; \
	  grep -q "Equivalence successfully proven" $$work/equiv.log || { echo "prove-m30: not proved"; exit 1; }; \
	  echo "prove-m30: NUM_LINKS $$links proved equivalent"; \
	done

# Prove M21 equivalent with Yosys at the outputs of the proxy entry state, ENTRIES = 4
prove-m21:
	@set -e; work=$(abspath $(BUILD))/formal/M21; rm -rf $$work; mkdir -p $$work; \
	$(PYTHON) scripts/mutants.py apply M21 $$work/mutant.v; \
	sed -i 's/^module mcb_in_proxy_state /module mcb_in_proxy_state_mutant /' $$work/mutant.v; \
	echo ent_err_q > $$work/blacklist.txt; \
	sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$$work/mutant.v|" -e "s|@ENTRIES@|4|" \
	  -e "s|@BLACKLIST@|$$work/blacklist.txt|" dv/formal/m21_proxy_state.ys > $$work/equiv.ys; \
	echo "prove-m21: ENTRIES 4, log $$work/equiv.log"; \
	yosys -q -l $$work/equiv.log $$work/equiv.ys > /dev/null || { tail -n 20 $$work/equiv.log; exit 1; }; \
	grep -q "Equivalence successfully proven" $$work/equiv.log || { echo "prove-m21: not proved"; exit 1; }; \
	echo "prove-m21: proved equivalent at every output"
