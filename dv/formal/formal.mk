# Formal proofs, outside CI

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

# Link layer proof: transmitter, faulty channel and receiver with 3-bit sequence numbers
LINK_FORMAL_DEPTH ?= 22
LINK_FORMAL_ENGINE ?= smtbmc --nopresat yices
LINK_FORMAL_LIMIT ?= 10800
LINK_FORMAL_FILES = rtl/common/mcb_fifo.v rtl/common/mcb_onehot_mux.v rtl/common/mcb_ram_sp.v \
  rtl/common/mcb_rr_arb.v \
  $(sort $(wildcard rtl/link/mcb_link_tx*.v) $(wildcard rtl/link/mcb_link_rx*.v)) \
  dv/formal/mcb_crc32_null.v dv/formal/mcb_link_formal.sv

.PHONY: formal

# Run the bounded proof and fail unless every step up to the depth passes
formal:
	@set -e; work=$(BUILD)/formal/link; rm -rf $$work; mkdir -p $$work; \
	sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@DEPTH@|$(LINK_FORMAL_DEPTH)|" -e "s|@ENGINE@|$(LINK_FORMAL_ENGINE)|" \
	  -e "s|@MODE@|bmc|" -e "s|@FILES@|$(addprefix $(CURDIR)/,$(LINK_FORMAL_FILES))|" dv/formal/mcb_link.sby > $$work/link.sby; \
	echo "formal: link layer, bounded model check to depth $(LINK_FORMAL_DEPTH) cycles ($(LINK_FORMAL_ENGINE)), limit $(LINK_FORMAL_LIMIT) s"; \
	start=$$(date +%s); \
	timeout $(LINK_FORMAL_LIMIT) sby -f $$work/link.sby -d $$work/sby > $$work/sby.log 2>&1 || true; \
	seconds=$$(( $$(date +%s) - start )); \
	if grep -q "DONE (PASS" $$work/sby.log; then result=pass; \
	elif grep -q "DONE (FAIL" $$work/sby.log; then result=fail; else result=undecided; fi; \
	echo "formal: link layer $$result to depth $(LINK_FORMAL_DEPTH) in $$seconds s, log $$work/sby.log"; \
	[ $$result = pass ] || { grep -E "Assert failed|failed assertion|summary" $$work/sby.log | head -n 20; tail -n 5 $$work/sby.log; exit 1; }

.PHONY: formal-faults

# Plant each fault of the table in a copy of the RTL and check that the proof catches it
LINK_FAULT_DEPTH ?= 22
formal-faults:
	@$(PYTHON) dv/formal/link_faults.py $(BUILD)/formal/faults $(LINK_FAULT_DEPTH) "$(LINK_FORMAL_ENGINE)" \
	  $(LINK_FORMAL_LIMIT) $(LINK_FORMAL_FILES)

.PHONY: formal-cover

# Show the depth at which the proof first reaches a replayed delivery, and one after sequence wrap
LINK_COVER_DEPTH ?= 22
formal-cover:
	@set -e; work=$(BUILD)/formal/link-cover; rm -rf $$work; mkdir -p $$work; \
	sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@DEPTH@|$(LINK_COVER_DEPTH)|" -e "s|@ENGINE@|smtbmc yices|" \
	  -e "s|@MODE@|cover|" -e "s|@FILES@|$(addprefix $(CURDIR)/,$(LINK_FORMAL_FILES))|" dv/formal/mcb_link.sby > $$work/link.sby; \
	echo "formal-cover: link layer cover to depth $(LINK_COVER_DEPTH)"; \
	timeout $(LINK_FORMAL_LIMIT) sby -f $$work/link.sby -d $$work/sby > $$work/sby.log 2>&1 || true; \
	grep -E "Reached cover statement|Unreached cover|DONE" $$work/sby.log | sed -e "s/^.*engine_0: *//" -e "s/^/formal-cover: /"; \
	grep -q "DONE (PASS" $$work/sby.log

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
